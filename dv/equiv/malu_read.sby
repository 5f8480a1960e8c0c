# =============================================================================
# malu_read.sby : ALU read stage against the release RTL
# =============================================================================

[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
read_slang -D PRI_NO_ASSERT -I @WORK@/gold/rtl --top pri_malu_read \
  @WORK@/gold/rtl/pri_pkg.sv \
  @WORK@/gold/rtl/pri_malu_pkg.sv \
  @WORK@/gold/rtl/pri_malu_read.sv
rename pri_malu_read malu_read_gold
read_slang -D PRI_NO_ASSERT -I @WORK@/gate/rtl --top pri_malu_read \
  @WORK@/gate/rtl/pri_pkg.sv \
  @WORK@/gate/rtl/pri_malu_pkg.sv \
  @WORK@/gate/rtl/pri_malu_read.sv
rename pri_malu_read malu_read_gate
read_slang -D PRI_NO_ASSERT --top malu_read_miter \
  @WORK@/gate/rtl/pri_pkg.sv \
  @WORK@/gate/rtl/pri_malu_pkg.sv \
  @WORK@/../../../dv/equiv/malu_read_miter.sv
prep -top malu_read_miter
flatten
# The operand order is read past its end when the operand index leaves the
# range that a held command keeps. Both stages read it the same way, so the
# undefined value is made zero in both rather than free in each.
techmap
opt_clean
setundef -zero
