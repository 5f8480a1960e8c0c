// =============================================================================
// pri_mont_quotient.sv : block quotient and low-block products
// =============================================================================

module pri_mont_quotient
  import pri_mont_pkg::*;
#(
    parameter int unsigned DigitW = 64,
    parameter int unsigned BlockDigits = 4,
    parameter int unsigned StageLevels = 3,
    parameter int unsigned Products = BlockDigits * (BlockDigits + 1) / 2,
    // Partial products of the first issue cycle, the rest follow a cycle later
    parameter int unsigned FirstProducts = Products,
    localparam int unsigned LateW = (Products > FirstProducts) ? Products - FirstProducts : 1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // low block of the running sum as two vectors
    input  logic                          sum_valid_i,
    input  logic [DigitW*BlockDigits-1:0] sum_a_i,
    input  logic [DigitW*BlockDigits-1:0] sum_b_i,
    output logic                          sum_valid_o,
    output logic                          sum_soon_o,
    output logic [DigitW*BlockDigits-1:0] sum_o,
    // truncated product lo(a * b + addend)
    input  logic                          prod_valid_i,
    input  logic [          2*DigitW-1:0] prod_i        [FirstProducts],
    input  logic [          2*DigitW-1:0] late_i        [        LateW],
    input  logic [DigitW*BlockDigits-1:0] addend_i,
    output logic                          result_valid_o,
    output logic                          result_soon_o,
    output logic [DigitW*BlockDigits-1:0] result_o
);

  localparam int unsigned BlockW = DigitW * BlockDigits;
  localparam int unsigned AddLat = 2;

  // ===========================================================================
  // Low block of the running sum
  // ===========================================================================

  // Sums are taken modulo the block width, so their carries are not used
  logic sum_carry_unused;

  pri_mont_wide_add #(
      .Digits(BlockDigits),
      .DigitW(DigitW)
  ) u_sum_add (
      .clk_i  (clk_i),
      .a_i    (sum_a_i),
      .b_i    (sum_b_i),
      .carry_i(1'b0),
      .sum_o  (sum_o),
      .carry_o(sum_carry_unused)
  );

  // ===========================================================================
  // Block product, carry-save over the block width
  // ===========================================================================

  // Every partial product is placed at its digit weight and cut to the block
  // width, so the carries out of the top are dropped as lo() requires. The
  // first stage reduces the products of the first issue cycle, and the late
  // products of the second cycle join the second stage.
  typedef logic [BlockW-1:0] vector_t;

  function automatic int unsigned count_after(int unsigned terms, int unsigned levels);
    int unsigned count;
    count = terms;
    for (int unsigned i = 0; i < levels; i++) begin
      if (count > 2) count = count - count / 3;
    end
    return count;
  endfunction

  function automatic vector_t placed(logic [2*DigitW-1:0] product, int unsigned index);
    int unsigned weight;
    weight = pair_a(BlockDigits, index) + pair_b(BlockDigits, index);
    return vector_t'((BlockW + 2 * DigitW)'(product) << (DigitW * weight));
  endfunction

  localparam int unsigned EarlyTerms = FirstProducts + 1;
  localparam int unsigned EarlyKept = count_after(EarlyTerms, StageLevels);
  localparam int unsigned LateProducts = Products - FirstProducts;
  localparam int unsigned LateTerms = EarlyKept + LateProducts;
  localparam int unsigned LateLevels = tree_levels(LateTerms);
  localparam int unsigned TreeDepth = (StageLevels > LateLevels) ? StageLevels : LateLevels;

  vector_t early_tree   [TreeDepth+1] [EarlyTerms];
  vector_t early_q      [  EarlyKept];
  vector_t late_tree    [TreeDepth+1] [ LateTerms];
  vector_t sum_vector;
  vector_t carry_vector;

  always_comb begin
    early_tree       = '{default: '0};
    early_tree[0][0] = addend_i;
    for (int unsigned l = 0; l < FirstProducts; l++) early_tree[0][1+l] = placed(prod_i[l], l);
    for (int unsigned level = 0; level < StageLevels; level++) begin
      int unsigned count;
      count = count_after(EarlyTerms, level);
      if (count > 2) begin
        for (int unsigned group = 0; group < count / 3; group++) begin
          early_tree[level+1][2*group] = early_tree[level][3*group] ^
              early_tree[level][3*group+1] ^ early_tree[level][3*group+2];
          early_tree[level+1][2*group+1] = ((early_tree[level][3*group] &
                                             early_tree[level][3*group+1]) |
                                            (early_tree[level][3*group] &
                                             early_tree[level][3*group+2]) |
                                            (early_tree[level][3*group+1] &
                                             early_tree[level][3*group+2])) << 1;
        end
        for (int unsigned rest = 0; rest < count % 3; rest++) begin
          early_tree[level+1][2*(count/3)+rest] = early_tree[level][3*(count/3)+rest];
        end
      end else begin
        early_tree[level+1] = early_tree[level];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned j = 0; j < EarlyKept; j++) early_q[j] <= early_tree[StageLevels][j];
  end

  always_comb begin
    late_tree = '{default: '0};
    for (int unsigned j = 0; j < EarlyKept; j++) late_tree[0][j] = early_q[j];
    for (int l = 0; l < int'(LateProducts); l++) begin
      late_tree[0][EarlyKept+l] = placed(late_i[l], FirstProducts + 32'(l));
    end
    for (int level = 0; level < int'(LateLevels); level++) begin
      int unsigned count;
      count = count_after(LateTerms, 32'(level));
      for (int unsigned group = 0; group < count / 3; group++) begin
        late_tree[level+1][2*group] = late_tree[level][3*group] ^ late_tree[level][3*group+1] ^
            late_tree[level][3*group+2];
        late_tree[level+1][2*group+1] = ((late_tree[level][3*group] &
                                          late_tree[level][3*group+1]) |
                                         (late_tree[level][3*group] &
                                          late_tree[level][3*group+2]) |
                                         (late_tree[level][3*group+1] &
                                          late_tree[level][3*group+2])) << 1;
      end
      for (int unsigned rest = 0; rest < count % 3; rest++) begin
        late_tree[level+1][2*(count/3)+rest] = late_tree[level][3*(count/3)+rest];
      end
    end
    sum_vector   = late_tree[LateLevels][0];
    carry_vector = (LateTerms > 1) ? late_tree[LateLevels][1] : '0;
  end

  // Results are taken modulo the block width
  logic result_carry_unused;

  pri_mont_wide_add #(
      .Digits(BlockDigits),
      .DigitW(DigitW)
  ) u_result_add (
      .clk_i  (clk_i),
      .a_i    (sum_vector),
      .b_i    (carry_vector),
      .carry_i(1'b0),
      .sum_o  (result_o),
      .carry_o(result_carry_unused)
  );

  // ===========================================================================
  // Valid pipelines
  // ===========================================================================

  logic [AddLat-1:0] sum_valid_q;
  logic [  AddLat:0] result_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q    <= '0;
      result_valid_q <= '0;
    end else begin
      sum_valid_q    <= {sum_valid_q[AddLat-2:0], sum_valid_i};
      result_valid_q <= {result_valid_q[AddLat-1:0], prod_valid_i};
    end
  end

  assign sum_valid_o    = sum_valid_q[AddLat-1];
  assign result_valid_o = result_valid_q[AddLat];
  // Valid in the next cycle, so a lane row can be issued a cycle ahead of it
  assign sum_soon_o     = sum_valid_q[AddLat-2];
  assign result_soon_o  = result_valid_q[AddLat-1];

endmodule
