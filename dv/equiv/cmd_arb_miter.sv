// =============================================================================
// cmd_arb_miter.sv : release and revised command arbiter side by side
// =============================================================================

// Both arbiters take the same inputs, and every output is compared from the
// first cycle after a reset. Registers start in any state, so the reset is
// what makes the two agree.
module cmd_arb_miter (
    input              clk_i,
    input              rst_ni,
    input  [      1:0] valid_i,
    input  [2*`W-1:0]  cmd_i,
    input              flush_i,
    input              start_i,
    input              start_grant_i,
    input              ready_i
);
  wire [   1:0] gold_ready;
  wire [   1:0] gate_ready;
  wire          gold_valid;
  wire          gate_valid;
  wire [`W-1:0] gold_cmd;
  wire [`W-1:0] gate_cmd;
  wire          gold_owner;
  wire          gate_owner;

  cmd_arb_gold u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_i),
      .ready_o      (gold_ready),
      .cmd_i        (cmd_i),
      .flush_i      (flush_i),
      .start_i      (start_i),
      .start_grant_i(start_grant_i),
      .valid_o      (gold_valid),
      .ready_i      (ready_i),
      .cmd_o        (gold_cmd),
      .owner_o      (gold_owner)
  );

  cmd_arb_gate u_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_i),
      .ready_o      (gate_ready),
      .cmd_i        (cmd_i),
      .flush_i      (flush_i),
      .start_i      (start_i),
      .start_grant_i(start_grant_i),
      .valid_o      (gate_valid),
      .ready_i      (ready_i),
      .cmd_o        (gate_cmd),
      .owner_o      (gate_owner)
  );

  reg reset_seen = 1'b0;

  always @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  always @* begin
    if (reset_seen && rst_ni) begin
      assert (gold_ready == gate_ready);
      assert (gold_valid == gate_valid);
      assert (gold_cmd == gate_cmd);
      assert (gold_owner == gate_owner);
    end
  end

endmodule
