// =============================================================================
// pri_recode_pool.sv : entropy intake and 32-word random pool
// =============================================================================

`include "pri_assert.svh"

module pri_recode_pool
  import pri_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic engine_ready_i,

    input  logic  ent_valid_i,
    output logic  ent_ready_o,
    input  word_t ent_data_i,
    input  logic  ent_health_fail_i,

    output logic [PoolLevelW-1:0] level_o,

    // Oldest word, removed by pop_i
    output logic  head_valid_o,
    output word_t head_data_o,
    output logic  head_fail_o,
    input  logic  pop_i
);

  localparam int unsigned PtrW = $clog2(PoolWords);

  // ===========================================================================
  // Storage
  // ===========================================================================

  word_t                  data_q      [PoolWords];
  logic  [ PoolWords-1:0] fail_q;
  logic  [      PtrW-1:0] write_ptr_q;
  logic  [      PtrW-1:0] read_ptr_q;
  logic  [PoolLevelW-1:0] level_q;
  logic                   intake_q;

  logic                   full;
  logic                   push;
  logic                   pop;

  assign full         = (level_q == PoolLevelW'(PoolWords));
  assign ent_ready_o  = intake_q && !full;
  assign push         = ent_valid_i && ent_ready_o;
  assign pop          = pop_i && head_valid_o;

  assign head_valid_o = (level_q != '0);
  assign head_data_o  = data_q[read_ptr_q];
  assign head_fail_o  = fail_q[read_ptr_q];
  assign level_o      = level_q;

  // Intake opens one cycle after the reset sweeps, so ready is low through reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_q <= 1'b0;
    end else begin
      intake_q <= engine_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      level_q     <= '0;
    end else begin
      if (push) write_ptr_q <= write_ptr_q + PtrW'(1'b1);
      if (pop) read_ptr_q <= read_ptr_q + PtrW'(1'b1);
      level_q <= level_q + PoolLevelW'(push) - PoolLevelW'(pop);
    end
  end

  // A consumed word is cleared at once so no copy of it stays in the pool
  for (genvar entry = 0; entry < PoolWords; entry++) begin : g_entry
    localparam int unsigned Index = entry;

    logic write_entry;
    logic clear_entry;

    assign write_entry = push && (write_ptr_q == PtrW'(Index));
    assign clear_entry = pop && (read_ptr_q == PtrW'(Index));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fail_q[entry] <= 1'b0;
      end else if (write_entry) begin
        fail_q[entry] <= ent_health_fail_i;
      end else if (clear_entry) begin
        fail_q[entry] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (write_entry) begin
        data_q[entry] <= ent_data_i;
      end else if (clear_entry) begin
        data_q[entry] <= '0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(level_in_range, level_q <= PoolLevelW'(PoolWords))
  `PRI_ASSERT(no_ready_before_sweep, !intake_q |-> !ent_ready_o)

endmodule
