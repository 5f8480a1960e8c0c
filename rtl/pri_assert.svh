// =============================================================================
// pri_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef PRI_ASSERT_SVH
`define PRI_ASSERT_SVH

// Assertions are compiled for simulation and formal runs only. Synthesis
// and equivalence runs define PRI_NO_ASSERT.
`ifndef PRI_NO_ASSERT

`define PRI_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define PRI_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define PRI_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Valid held with stable payload until ready
`define PRI_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold : assert property (@(posedge clk) disable iff (!(rst_n)) \
      (valid && !ready) |=> valid) \
    else $error("%m: %s dropped valid before ready", `"name`"); \
  name``_stable : assert property (@(posedge clk) disable iff (!(rst_n)) \
      (valid && !ready) |=> $stable(payload)) \
    else $error("%m: %s changed payload before ready", `"name`");

`define PRI_ASSERT_KNOWN(name, signal, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(signal)) \
    else $error("%m: %s is unknown", `"name`");

`else

`define PRI_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define PRI_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define PRI_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define PRI_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define PRI_ASSERT_KNOWN(name, signal, clk = clk_i, rst_n = rst_ni)

`endif

`endif
