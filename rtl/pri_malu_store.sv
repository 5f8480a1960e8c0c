// =============================================================================
// pri_malu_store.sv : ALU result store and its row ports
// =============================================================================

module pri_malu_store
  import pri_pkg::*;
  import pri_malu_pkg::*;
(
    input  logic                          clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          empty_i,
    // rows selected by the carry stage
    input  logic                          write_i,
    input  logic                          final_i,
    input  logic                          release_i,
    input  chain_tag_t                    tag_i,
    input  store_row_t                    row_i,
    input  chain_row_t                    data_i,
    output logic        [ NumEntries-1:0] valid_o,
    output chain_tag_t                    tag_o       [ NumEntries],
    // array port, from the flops only
    input  chain_read_t                   array_read_i,
    output chain_row_t                    array_row_o,
    // own ports, the row of the named result selected in the cycle written
    // through
    input  chain_read_t [NumOperands-1:0] own_read_i,
    input  chain_tag_t                    own_tag_i   [NumOperands],
    output chain_row_t  [NumOperands-1:0] own_row_o
);

  `include "pri_assert.svh"

  chain_row_t                  rows_q  [NumEntries] [StoreRows];
  logic       [NumEntries-1:0] valid_q;
  logic       [NumEntries-1:0] valid_d;
  chain_tag_t                  tag_q   [NumEntries];
  logic                        entry;

  assign entry = tag_i.seq[0];

  // ===========================================================================
  // Entries
  // ===========================================================================

  // The first row of a result empties its entry and the final row in time
  // fills it with the new tag. A result of one row does both at once. A
  // command whose result is not stored releases its entry instead, so an
  // entry never holds a result older than the owner's last two commands.
  always_comb begin
    valid_d = valid_q;
    if (empty_i) begin
      valid_d = '0;
    end else if (write_i) begin
      valid_d[entry] = final_i;
    end else if (release_i) begin
      valid_d[entry] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int unsigned index = 0; index < NumEntries; index++) begin
        tag_q[index] <= '0;
      end
    end else begin
      valid_q <= valid_d;
      if (empty_i) begin
        for (int unsigned index = 0; index < NumEntries; index++) begin
          tag_q[index] <= '0;
        end
      end else if (write_i && final_i) begin
        tag_q[entry] <= tag_i;
      end
    end
  end

  // Data only, zeroed when emptied
  always_ff @(posedge clk_i) begin
    if (empty_i) begin
      rows_q <= '{default: '0};
    end else if (write_i) begin
      rows_q[entry][row_i] <= data_i;
    end
  end

  assign valid_o = valid_q;
  assign tag_o   = tag_q;

  // ===========================================================================
  // Row ports
  // ===========================================================================

  always_comb begin
    array_row_o = '0;
    if (array_read_i.row < ChainRowW'(StoreRows)) begin
      array_row_o = rows_q[array_read_i.store[0]][store_row_t'(array_read_i.row)];
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NumOperands; port++) begin
      logic       read_entry;
      store_row_t read_row;
      read_entry      = own_read_i[port].store[0];
      read_row        = store_row_t'(own_read_i[port].row);
      own_row_o[port] = rows_q[read_entry][read_row];
      if (write_i && (tag_i == own_tag_i[port]) && (row_i == read_row)) begin
        own_row_o[port] = data_i;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // An array copy must end before the entry takes its next result
  `PRI_ASSERT(MaluStoreLiveRead, array_read_i.valid |-> valid_q[array_read_i.store[0]])
  `PRI_ASSERT(array_read_in_entry, array_read_i.valid |-> array_read_i.row < ChainRowW'(StoreRows))
  `PRI_ASSERT(tag_in_entry, write_i |-> (tag_i.producer == CP_ALU))

endmodule
