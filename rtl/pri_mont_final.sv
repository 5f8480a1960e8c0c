// =============================================================================
// pri_mont_final.sv : carry resolve, subtract modulus, select
// =============================================================================

module pri_mont_final #(
    parameter int unsigned DigitW    = 64,
    parameter int unsigned MaxDigits = 64,
    parameter int unsigned CarryW    = 4
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              start_i,
    input  logic [DigitW-1:0] sum_word_i [MaxDigits+1],
    input  logic [CarryW-1:0] sum_carry_i[MaxDigits+1],
    input  logic [DigitW-1:0] modulus_i  [  MaxDigits],
    output logic              valid_o,
    output logic [DigitW-1:0] result_o   [  MaxDigits]
);

  localparam int unsigned Digits = MaxDigits + 1;
  localparam int unsigned WideW = Digits * DigitW;
  localparam int unsigned Lat = 5;

  // ===========================================================================
  // Resolve the redundant sum
  // ===========================================================================

  logic [WideW-1:0] words;
  logic [WideW-1:0] carries;
  logic [WideW-1:0] resolved;

  always_comb begin
    for (int unsigned k = 0; k < Digits; k++) begin
      words[DigitW*k+:DigitW]   = sum_word_i[k];
      carries[DigitW*k+:DigitW] = DigitW'(sum_carry_i[k]);
    end
  end

  // The resolved sum is below 2N, so it has no carry out
  logic resolve_carry_unused;

  pri_mont_wide_add #(
      .Digits(Digits),
      .DigitW(DigitW)
  ) u_resolve (
      .clk_i  (clk_i),
      .a_i    (words),
      .b_i    (carries),
      .carry_i(1'b0),
      .sum_o  (resolved),
      .carry_o(resolve_carry_unused)
  );

  // ===========================================================================
  // Subtract the modulus, always
  // ===========================================================================

  logic [WideW-1:0] modulus_inv;
  logic [WideW-1:0] difference;
  logic             no_borrow;

  always_comb begin
    modulus_inv = '1;
    for (int unsigned k = 0; k < MaxDigits; k++) begin
      modulus_inv[DigitW*k+:DigitW] = ~modulus_i[k];
    end
  end

  pri_mont_wide_add #(
      .Digits(Digits),
      .DigitW(DigitW)
  ) u_subtract (
      .clk_i  (clk_i),
      .a_i    (resolved),
      .b_i    (modulus_inv),
      .carry_i(1'b1),
      .sum_o  (difference),
      .carry_o(no_borrow)
  );

  logic [WideW-1:0] resolved_q[2];

  always_ff @(posedge clk_i) begin
    resolved_q[0] <= resolved;
    resolved_q[1] <= resolved_q[0];
  end

  // ===========================================================================
  // Select
  // ===========================================================================

  logic [DigitW-1:0] result_q[MaxDigits];
  logic [   Lat-1:0] valid_q;

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      result_q <= '{default: '0};
    end else if (valid_q[Lat-2]) begin
      for (int unsigned k = 0; k < MaxDigits; k++) begin
        result_q[k] <= no_borrow ? difference[DigitW*k+:DigitW] : resolved_q[1][DigitW*k+:DigitW];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Lat-2:0], start_i};
    end
  end

  assign valid_o  = valid_q[Lat-1];
  assign result_o = result_q;

endmodule
