// =============================================================================
// pri_mont_wide_add.sv : two-stage multi-word add with carry lookahead
// =============================================================================

module pri_mont_wide_add #(
    parameter int unsigned Digits = 4,
    parameter int unsigned DigitW = 64
) (
    input  logic                     clk_i,
    input  logic [Digits*DigitW-1:0] a_i,
    input  logic [Digits*DigitW-1:0] b_i,
    input  logic                     carry_i,
    output logic [Digits*DigitW-1:0] sum_o,
    output logic                     carry_o
);

  // Chunks of a quarter word keep the first stage short. Synthesis builds a
  // sum with a mostly zero operand as a ripple incrementer, and at 32 bits and
  // more that missed the clock at the slow corner.
  localparam int unsigned ChunkW = (DigitW % 4 == 0) ? DigitW / 4 : DigitW;
  localparam int unsigned Chunks = Digits * DigitW / ChunkW;
  localparam int unsigned WideW = Digits * DigitW;

  // ===========================================================================
  // Stage 1: per-chunk sums, generate and propagate
  // ===========================================================================

  logic [ChunkW-1:0] sum0_q     [Chunks];
  logic [ChunkW-1:0] sum1_q     [Chunks];
  logic [Chunks-1:0] gen_q;
  logic [Chunks-1:0] prop_q;
  logic              carry_in_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Chunks; k++) begin
      {gen_q[k], sum0_q[k]} <= {1'b0, a_i[ChunkW*k+:ChunkW]} + {1'b0, b_i[ChunkW*k+:ChunkW]};
      {prop_q[k], sum1_q[k]} <= {1'b0, a_i[ChunkW*k+:ChunkW]} + {1'b0, b_i[ChunkW*k+:ChunkW]} +
          (ChunkW + 1)'(1'b1);
    end
    carry_in_q <= carry_i;
  end

  // ===========================================================================
  // Stage 2: lookahead and select
  // ===========================================================================

  logic [Chunks-1:0] group_gen;
  logic [Chunks-1:0] group_prop;
  logic [  Chunks:0] carry;

  // Kogge-Stone prefix. Prop includes gen, so the OR form is exact.
  always_comb begin
    group_gen    = gen_q;
    group_prop   = prop_q;
    group_gen[0] = gen_q[0] | (prop_q[0] & carry_in_q);
    for (int unsigned span = 1; span < Chunks; span = span * 2) begin
      for (int unsigned k = Chunks - 1; k >= span; k--) begin
        group_gen[k]  = group_gen[k] | (group_prop[k] & group_gen[k-span]);
        group_prop[k] = group_prop[k] & group_prop[k-span];
      end
    end
    carry = {group_gen, carry_in_q};
  end

  logic [WideW-1:0] sum_q;
  logic             carry_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Chunks; k++) begin
      sum_q[ChunkW*k+:ChunkW] <= carry[k] ? sum1_q[k] : sum0_q[k];
    end
    carry_q <= carry[Chunks];
  end

  assign sum_o   = sum_q;
  assign carry_o = carry_q;

endmodule
