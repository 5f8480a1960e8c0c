// =============================================================================
// pri_mul_tile.sv : 16x16 multiply tile, carry-save output
// =============================================================================

module pri_mul_tile #(
    parameter int unsigned TileW = 16
) (
    input  logic               clk_i,
    input  logic [  TileW-1:0] a_i,
    input  logic [  TileW-1:0] b_i,
    output logic [2*TileW-1:0] sum_o,
    output logic [2*TileW-1:0] carry_o
);

  localparam int unsigned ProdW = 2 * TileW;

  function automatic int unsigned count_at(int unsigned level);
    int unsigned count;
    count = TileW;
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
  // Partial products and 3:2 tree
  // ===========================================================================

  // The product is left in carry-save form and the carry-propagate add is
  // done in the next stage of the multiplier, so this stage is one tree.
  // Each level is its own array, so no level is evaluated past its rows.
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = count_at(level);

    logic [ProdW-1:0] rows[Count];

    if (level == 0) begin : g_products
      for (genvar j = 0; j < TileW; j++) begin : g_row
        assign rows[j] = b_i[j] ? (ProdW'(a_i) << j) : '0;
      end
    end else begin : g_compress
      localparam int unsigned Above = count_at(level - 1);

      for (genvar group = 0; group < Above / 3; group++) begin : g_group
        logic [ProdW-1:0] x;
        logic [ProdW-1:0] y;
        logic [ProdW-1:0] z;

        assign x               = g_level[level-1].rows[3*group];
        assign y               = g_level[level-1].rows[3*group+1];
        assign z               = g_level[level-1].rows[3*group+2];
        assign rows[2*group]   = x ^ y ^ z;
        assign rows[2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      for (genvar rest = 0; rest < Above % 3; rest++) begin : g_rest
        assign rows[2*(Above/3)+rest] = g_level[level-1].rows[3*(Above/3)+rest];
      end
    end
  end

  logic [ProdW-1:0] sum_q;
  logic [ProdW-1:0] carry_q;

  always_ff @(posedge clk_i) begin
    sum_q   <= g_level[Levels].rows[0];
    carry_q <= g_level[Levels].rows[1];
  end

  assign sum_o   = sum_q;
  assign carry_o = carry_q;

endmodule
