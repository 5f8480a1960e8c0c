// =============================================================================
// fv_mul64.sv : 64-bit lane multiplier, one part at a time
// =============================================================================

module fv_mul64 #(
    // 1: tile rows packed, 2 and 3: a level of the stage 2 or stage 3 tree,
    // 4: stage registers and the final add
    parameter  int unsigned Stage = 1,
    parameter  int unsigned Level = 1,
    localparam int unsigned ProdW = 128,
    // room for the sum of every row of a level
    localparam int unsigned WideW = ProdW + 6
) (
    input logic        clk_i,
    input logic [63:0] a_i,
    input logic [63:0] b_i
);

  localparam int unsigned TileW = 16;
  localparam int unsigned Tiles = 4;
  localparam int unsigned Rows = 4 * Tiles;

  logic [ProdW-1:0] product;

  pri_mul64 u_mul (
      .clk_i(clk_i),
      .a_i  (a_i),
      .b_i  (b_i),
      .p_o  (product)
  );

  // Rows of each tree level, as the multiplier counts them
  function automatic int unsigned count_at(int unsigned first, int unsigned level);
    int unsigned count;
    count = first;
    for (int unsigned i = 0; i < level; i++) count = count - count / 3;
    return count;
  endfunction

  function automatic int unsigned levels_to(int unsigned first, int unsigned target);
    int unsigned level;
    level = 0;
    while (count_at(first, level) > target) level++;
    return level;
  endfunction

  localparam int unsigned Levels2 = levels_to(Rows, 4);
  localparam int unsigned Levels3 = levels_to(4, 2);

  // ===========================================================================
  // Sums of each part
  // ===========================================================================

  logic [WideW-1:0] above_sum;
  logic [WideW-1:0] level_sum;

  // Tile (i, j) holds the product of word i of A and word j of B, of weight
  // 2^(16(i+j)), as a sum row and a carry row. Each packed row holds two of
  // these rows, of tiles two columns apart, and every row of every tile is
  // in exactly one packed row.
  logic [WideW-1:0] packed_expected[Rows];

  if (Stage == 1) begin : g_pack
    always_comb begin
      for (int unsigned i = 0; i < Tiles; i++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          packed_expected[4*i+2*half] =
              (WideW'(u_mul.tile_sum[i][half]) << (TileW * (i + half))) +
              (WideW'(u_mul.tile_sum[i][half+2]) << (TileW * (i + half + 2)));
          packed_expected[4*i+2*half+1] =
              (WideW'(u_mul.tile_carry[i][half]) << (TileW * (i + half))) +
              (WideW'(u_mul.tile_carry[i][half+2]) << (TileW * (i + half + 2)));
        end
      end
    end
    assign above_sum = '0;
    assign level_sum = '0;
  end else if (Stage == 2) begin : g_level2
    localparam int unsigned Above = count_at(Rows, Level - 1);

    // Both sums are taken group by group, the three rows of a compressor
    // against its two, then the rows that pass the level
    always_comb begin
      above_sum = '0;
      level_sum = '0;
      for (int unsigned g = 0; g < Above / 3; g++) begin
        above_sum = above_sum + WideW'(u_mul.g_level2[Level-1].rows[3*g]) +
            WideW'(u_mul.g_level2[Level-1].rows[3*g+1]) +
            WideW'(u_mul.g_level2[Level-1].rows[3*g+2]);
        level_sum = level_sum + WideW'(u_mul.g_level2[Level].rows[2*g]) +
            WideW'(u_mul.g_level2[Level].rows[2*g+1]);
      end
      for (int unsigned r = 0; r < Above % 3; r++) begin
        above_sum = above_sum + WideW'(u_mul.g_level2[Level-1].rows[3*(Above/3)+r]);
        level_sum = level_sum + WideW'(u_mul.g_level2[Level].rows[2*(Above/3)+r]);
      end
    end
  end else if (Stage == 3) begin : g_level3
    localparam int unsigned Above = count_at(4, Level - 1);

    always_comb begin
      above_sum = '0;
      level_sum = '0;
      for (int unsigned g = 0; g < Above / 3; g++) begin
        above_sum = above_sum + WideW'(u_mul.g_level3[Level-1].rows[3*g]) +
            WideW'(u_mul.g_level3[Level-1].rows[3*g+1]) +
            WideW'(u_mul.g_level3[Level-1].rows[3*g+2]);
        level_sum = level_sum + WideW'(u_mul.g_level3[Level].rows[2*g]) +
            WideW'(u_mul.g_level3[Level].rows[2*g+1]);
      end
      for (int unsigned r = 0; r < Above % 3; r++) begin
        above_sum = above_sum + WideW'(u_mul.g_level3[Level-1].rows[3*(Above/3)+r]);
        level_sum = level_sum + WideW'(u_mul.g_level3[Level].rows[2*(Above/3)+r]);
      end
    end
  end else begin : g_registers
    assign above_sum = '0;
    assign level_sum = '0;
  end

  // ===========================================================================
  // Stage registers and final add
  // ===========================================================================

  logic [WideW-1:0] stage2_sum;
  logic [WideW-1:0] stage2_reg_sum;
  logic [WideW-1:0] stage3_sum;
  logic [WideW-1:0] stage3_reg_sum;
  logic [WideW-1:0] stage2_q;
  logic [WideW-1:0] stage3_q;
  logic [ProdW-1:0] add_q;
  logic [ProdW-1:0] added_q;

  always_comb begin
    stage2_sum     = '0;
    stage2_reg_sum = '0;
    for (int unsigned r = 0; r < 4; r++) begin
      stage2_sum     = stage2_sum + WideW'(u_mul.g_level2[Levels2].rows[r]);
      stage2_reg_sum = stage2_reg_sum + WideW'(u_mul.level2_q[r]);
    end
    stage3_sum = WideW'(u_mul.g_level3[Levels3].rows[0]) + WideW'(u_mul.g_level3[Levels3].rows[1]);
    stage3_reg_sum = WideW'(u_mul.sum3_q) + WideW'(u_mul.carry3_q);
  end

  // Cycles since the start, from this declared value
  /* verilator lint_off PROCASSINIT */
  logic [2:0] filled_q = '0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    filled_q <= {filled_q[1:0], 1'b1};
    stage2_q <= stage2_sum;
    stage3_q <= stage3_sum;
    add_q    <= u_mul.sum3_q + u_mul.carry3_q;
    added_q  <= add_q;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Each packed row holds its tile rows at their weights, each level
  // of 3:2 compressors keeps the sum of its rows while that sum fits the
  // product width, the stage registers keep the sums of their rows, and the
  // last two stages add the sum and carry rows modulo 2^128.
`ifdef FORMAL
  if (Stage == 1) begin : g_check_pack
    logic pack_ok;

    always_comb begin
      pack_ok = 1'b1;
      for (int unsigned r = 0; r < Rows; r++) begin
        pack_ok = pack_ok && WideW'(u_mul.packed_rows[r]) == packed_expected[r];
      end
      MulPack : assert (pack_ok);
    end
  end else if (Stage == 2 || Stage == 3) begin : g_check_level
    always_comb begin
      if (above_sum < (WideW'(1) << ProdW)) begin
        MulLevel : assert (level_sum == above_sum);
      end
    end
  end else begin : g_check_registers
    MulStage2Register :
    assert property (@(posedge clk_i) !filled_q[0] || stage2_reg_sum == stage2_q);
    MulStage3Register :
    assert property (@(posedge clk_i) !filled_q[0] || stage3_reg_sum == stage3_q);
    MulFinalAdd :
    assert property (@(posedge clk_i) !filled_q[2] || product == added_q);
  end
`endif

endmodule
