// =============================================================================
// fv_mont_lane.sv : narrow-digit lane against a shift-and-add product
// =============================================================================

module fv_mont_lane
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW   = 4,
    localparam int unsigned ProductW = 2 * DigitW,
    // factor registers and the product stages
    localparam int unsigned Latency  = 1 + MulStages
) (
    input logic              clk_i,
    input logic [DigitW-1:0] x_i,
    input logic [DigitW-1:0] y_i
);

  logic [ProductW-1:0] product;

  pri_mont_lane #(
      .DigitW(DigitW)
  ) u_lane (
      .clk_i(clk_i),
      .x_i  (x_i),
      .y_i  (y_i),
      .p_o  (product)
  );

  // ===========================================================================
  // Expected products
  // ===========================================================================

  // Formed by shifts and adds, not by the multiply operator of the lane
  function automatic logic [ProductW-1:0] shift_add(logic [DigitW-1:0] x, logic [DigitW-1:0] y);
    logic [ProductW-1:0] sum;
    sum = '0;
    for (int unsigned b = 0; b < DigitW; b++) begin
      if (y[b]) sum = sum + (ProductW'(x) << b);
    end
    return sum;
  endfunction

  logic [ProductW-1:0] expected_q[Latency];
  logic [  DigitW-1:0] x_past;
  logic [  DigitW-1:0] y_past;

  // Cycles since the start, from this declared value
  /* verilator lint_off PROCASSINIT */
  logic [ Latency-1:0] filled_q = '0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    filled_q <= {filled_q[Latency-2:0], 1'b1};
    expected_q[0] <= shift_add(x_i, y_i);
    for (int unsigned i = 1; i < Latency; i++) expected_q[i] <= expected_q[i-1];
    x_past <= u_lane.x_q;
    y_past <= u_lane.y_q;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [ProductW-1:0] first_stage;
  logic                first_ok;
  logic                range_ok;
  logic [ProductW-1:0] expected;

  // The first product stage is the stage that the table proofs cut and tie
  // to their table, so the product of the two digits meets the table's rules
  assign first_stage = u_lane.g_small.stage_q[0];
  assign expected = expected_q[Latency-1];
  assign first_ok = first_stage == shift_add(x_past, y_past);
  assign range_ok = 32'(first_stage) <= (2 ** DigitW - 1) ** 2 &&
      (x_past != '0 && y_past != '0 || first_stage == '0);

`ifdef FORMAL
  MontLaneFirstStage :
  assert property (@(posedge clk_i) !filled_q[0] || first_ok);
  MontLaneRange :
  assert property (@(posedge clk_i) !filled_q[0] || range_ok);
  MontLaneProduct :
  assert property (@(posedge clk_i) !filled_q[Latency-1] || product == expected);
`endif

endmodule
