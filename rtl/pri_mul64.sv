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
  // output packs beside its neighbour without an adder. Each level of the
  // trees is its own array, so no level is evaluated past its rows.
  vec_t packed_rows[Rows];

  for (genvar i = 0; i < Tiles; i++) begin : g_pack
    localparam int unsigned EvenLow = TileW * i;
    localparam int unsigned OddLow = TileW * (i + 1);

    always_comb begin
      packed_rows[4*i]                     = '0;
      packed_rows[4*i][EvenLow+:4*TileW]   = {tile_sum[i][2], tile_sum[i][0]};
      packed_rows[4*i+1]                   = '0;
      packed_rows[4*i+1][EvenLow+:4*TileW] = {tile_carry[i][2], tile_carry[i][0]};
      packed_rows[4*i+2]                   = '0;
      packed_rows[4*i+2][OddLow+:4*TileW]  = {tile_sum[i][3], tile_sum[i][1]};
      packed_rows[4*i+3]                   = '0;
      packed_rows[4*i+3][OddLow+:4*TileW]  = {tile_carry[i][3], tile_carry[i][1]};
    end
  end

  for (genvar level = 0; level <= Levels2; level++) begin : g_level2
    localparam int unsigned Count = count_at(Rows, level);

    vec_t rows[Count];

    if (level == 0) begin : g_first
      assign rows = packed_rows;
    end else begin : g_compress
      localparam int unsigned Above = count_at(Rows, level - 1);

      for (genvar group = 0; group < Above / 3; group++) begin : g_group
        vec_t x;
        vec_t y;
        vec_t z;

        assign x               = g_level2[level-1].rows[3*group];
        assign y               = g_level2[level-1].rows[3*group+1];
        assign z               = g_level2[level-1].rows[3*group+2];
        assign rows[2*group]   = x ^ y ^ z;
        assign rows[2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      for (genvar rest = 0; rest < Above % 3; rest++) begin : g_rest
        assign rows[2*(Above/3)+rest] = g_level2[level-1].rows[3*(Above/3)+rest];
      end
    end
  end

  vec_t level2_q[Stage2Out];

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Stage2Out; k++) begin
      level2_q[k] <= g_level2[Levels2].rows[k];
    end
  end

  // ===========================================================================
  // Stage 3: four vectors to two
  // ===========================================================================

  for (genvar level = 0; level <= Levels3; level++) begin : g_level3
    localparam int unsigned Count = count_at(Stage2Out, level);

    vec_t rows[Count];

    if (level == 0) begin : g_first
      assign rows = level2_q;
    end else begin : g_compress
      localparam int unsigned Above = count_at(Stage2Out, level - 1);

      for (genvar group = 0; group < Above / 3; group++) begin : g_group
        vec_t x;
        vec_t y;
        vec_t z;

        assign x               = g_level3[level-1].rows[3*group];
        assign y               = g_level3[level-1].rows[3*group+1];
        assign z               = g_level3[level-1].rows[3*group+2];
        assign rows[2*group]   = x ^ y ^ z;
        assign rows[2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      for (genvar rest = 0; rest < Above % 3; rest++) begin : g_rest
        assign rows[2*(Above/3)+rest] = g_level3[level-1].rows[3*(Above/3)+rest];
      end
    end
  end

  vec_t sum3_q;
  vec_t carry3_q;

  always_ff @(posedge clk_i) begin
    sum3_q   <= g_level3[Levels3].rows[0];
    carry3_q <= g_level3[Levels3].rows[1];
  end

  // ===========================================================================
  // Stage 4: chunk sums for both carry-ins
  // ===========================================================================

  localparam int unsigned ChunkW = 16;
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
