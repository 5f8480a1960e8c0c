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
    input  logic [DigitW+CarryW-1:0] terms_i       [Terms],
    output logic [       DigitW-1:0] word_o,
    output logic [       CarryW-1:0] carry_o,
    // the two vectors of the last tree stage, before the word is resolved
    output logic [DigitW+CarryW-1:0] vector_sum_o,
    output logic [DigitW+CarryW-1:0] vector_carry_o
);

  localparam int unsigned VecW = DigitW + CarryW;
  localparam int unsigned Levels = tree_levels(Terms);
  localparam int unsigned TreeStages = column_latency(Terms, StageLevels) - 1;
  // The word add is split in chunks of a quarter word, whose sums are taken
  // in the last tree stage and resolved by a lookahead in the stage after it
  localparam int unsigned ChunkW = (DigitW % 4 == 0) ? DigitW / 4 : DigitW;
  localparam int unsigned Chunks = DigitW / ChunkW;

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
  // Each stage registers only the vectors that its levels leave.
  logic [VecW-1:0] stage_out  [TreeStages][Terms];
  logic [VecW-1:0] last_sum;
  logic [VecW-1:0] last_carry;

  for (genvar stage = 0; stage < TreeStages; stage++) begin : g_stage
    localparam int unsigned First = stage * StageLevels;
    localparam int unsigned Last = (First + StageLevels < Levels) ? First + StageLevels : Levels;
    localparam int unsigned Outputs = count_at(Last);

    logic [VecW-1:0] tree    [Levels+1] [Terms];
    logic [VecW-1:0] stage_in[   Terms];

    if (stage == 0) begin : g_first
      assign stage_in = terms_i;
    end else begin : g_next
      assign stage_in = stage_out[stage-1];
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

    if (stage + 1 < TreeStages) begin : g_register
      logic [VecW-1:0] vector_q[Outputs];

      always_ff @(posedge clk_i) begin
        for (int unsigned j = 0; j < Outputs; j++) vector_q[j] <= tree[Last][j];
      end

      for (genvar j = 0; j < Terms; j++) begin : g_out
        if (j < Outputs) begin : g_used
          assign stage_out[stage][j] = vector_q[j];
        end else begin : g_empty
          assign stage_out[stage][j] = '0;
        end
      end
    end else begin : g_final
      // The last stage feeds the chunk sums alone
      for (genvar j = 0; j < Terms; j++) begin : g_out
        assign stage_out[stage][j] = '0;
      end
      assign last_sum   = tree[Last][0];
      assign last_carry = (Outputs > 1) ? tree[Last][1] : '0;
    end
  end

  // ===========================================================================
  // Chunk sums, generate and propagate of the two vectors
  // ===========================================================================

  logic [ChunkW-1:0] sum0_q  [Chunks];
  logic [ChunkW-1:0] sum1_q  [Chunks];
  logic [Chunks-1:0] gen_q;
  logic [Chunks-1:0] prop_q;
  logic [CarryW-1:0] high0_q;
  logic [CarryW-1:0] high1_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Chunks; k++) begin
      {gen_q[k], sum0_q[k]} <= {1'b0, last_sum[ChunkW*k+:ChunkW]} +
          {1'b0, last_carry[ChunkW*k+:ChunkW]};
      {prop_q[k], sum1_q[k]} <= {1'b0, last_sum[ChunkW*k+:ChunkW]} +
          {1'b0, last_carry[ChunkW*k+:ChunkW]} + (ChunkW + 1)'(1'b1);
    end
    high0_q <= last_sum[VecW-1:DigitW] + last_carry[VecW-1:DigitW];
    high1_q <= last_sum[VecW-1:DigitW] + last_carry[VecW-1:DigitW] + CarryW'(1'b1);
  end

  // ===========================================================================
  // Word resolved by lookahead, carry bits selected by its carry out
  // ===========================================================================

  logic [Chunks-1:0] group_gen;
  logic [Chunks-1:0] group_prop;
  logic [DigitW-1:0] word;

  // Kogge-Stone prefix. Prop includes gen, so the OR form is exact.
  always_comb begin
    group_gen  = gen_q;
    group_prop = prop_q;
    for (int unsigned span = 1; span < Chunks; span = span * 2) begin
      for (int unsigned k = Chunks - 1; k >= span; k--) begin
        group_gen[k]  = group_gen[k] | (group_prop[k] & group_gen[k-span]);
        group_prop[k] = group_prop[k] & group_prop[k-span];
      end
    end
    word[ChunkW-1:0] = sum0_q[0];
    for (int unsigned k = 1; k < Chunks; k++) begin
      word[ChunkW*k+:ChunkW] = group_gen[k-1] ? sum1_q[k] : sum0_q[k];
    end
  end

  logic [DigitW-1:0] word_q;
  logic [CarryW-1:0] carry_out_q;

  always_ff @(posedge clk_i) begin
    word_q      <= word;
    carry_out_q <= group_gen[Chunks-1] ? high1_q : high0_q;
  end

  assign word_o         = word_q;
  assign carry_o        = carry_out_q;
  assign vector_sum_o   = last_sum;
  assign vector_carry_o = last_carry;

endmodule
