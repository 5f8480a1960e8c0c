// =============================================================================
// pri_mont_column.sv : carry-save column sum with split carry
// =============================================================================

module pri_mont_column #(
    parameter int unsigned Terms  = 10,
    parameter int unsigned DigitW = 64,
    parameter int unsigned CarryW = 4
) (
    input  logic                     clk_i,
    input  logic [DigitW+CarryW-1:0] terms_i[Terms],
    output logic [       DigitW-1:0] word_o,
    output logic [       CarryW-1:0] carry_o
);

  localparam int unsigned VecW = DigitW + CarryW;

  function automatic int unsigned count_at(int unsigned level);
    int unsigned count;
    count = Terms;
    for (int unsigned i = 0; i < level; i++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int unsigned levels();
    int unsigned level;
    level = 0;
    while (count_at(
        level
    ) > 2) begin
      level++;
    end
    return level;
  endfunction

  localparam int unsigned Levels = levels();

  // ===========================================================================
  // Stage 1: 3:2 tree to two vectors
  // ===========================================================================

  // The column sum is below 2^VecW, so every vector is kept modulo 2^VecW.
  logic [VecW-1:0] tree    [Levels+1][Terms];
  logic [VecW-1:0] sum_q;
  logic [VecW-1:0] carry_q;

  always_comb begin
    for (int unsigned i = 0; i < Levels + 1; i++) begin
      for (int unsigned j = 0; j < Terms; j++) tree[i][j] = '0;
    end
    for (int unsigned i = 0; i < Terms; i++) begin
      tree[0][i] = terms_i[i];
    end
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned group = 0; group < count_at(level) / 3; group++) begin
        tree[level+1][2*group] = tree[level][3*group] ^ tree[level][3*group+1] ^
            tree[level][3*group+2];
        tree[level+1][2*group+1] = ((tree[level][3*group] & tree[level][3*group+1]) |
                                    (tree[level][3*group] & tree[level][3*group+2]) |
                                    (tree[level][3*group+1] & tree[level][3*group+2])) << 1;
      end
      for (int unsigned rest = 0; rest < count_at(level) % 3; rest++) begin
        tree[level+1][2*(count_at(level)/3)+rest] = tree[level][3*(count_at(level)/3)+rest];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum_q   <= tree[Levels][0];
    carry_q <= (count_at(Levels) > 1) ? tree[Levels][1] : '0;
  end

  // ===========================================================================
  // Stage 2: word add, carry bits selected by its carry out
  // ===========================================================================

  logic [  DigitW:0] word_sum;
  logic [CarryW-1:0] high_sum;
  logic [DigitW-1:0] word_q;
  logic [CarryW-1:0] carry_out_q;

  assign word_sum = {1'b0, sum_q[DigitW-1:0]} + {1'b0, carry_q[DigitW-1:0]};
  assign high_sum = sum_q[VecW-1:DigitW] + carry_q[VecW-1:DigitW];

  always_ff @(posedge clk_i) begin
    word_q      <= word_sum[DigitW-1:0];
    carry_out_q <= word_sum[DigitW] ? high_sum + 1'b1 : high_sum;
  end

  assign word_o  = word_q;
  assign carry_o = carry_out_q;

endmodule
