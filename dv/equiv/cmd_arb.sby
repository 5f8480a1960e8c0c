# =============================================================================
# cmd_arb.sby : command arbiter against the release RTL
# =============================================================================

[options]
mode prove
timeout 1200

[engines]
abc pdr

[script]
# Both arbiters at the width of the array's command, 134 bits, which gives
# nine slices of select copies
read_slang -D PRI_NO_ASSERT -I @WORK@/gold/rtl -G Width=134 --top pri_cmd_arb \
  @WORK@/gold/rtl/pri_cmd_arb.sv \
  @WORK@/gold/rtl/pri_fifo.sv
rename pri_cmd_arb cmd_arb_gold
read_slang -D PRI_NO_ASSERT -I @WORK@/gate/rtl -G Width=134 --top pri_cmd_arb \
  @WORK@/gate/rtl/pri_cmd_arb.sv \
  @WORK@/gate/rtl/pri_fifo.sv
rename pri_cmd_arb cmd_arb_gate
read_verilog -formal -sv -DW=134 @WORK@/../../../dv/equiv/cmd_arb_miter.sv
prep -top cmd_arb_miter
flatten
