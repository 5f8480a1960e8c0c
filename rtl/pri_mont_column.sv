// =============================================================================
// pri_mont_column.sv : carry-save column sum with split carry
// =============================================================================

module pri_mont_column
  import pri_mont_pkg::*;
#(
    parameter int unsigned Terms       = 10,
    parameter int unsigned DigitW      = 64,
    parameter int unsigned CarryW      = 4,
    // 3:2 levels between registers of the tree
    parameter int unsigned StageLevels = 3
) (
    input  logic                     clk_i,
    input  logic [DigitW+CarryW-1:0] terms_i[Terms],
    output logic [       DigitW-1:0] word_o,
    output logic [       CarryW-1:0] carry_o
);

  localparam int unsigned VecW = DigitW + CarryW;
  localparam int unsigned Levels = tree_levels(Terms);
  localparam int unsigned TreeStages = column_latency(Terms, StageLevels) - 1;

  function automatic int unsigned count_at(int unsigned level);
    int unsigned count;
    count = Terms;
    for (int unsigned i = 0; i < level; i++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  // ===========================================================================
  // 3:2 tree to two vectors, registered every few levels
  // ===========================================================================

  // The column sum is below 2^VecW, so every vector is kept modulo 2^VecW.
  logic [VecW-1:0] stage_q[TreeStages][Terms];

  for (genvar stage = 0; stage < TreeStages; stage++) begin : g_stage
    localparam int unsigned First = stage * StageLevels;
    localparam int unsigned Last = (First + StageLevels < Levels) ? First + StageLevels : Levels;

    logic [VecW-1:0] tree    [Levels+1] [Terms];
    logic [VecW-1:0] stage_in[   Terms];

    if (stage == 0) begin : g_first
      assign stage_in = terms_i;
    end else begin : g_next
      assign stage_in = stage_q[stage-1];
    end

    always_comb begin
      for (int unsigned i = 0; i < Levels + 1; i++) begin
        for (int unsigned j = 0; j < Terms; j++) tree[i][j] = '0;
      end
      tree[First] = stage_in;
      for (int unsigned level = First; level < Last; level++) begin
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
      stage_q[stage] <= tree[Last];
    end
  end

  // ===========================================================================
  // Word add, carry bits selected by its carry out
  // ===========================================================================

  logic [VecW-1:0] sum;
  logic [VecW-1:0] carry;

  assign sum   = stage_q[TreeStages-1][0];
  assign carry = (count_at(Levels) > 1) ? stage_q[TreeStages-1][1] : '0;

  logic [  DigitW:0] word_sum;
  logic [CarryW-1:0] high_sum;
  logic [DigitW-1:0] word_q;
  logic [CarryW-1:0] carry_out_q;

  assign word_sum = {1'b0, sum[DigitW-1:0]} + {1'b0, carry[DigitW-1:0]};
  assign high_sum = sum[VecW-1:DigitW] + carry[VecW-1:DigitW];

  always_ff @(posedge clk_i) begin
    word_q      <= word_sum[DigitW-1:0];
    carry_out_q <= word_sum[DigitW] ? high_sum + 1'b1 : high_sum;
  end

  assign word_o  = word_q;
  assign carry_o = carry_out_q;

endmodule
