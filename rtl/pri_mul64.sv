// =============================================================================
// pri_mul64.sv : 64x64 multiplier, five stages of 16x16 tiles
// =============================================================================

module pri_mul64 (
    input  logic         clk_i,
    input  logic [ 63:0] a_i,
    input  logic [ 63:0] b_i,
    output logic [127:0] p_o
);

  localparam int unsigned TileW = 16;
  localparam int unsigned Tiles = 4;
  localparam int unsigned ProdW = 128;
  localparam int unsigned Rows = 4 * Tiles;
  localparam int unsigned Stage2Out = 4;

  typedef logic [ProdW-1:0] vec_t;

  function automatic int unsigned count_at(int unsigned first, int unsigned level);
    int unsigned count;
    count = first;
    for (int unsigned i = 0; i < level; i++) begin
      count = count - count / 3;
    end
    return count;
  endfunction

  function automatic int unsigned levels_to(int unsigned first, int unsigned target);
    int unsigned level;
    level = 0;
    while (count_at(
        first, level
    ) > target) begin
      level++;
    end
    return level;
  endfunction

  localparam int unsigned Levels2 = levels_to(Rows, Stage2Out);
  localparam int unsigned Levels3 = levels_to(Stage2Out, 2);

  // ===========================================================================
  // Stage 1: tiles
  // ===========================================================================

  logic [2*TileW-1:0] tile_sum  [Tiles][Tiles];
  logic [2*TileW-1:0] tile_carry[Tiles][Tiles];

  for (genvar i = 0; i < Tiles; i++) begin : g_row
    for (genvar j = 0; j < Tiles; j++) begin : g_col
      pri_mul_tile #(
          .TileW(TileW)
      ) u_tile (
          .clk_i  (clk_i),
          .a_i    (a_i[TileW*i+:TileW]),
          .b_i    (b_i[TileW*j+:TileW]),
          .sum_o  (tile_sum[i][j]),
          .carry_o(tile_carry[i][j])
      );
    end
  end

  // ===========================================================================
  // Stage 2: sixteen packed rows to four
  // ===========================================================================

  // Tiles of one row with equal column parity do not overlap, so each tile
  // output packs beside its neighbour without an adder.
  vec_t tree2   [Levels2+1] [Rows];
  vec_t level2_q[Stage2Out];

  always_comb begin
    for (int unsigned i = 0; i <= Levels2; i++) begin
      for (int unsigned j = 0; j < Rows; j++) tree2[i][j] = '0;
    end
    for (int unsigned i = 0; i < Tiles; i++) begin
      tree2[0][4*i]   = vec_t'({tile_sum[i][2], tile_sum[i][0]}) << (TileW * i);
      tree2[0][4*i+1] = vec_t'({tile_carry[i][2], tile_carry[i][0]}) << (TileW * i);
      tree2[0][4*i+2] = vec_t'({tile_sum[i][3], tile_sum[i][1]}) << (TileW * (i + 1));
      tree2[0][4*i+3] = vec_t'({tile_carry[i][3], tile_carry[i][1]}) << (TileW * (i + 1));
    end
    for (int unsigned level = 0; level < Levels2; level++) begin
      for (int unsigned group = 0; group < count_at(Rows, level) / 3; group++) begin
        tree2[level+1][2*group] = tree2[level][3*group] ^ tree2[level][3*group+1] ^
            tree2[level][3*group+2];
        tree2[level+1][2*group+1] = ((tree2[level][3*group] & tree2[level][3*group+1]) |
                                     (tree2[level][3*group] & tree2[level][3*group+2]) |
                                     (tree2[level][3*group+1] & tree2[level][3*group+2])) << 1;
      end
      for (int unsigned rest = 0; rest < count_at(Rows, level) % 3; rest++) begin
        tree2[level+1][2*(count_at(Rows, level)/3)+rest] =
            tree2[level][3*(count_at(Rows, level)/3)+rest];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Stage2Out; k++) begin
      level2_q[k] <= tree2[Levels2][k];
    end
  end

  // ===========================================================================
  // Stage 3: four vectors to two
  // ===========================================================================

  vec_t tree3    [Levels3+1][Stage2Out];
  vec_t sum3_q;
  vec_t carry3_q;

  always_comb begin
    for (int unsigned i = 0; i <= Levels3; i++) begin
      for (int unsigned j = 0; j < Stage2Out; j++) tree3[i][j] = '0;
    end
    for (int unsigned k = 0; k < Stage2Out; k++) begin
      tree3[0][k] = level2_q[k];
    end
    for (int unsigned level = 0; level < Levels3; level++) begin
      for (int unsigned group = 0; group < count_at(Stage2Out, level) / 3; group++) begin
        tree3[level+1][2*group] = tree3[level][3*group] ^ tree3[level][3*group+1] ^
            tree3[level][3*group+2];
        tree3[level+1][2*group+1] = ((tree3[level][3*group] & tree3[level][3*group+1]) |
                                     (tree3[level][3*group] & tree3[level][3*group+2]) |
                                     (tree3[level][3*group+1] & tree3[level][3*group+2])) << 1;
      end
      for (int unsigned rest = 0; rest < count_at(Stage2Out, level) % 3; rest++) begin
        tree3[level+1][2*(count_at(Stage2Out, level)/3)+rest] =
            tree3[level][3*(count_at(Stage2Out, level)/3)+rest];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum3_q   <= tree3[Levels3][0];
    carry3_q <= tree3[Levels3][1];
  end

  // ===========================================================================
  // Stage 4: chunk sums for both carry-ins
  // ===========================================================================

  localparam int unsigned ChunkW = 32;
  localparam int unsigned Chunks = ProdW / ChunkW;

  logic [ChunkW-1:0] sum0_q [Chunks];
  logic [ChunkW-1:0] sum1_q [Chunks];
  logic [Chunks-1:0] gen_q;
  logic [Chunks-1:0] prop_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Chunks; k++) begin
      {gen_q[k], sum0_q[k]} <= {1'b0, sum3_q[ChunkW*k+:ChunkW]} +
          {1'b0, carry3_q[ChunkW*k+:ChunkW]};
      {prop_q[k], sum1_q[k]} <= {1'b0, sum3_q[ChunkW*k+:ChunkW]} +
          {1'b0, carry3_q[ChunkW*k+:ChunkW]} + (ChunkW + 1)'(1'b1);
    end
  end

  // ===========================================================================
  // Stage 5: chunk carries and select
  // ===========================================================================

  logic [ProdW-1:0] p_q;

  always_ff @(posedge clk_i) begin
    logic chunk_carry;
    chunk_carry = 1'b0;
    for (int unsigned k = 0; k < Chunks; k++) begin
      p_q[ChunkW*k+:ChunkW] <= chunk_carry ? sum1_q[k] : sum0_q[k];
      chunk_carry = gen_q[k] | (prop_q[k] & chunk_carry);
    end
  end

  assign p_o = p_q;

endmodule
