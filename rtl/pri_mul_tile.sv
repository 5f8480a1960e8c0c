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
  logic [ProdW-1:0] tree[Levels+1][TileW];

  always_comb begin
    for (int unsigned i = 0; i < Levels + 1; i++) begin
      for (int unsigned j = 0; j < TileW; j++) tree[i][j] = '0;
    end
    for (int unsigned j = 0; j < TileW; j++) begin
      tree[0][j] = b_i[j] ? (ProdW'(a_i) << j) : '0;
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

  logic [ProdW-1:0] sum_q;
  logic [ProdW-1:0] carry_q;

  always_ff @(posedge clk_i) begin
    sum_q   <= tree[Levels][0];
    carry_q <= tree[Levels][1];
  end

  assign sum_o   = sum_q;
  assign carry_o = carry_q;

endmodule
