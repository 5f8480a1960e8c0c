// =============================================================================
// fv_mont_identity.sv : Montgomery identity of the proof reference
// =============================================================================

module fv_mont_identity #(
    parameter  int unsigned DigitW      = 4,
    parameter  int unsigned BlockDigits = 2,
    parameter  int unsigned Words       = 3,
    // The first block's dropped digits are assumed zero, as the exhaustive
    // check of that block shows, when set
    parameter  bit          FirstExact  = 1'b0,
    localparam int unsigned ValueW      = DigitW * Words,
    localparam int unsigned BlockW      = DigitW * BlockDigits,
    localparam int unsigned Blocks      = (Words + BlockDigits - 1) / BlockDigits,
    localparam int unsigned RefW        = ValueW + BlockW + 3,
    localparam int unsigned IdentityW   = 2 * ValueW + 2
) (
    // The proof has no state, the clock only sets the step
    /* verilator lint_off UNUSEDSIGNAL */
    input logic              clk_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ValueW-1:0] n_i,
    input logic [ValueW-1:0] a_i,
    input logic [ValueW-1:0] b_i,
    input logic [BlockW-1:0] nprime_i
);

  logic [   BlockW-1:0] low         [Blocks];
  logic [   BlockW-1:0] m           [Blocks];
  logic [     RefW-1:0] t;
  logic [   ValueW-1:0] result;
  logic [IdentityW-1:0] ab;
  logic [IdentityW-1:0] mn;
  logic                 exact;

  fv_mont_reference #(
      .DigitW     (DigitW),
      .BlockDigits(BlockDigits),
      .Words      (Words)
  ) u_reference (
      .n_i     (n_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .nprime_i(nprime_i),
      .table_i ('0),
      .low_o   (low),
      .m_o     (m),
      .t_o     (t),
      .result_o(result),
      .ab_o    (ab),
      .mn_o    (mn),
      .exact_o (exact)
  );

  // ===========================================================================
  // Assumptions of the half engine proofs
  // ===========================================================================

  logic [IdentityW-1:0] modulus_r;
  logic [IdentityW-1:0] quotient;
  logic                 operands_ok;
  logic                 nprime_ok;

  // Products are formed digit by digit, as the reference sums them
  assign modulus_r = IdentityW'(n_i) << ValueW;
  assign operands_ok = n_i[0] && ab < modulus_r;
  assign nprime_ok = BlockW'(nprime_i * BlockW'(n_i)) == '1;

  always_comb begin
    for (int unsigned k = 0; k < Blocks; k++) begin
      quotient[BlockW*k+:BlockW] = m[k];
    end
    quotient[IdentityW-1:BlockW*Blocks] = '0;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Every dropped block is zero, so T*R = A*B + M*N with M below R. T < 2N,
  // and the selected result is T or T - N below N, so it equals
  // A*B*R^-1 mod N.
  logic identity_ok;
  logic bound_ok;
  logic result_ok;

  assign identity_ok = exact && (IdentityW'(t) << ValueW) == ab + mn &&
      quotient < (IdentityW'(1) << ValueW);
  assign bound_ok = t < (RefW'(n_i) << 1);
  assign result_ok = result < n_i &&
      ((IdentityW'(result) << ValueW) == ab + mn ||
       (IdentityW'(result) << ValueW) + modulus_r == ab + mn);

`ifdef FORMAL
  // Combinational, so the properties are immediate assertions
  logic first_exact;

  assign first_exact = (u_reference.partial[0] & ((RefW'(1) << BlockW) - 1'b1)) == '0;

  always_comb begin
    assume (operands_ok);
    assume (nprime_ok);
    if (FirstExact) assume (first_exact);
    MontReferenceIdentity : assert (identity_ok);
    MontReferenceBound : assert (bound_ok);
    MontReferenceResult : assert (result_ok);
  end
`endif

endmodule
