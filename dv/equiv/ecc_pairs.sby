# =============================================================================
# ecc_pairs.sby : point sequencer state copies consistent with their state
# =============================================================================

[options]
mode prove
depth 2
timeout 3000

[engines]
smtbmc yices

[script]
# Revised point sequencer with the immediate copy checks of its formal build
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
# The microcode and curve tables become flip-flops that never change in the
# memory mapping, and opt_dff turns them back into constants
hierarchy -top pri_ecc
proc
memory -nomap
memory_map
opt_dff
flatten

# Every register starts in the state that reset leaves, so that
# the copy checks hold from the first step. A register that reset does not
# set starts at zero.
chformal -lower
sim -clock clk_i -resetn rst_ni -rstlen 2 -n 1 -w
setundef -zero -init
prep -top pri_ecc
