// =============================================================================
// fv_mul_tile.sv : multiply tile, one level of its tree at a time
// =============================================================================

module fv_mul_tile #(
    parameter  int unsigned TileW = 16,
    // 0: partial products and output rows, otherwise that level of the tree
    parameter  int unsigned Level = 0,
    localparam int unsigned ProdW = 2 * TileW,
    // room for the sum of every row of a level
    localparam int unsigned WideW = ProdW + 6
) (
    input logic             clk_i,
    input logic [TileW-1:0] a_i,
    input logic [TileW-1:0] b_i
);

  logic [ProdW-1:0] sum;
  logic [ProdW-1:0] carry;

  pri_mul_tile #(
      .TileW(TileW)
  ) u_tile (
      .clk_i  (clk_i),
      .a_i    (a_i),
      .b_i    (b_i),
      .sum_o  (sum),
      .carry_o(carry)
  );

  // Rows of each level, as the tile counts them
  function automatic int unsigned count_at(int unsigned level);
    int unsigned count;
    count = TileW;
    for (int unsigned i = 0; i < level; i++) count = count - count / 3;
    return count;
  endfunction

  function automatic int unsigned levels();
    int unsigned level;
    level = 0;
    while (count_at(level) > 2) level++;
    return level;
  endfunction

  localparam int unsigned Levels = levels();

  // ===========================================================================
  // Level sums
  // ===========================================================================

  // The product by its definition, a sum of shifted copies of A
  function automatic logic [WideW-1:0] shift_add(logic [TileW-1:0] a, logic [TileW-1:0] b);
    logic [WideW-1:0] total;
    total = '0;
    for (int unsigned j = 0; j < TileW; j++) begin
      total = total + WideW'(b[j] ? ProdW'(a) << j : '0);
    end
    return total;
  endfunction

  logic [WideW-1:0] first_sum;
  logic [WideW-1:0] last_sum;
  logic [WideW-1:0] above_sum;
  logic [WideW-1:0] level_sum;

  always_comb begin
    first_sum = '0;
    for (int unsigned j = 0; j < count_at(0); j++) begin
      first_sum = first_sum + WideW'(u_tile.g_level[0].rows[j]);
    end
    last_sum = WideW'(u_tile.g_level[Levels].rows[0]) + WideW'(u_tile.g_level[Levels].rows[1]);
  end

  // Both sums are taken group by group, the three rows of a compressor
  // against its two, then the rows that pass the level
  if (Level > 0) begin : g_level
    localparam int unsigned Above = count_at(Level - 1);

    always_comb begin
      above_sum = '0;
      level_sum = '0;
      for (int unsigned g = 0; g < Above / 3; g++) begin
        above_sum = above_sum + WideW'(u_tile.g_level[Level-1].rows[3*g]) +
            WideW'(u_tile.g_level[Level-1].rows[3*g+1]) +
            WideW'(u_tile.g_level[Level-1].rows[3*g+2]);
        level_sum = level_sum + WideW'(u_tile.g_level[Level].rows[2*g]) +
            WideW'(u_tile.g_level[Level].rows[2*g+1]);
      end
      for (int unsigned r = 0; r < Above % 3; r++) begin
        above_sum = above_sum + WideW'(u_tile.g_level[Level-1].rows[3*(Above/3)+r]);
        level_sum = level_sum + WideW'(u_tile.g_level[Level].rows[2*(Above/3)+r]);
      end
    end
  end else begin : g_ends
    assign above_sum = '0;
    assign level_sum = '0;
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  logic [WideW-1:0] last_q;

  // Cycles since the start, from this declared value
  /* verilator lint_off PROCASSINIT */
  logic             filled_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) begin
    filled_q <= 1'b1;
    last_q   <= last_sum;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The rows of the first level add up to the product, each level of 3:2
  // compressors keeps the sum of its rows while that sum fits the product
  // width, and the output registers hold the two rows of the last level.
  // Chained from the first level, the sum and carry rows add to the product
  // with no carry out of the top bit, which the multiplier's packing of
  // neighbouring tiles relies on.
`ifdef FORMAL
  if (Level == 0) begin : g_check_ends
    always_comb begin
      MulTileRows : assert (first_sum == shift_add(a_i, b_i));
    end

    MulTileOutput :
    assert property (@(posedge clk_i) !filled_q || WideW'(sum) + WideW'(carry) == last_q);
  end else begin : g_check_level
    always_comb begin
      if (above_sum < (WideW'(1) << ProdW)) begin
        MulTileLevel : assert (level_sum == above_sum);
      end
    end
  end
`endif

endmodule
