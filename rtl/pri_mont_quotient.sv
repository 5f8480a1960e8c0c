// =============================================================================
// pri_mont_quotient.sv : block quotient and low-block products
// =============================================================================

module pri_mont_quotient
  import pri_mont_pkg::*;
#(
    parameter int unsigned DigitW      = 64,
    parameter int unsigned BlockDigits = 4,
    parameter int unsigned CarryW      = 4,
    parameter int unsigned StageLevels = 3,
    parameter int unsigned Products    = BlockDigits * (BlockDigits + 1) / 2
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // low block of the running sum, redundant
    input  logic                          sum_valid_i,
    input  logic [            DigitW-1:0] sum_word_i    [BlockDigits],
    input  logic [            CarryW-1:0] sum_carry_i   [BlockDigits],
    output logic                          sum_valid_o,
    output logic [DigitW*BlockDigits-1:0] sum_o,
    // truncated product lo(a * b + addend)
    input  logic                          prod_valid_i,
    input  logic [          2*DigitW-1:0] prod_i        [   Products],
    input  logic [DigitW*BlockDigits-1:0] addend_i,
    output logic                          result_valid_o,
    output logic [DigitW*BlockDigits-1:0] result_o
);

  localparam int unsigned BlockW = DigitW * BlockDigits;
  localparam int unsigned ColumnTerms = 2 * BlockDigits;
  localparam int unsigned VecW = DigitW + CarryW;
  localparam int unsigned AddLat = 2;
  localparam int unsigned ColumnLat = column_latency(ColumnTerms, StageLevels);

  // ===========================================================================
  // Low block of the running sum
  // ===========================================================================

  logic [BlockW-1:0] sum_words;
  logic [BlockW-1:0] sum_carries;

  always_comb begin
    sum_carries = '0;
    for (int unsigned k = 0; k < BlockDigits; k++) begin
      sum_words[DigitW*k+:DigitW] = sum_word_i[k];
      if (k + 1 < BlockDigits) begin
        sum_carries[DigitW*(k+1)+:DigitW] = DigitW'(sum_carry_i[k]);
      end
    end
  end

  // Sums are taken modulo the block width, so their carries are not used
  logic sum_carry_unused;
  logic result_carry_unused;

  pri_mont_wide_add #(
      .Digits(BlockDigits),
      .DigitW(DigitW)
  ) u_sum_add (
      .clk_i  (clk_i),
      .a_i    (sum_words),
      .b_i    (sum_carries),
      .carry_i(1'b0),
      .sum_o  (sum_o),
      .carry_o(sum_carry_unused)
  );

  // ===========================================================================
  // Product columns
  // ===========================================================================

  logic [  VecW-1:0] column_terms[BlockDigits] [ColumnTerms];
  logic [DigitW-1:0] column_word [BlockDigits];
  logic [CarryW-1:0] column_carry[BlockDigits];

  always_comb begin
    for (int unsigned i = 0; i < BlockDigits; i++) begin
      for (int unsigned j = 0; j < ColumnTerms; j++) column_terms[i][j] = '0;
    end
    for (int unsigned d = 0; d < BlockDigits; d++) begin
      int unsigned slot;
      slot                  = 0;
      column_terms[d][slot] = VecW'(addend_i[DigitW*d+:DigitW]);
      slot++;
      for (int unsigned l = 0; l < Products; l++) begin
        if (pair_a(BlockDigits, l) + pair_b(BlockDigits, l) == d) begin
          column_terms[d][slot] = VecW'(prod_i[l][DigitW-1:0]);
          slot++;
        end
        if (pair_a(BlockDigits, l) + pair_b(BlockDigits, l) + 1 == d) begin
          column_terms[d][slot] = VecW'(prod_i[l][2*DigitW-1:DigitW]);
          slot++;
        end
      end
    end
  end

  for (genvar d = 0; d < BlockDigits; d++) begin : g_column
    pri_mont_column #(
        .Terms      (ColumnTerms),
        .DigitW     (DigitW),
        .CarryW     (CarryW),
        .StageLevels(StageLevels)
    ) u_column (
        .clk_i  (clk_i),
        .terms_i(column_terms[d]),
        .word_o (column_word[d]),
        .carry_o(column_carry[d])
    );
  end

  logic [BlockW-1:0] column_words;
  logic [BlockW-1:0] column_carries;

  always_comb begin
    column_carries = '0;
    for (int unsigned k = 0; k < BlockDigits; k++) begin
      column_words[DigitW*k+:DigitW] = column_word[k];
      if (k + 1 < BlockDigits) begin
        column_carries[DigitW*(k+1)+:DigitW] = DigitW'(column_carry[k]);
      end
    end
  end

  pri_mont_wide_add #(
      .Digits(BlockDigits),
      .DigitW(DigitW)
  ) u_result_add (
      .clk_i  (clk_i),
      .a_i    (column_words),
      .b_i    (column_carries),
      .carry_i(1'b0),
      .sum_o  (result_o),
      .carry_o(result_carry_unused)
  );

  // ===========================================================================
  // Valid pipelines
  // ===========================================================================

  logic [          AddLat-1:0] sum_valid_q;
  logic [ColumnLat+AddLat-1:0] result_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q    <= '0;
      result_valid_q <= '0;
    end else begin
      sum_valid_q    <= {sum_valid_q[AddLat-2:0], sum_valid_i};
      result_valid_q <= {result_valid_q[ColumnLat+AddLat-2:0], prod_valid_i};
    end
  end

  assign sum_valid_o    = sum_valid_q[AddLat-1];
  assign result_valid_o = result_valid_q[ColumnLat+AddLat-1];

endmodule
