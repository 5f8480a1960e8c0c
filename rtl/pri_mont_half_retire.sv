// =============================================================================
// pri_mont_half_retire.sv : shift, carry chain and sum writes of a row
// =============================================================================

`include "pri_assert.svh"

module pri_mont_half_retire
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW     = 64,
    parameter  int unsigned CarryW     = 4,
    parameter  int unsigned Groups     = 2,
    parameter  int unsigned SumEntries = 36,
    localparam int unsigned VecW       = DigitW + CarryW,
    localparam int unsigned EntryW     = $clog2(SumEntries)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                wipe_i,
    // row a cycle before it retires, and the row that retires
    input  issue_tag_t                          next_i,
    input  issue_tag_t                          retire_i,
    // carry and dropped-column flag into the row
    input  logic       [CarryW-1:0]             carry_i,
    input  logic                                nonzero_i,
    input  logic       [Groups-1:0][DigitW-1:0] column_word_i,
    input  logic       [Groups-1:0][CarryW-1:0] column_carry_i,
    // kept columns
    output logic                                keep_o        [Groups],
    output logic       [       7:0]             index_o       [Groups],
    output logic       [CarryW-1:0]             carry_o       [Groups],
    // the carry of a kept column without the dropped columns' one, and that one
    output logic       [CarryW-1:0]             carry_base_o  [Groups],
    output logic                                carry_bump_o  [Groups],
    output logic       [CarryW-1:0]             row_carry_o,
    output logic                                row_nonzero_o,
    // running sum writes, crossed over when the shift is odd
    output logic                                write_valid_o [Groups],
    output logic       [EntryW-1:0]             write_entry_o [Groups],
    output logic       [  VecW-1:0]             write_data_o  [Groups]
);

  localparam int unsigned SumBase1 = SumEntries / 2;
  localparam issue_tag_t IdleTag = '0;

  typedef struct packed {
    logic       keep;
    logic       first;
    logic       dropped;
    logic [7:0] index;
  } place_t;

  typedef place_t [Groups-1:0] row_place_t;

  // Only the position fields of a tag are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic row_place_t place_row(issue_tag_t row);
    row_place_t place;
    for (int unsigned j = 0; j < Groups; j++) begin
      int signed index;
      index            = int'(Groups * 32'(row.cycle) + j) - int'(row.shift);
      place[j].index   = 8'(index);
      place[j].keep    = row.valid && index >= 0;
      place[j].first   = index == 0;
      place[j].dropped = index < 0;
    end
    return place;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Column places
  // ===========================================================================

  // Indices after the shift are registered a cycle before the row retires,
  // to keep the index arithmetic off the carry chain and the file writes.
  row_place_t place_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_q <= place_row(IdleTag);
    end else begin
      place_q <= place_row(wipe_i ? IdleTag : next_i);
    end
  end

  // ===========================================================================
  // Carry chain and dropped columns
  // ===========================================================================

  // Columns dropped by an M*N pass sum to 0 or to exactly the weight of the
  // block, so the new column 0 takes one more carry when any of their size or
  // carries is nonzero.
  always_comb begin
    logic [CarryW-1:0] carry_in;
    logic              nonzero_in;
    carry_in   = carry_i;
    nonzero_in = nonzero_i;
    for (int unsigned j = 0; j < Groups; j++) begin
      index_o[j]      = place_q[j].index;
      keep_o[j]       = place_q[j].keep;
      carry_o[j]      = carry_in;
      carry_base_o[j] = carry_in;
      carry_bump_o[j] = place_q[j].first && nonzero_in;
      if (place_q[j].first) begin
        carry_o[j] = carry_in + CarryW'(nonzero_in);
      end
      if (place_q[j].dropped) begin
        nonzero_in = nonzero_in | (|column_word_i[j]) | (|carry_in);
      end
      carry_in = column_carry_i[j];
    end
    row_carry_o   = carry_in;
    row_nonzero_o = nonzero_in;
  end

  // ===========================================================================
  // Sum writes
  // ===========================================================================

  // Each group's entry and the column it takes are registered with the
  // places, so that the file's write decode starts from registers.
  logic              write_valid_q[Groups];
  logic [EntryW-1:0] write_entry_q[Groups];
  logic [Groups-1:0] write_from_q [Groups];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= '{default: '0};
      write_entry_q <= '{default: '0};
      write_from_q  <= '{default: '0};
    end else begin
      row_place_t next_place;
      next_place = place_row(wipe_i ? IdleTag : next_i);
      for (int unsigned g = 0; g < Groups; g++) begin
        write_valid_q[g] <= 1'b0;
        write_entry_q[g] <= '0;
        write_from_q[g]  <= '0;
        for (int unsigned j = 0; j < Groups; j++) begin
          if (next_place[j].keep && 32'(next_place[j].index) % Groups == g) begin
            write_valid_q[g] <= 1'b1;
            write_entry_q[g]   <= EntryW'((next_i.context_id ? SumBase1 : 0) +
                                          32'(next_place[j].index) / Groups);
            write_from_q[g][j] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      write_valid_o[g] = write_valid_q[g];
      write_entry_o[g] = write_entry_q[g];
      write_data_o[g]  = '0;
      for (int unsigned j = 0; j < Groups; j++) begin
        if (write_from_q[g][j]) write_data_o[g] = write_data_o[g] | {carry_o[j], column_word_i[j]};
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(RetirePlace, place_q == place_row(retire_i))
`ifndef PRI_NO_ASSERT
  // The writes as the retiring row gives them
  logic              expect_valid[Groups];
  logic [EntryW-1:0] expect_entry[Groups];

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      expect_valid[g] = 1'b0;
      expect_entry[g] = '0;
      for (int unsigned j = 0; j < Groups; j++) begin
        if (keep_o[j] && 32'(index_o[j]) % Groups == g) begin
          expect_valid[g] = 1'b1;
          expect_entry[g] = EntryW'((retire_i.context_id ? SumBase1 : 0) + 32'(index_o[j]) / Groups);
        end
      end
    end
  end
`endif

  for (genvar g = 0; g < Groups; g++) begin : g_entry_check
    `PRI_ASSERT(RetireEntry,
                write_valid_q[g] == expect_valid[g] && write_entry_q[g] == expect_entry[g])
  end

endmodule
