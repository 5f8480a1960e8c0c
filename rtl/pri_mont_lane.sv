// =============================================================================
// pri_mont_lane.sv : one array lane, operand registers and multiplier
// =============================================================================

module pri_mont_lane
  import pri_mont_pkg::*;
#(
    parameter int unsigned DigitW = 64
) (
    input  logic                clk_i,
    input  logic [  DigitW-1:0] x_i,
    input  logic [  DigitW-1:0] y_i,
    output logic [2*DigitW-1:0] p_o
);

  logic [DigitW-1:0] x_q;
  logic [DigitW-1:0] y_q;

  always_ff @(posedge clk_i) begin
    x_q <= x_i;
    y_q <= y_i;
  end

  if (DigitW == 64) begin : g_mul64
    pri_mul64 u_mul (
        .clk_i(clk_i),
        .a_i  (x_q),
        .b_i  (y_q),
        .p_o  (p_o)
    );
  end else begin : g_small
    // Narrow digits for the formal and exhaustive instances keep the same depth
    logic [2*DigitW-1:0] stage_q[MulStages];

    always_ff @(posedge clk_i) begin
      stage_q[0] <= x_q * y_q;
      for (int unsigned i = 1; i < MulStages; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end

    assign p_o = stage_q[MulStages-1];
  end

endmodule
