// =============================================================================
// pri_mont_front_store.sv : array result stores and their row ports
// =============================================================================

`include "pri_assert.svh"

module pri_mont_front_store
  import pri_pkg::*;
  import pri_mont_front_pkg::*;
#(
    parameter  int unsigned Ports = 6,
    localparam int unsigned RowW  = $clog2(StoreRows)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    wipe_i,
    // selected result rows, one per half
    input  logic        [      1:0] take_i,
    input  logic        [      1:0] result_context_i,
    input  logic        [ RowW-1:0] result_row_i     [2],
    input  chain_row_t              result_row_data_i[2],
    // row ports
    input  chain_read_t [Ports-1:0] read_i,
    output chain_row_t  [Ports-1:0] row_o
);

  chain_row_t store_q[2][StoreRows];

  // ===========================================================================
  // Writes
  // ===========================================================================

  // Data only, cleared by the wipe
  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      store_q <= '{default: '0};
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (take_i[h]) begin
          store_q[h][store_index(result_context_i[h], result_row_i[h])] <= result_row_data_i[h];
        end
      end
    end
  end

  // ===========================================================================
  // Row ports
  // ===========================================================================

  // Rows are read from the flops only. Every reader comes at least a cycle
  // after the last select, so no port needs the result port.
  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      row_o[p] = store_q[read_i[p].store[1]][store_index(read_i[p].store[0], read_i[p].row)];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar h = 0; h < 2; h++) begin : g_check
    `PRI_ASSERT(MontStoreNarrow,
                (take_i[h] && result_context_i[h]) |-> result_row_i[h] < RowW'(ContextRows))
  end

endmodule
