# =============================================================================
# ecc_state.sby : point sequencer against the release RTL, with its state copies
# =============================================================================

[options]
mode prove
depth 2
timeout 3000

[engines]
smtbmc yices

[script]
# Reference
read_slang -D PRI_NO_ASSERT -I @WORK@/gold/rtl --top pri_ecc \
  @WORK@/gold/rtl/pri_pkg.sv \
  @WORK@/gold/rtl/pri_ecc_pkg.sv \
  @WORK@/gold/rtl/pri_ram_1p.sv \
  @WORK@/gold/rtl/pri_ecc_curves.sv \
  @WORK@/gold/rtl/pri_ecc_rom_point.sv \
  @WORK@/gold/rtl/pri_ecc_rom_verify.sv \
  @WORK@/gold/rtl/pri_ecc_rom.sv \
  @WORK@/gold/rtl/pri_ecc_scalar.sv \
  @WORK@/gold/rtl/pri_ecc_shamir.sv \
  @WORK@/gold/rtl/pri_ecc_slots.sv \
  @WORK@/gold/rtl/pri_ecc_board.sv \
  @WORK@/gold/rtl/pri_ecc_issue.sv \
  @WORK@/gold/rtl/pri_ecc_copy.sv \
  @WORK@/gold/rtl/pri_ecc_engine.sv \
  @WORK@/gold/rtl/pri_ecc_writer.sv \
  @WORK@/gold/rtl/pri_ecc.sv
# Every wire is kept, so that no register is removed as dead logic before
# the registers are exposed below. Memories are mapped to flip-flops, and the
# microcode and curve tables, flip-flops that never change, are turned back
# into constants so that the induction does not take them as free state.
hierarchy -top pri_ecc
proc
setattr -set keep 1 w:*
memory -nomap
memory_map
opt_dff
flatten
rename pri_ecc gold
hierarchy -top gold
design -stash gold

# Revision, with the immediate copy checks of its formal build
read_slang -D PRI_NO_ASSERT -D FORMAL -I @WORK@/gate/rtl --top pri_ecc \
  @WORK@/gate/rtl/pri_pkg.sv \
  @WORK@/gate/rtl/pri_ecc_pkg.sv \
  @WORK@/gate/rtl/pri_ram_1p.sv \
  @WORK@/gate/rtl/pri_ecc_curves.sv \
  @WORK@/gate/rtl/pri_ecc_rom_point.sv \
  @WORK@/gate/rtl/pri_ecc_rom_verify.sv \
  @WORK@/gate/rtl/pri_ecc_rom.sv \
  @WORK@/gate/rtl/pri_ecc_scalar.sv \
  @WORK@/gate/rtl/pri_ecc_shamir.sv \
  @WORK@/gate/rtl/pri_ecc_slots.sv \
  @WORK@/gate/rtl/pri_ecc_board.sv \
  @WORK@/gate/rtl/pri_ecc_issue.sv \
  @WORK@/gate/rtl/pri_ecc_copy.sv \
  @WORK@/gate/rtl/pri_ecc_engine.sv \
  @WORK@/gate/rtl/pri_ecc_writer.sv \
  @WORK@/gate/rtl/pri_ecc.sv
hierarchy -top pri_ecc
proc
setattr -set keep 1 w:*
memory -nomap
memory_map
opt_dff
flatten
rename pri_ecc gate
hierarchy -top gate
design -copy-from gold -as gold gold

# Registers of the same name are compared as well, so that the proof is
# inductive. The state copies and the state check outputs are left out, and
# the reference's copies, no longer read, are removed as dead logic. The
# revision checks every copy against its state by its own assertions.
expose -shared -dff w:* w:*copy* %d w:*state_chk* %d w:*state_bits* %d
delete -port gold/w:*state_chk_o gate/w:*state_chk_o
setattr -unset keep gold
setattr -unset keep gate
setattr -set keep 1 gate/w:*copy_n_q
opt_clean

# Every register starts at zero in both
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
setundef -zero -init
prep -top miter
