// =============================================================================
// pri_mont_front_write.sv : array write-back and result buffers
// =============================================================================

`include "pri_assert.svh"

module pri_mont_front_write
  import pri_pkg::*;
#(
    localparam int unsigned NumMontSlots = 4,
    localparam int unsigned IndexW       = $clog2(MaxWords),
    localparam int unsigned RowW         = IndexW - 2
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               halt_i,
    input  logic                               wipe_i,
    input  logic            [        RowW-1:0] wipe_row_i,
    // slot table
    input  opmem_addr_t                        dest_i          [NumMontSlots],
    input  word_count_t                        words_i         [NumMontSlots],
    // half results
    input  logic            [             1:0] result_valid_i,
    input  logic            [             1:0] result_context_i,
    input  logic            [      IndexW-1:0] result_index_i  [           2],
    input  word_t                              result_data_i   [           2][NumBanks],
    output logic            [             1:0] result_ready_o,
    // operand-memory port, writes only
    output opmem_port_req_t                    opmem_req_o,
    input  opmem_port_gnt_t                    opmem_gnt_i,
    output logic                               active_o,
    output logic                               half_o,
    output logic            [NumMontSlots-1:0] product_done_o,
    // buffer copies
    output logic            [             1:0] buffer_valid_o,
    output opmem_addr_t                        buffer_tag_o    [           2],
    output logic            [             1:0] writing_o,
    input  logic            [             1:0] lock_i,
    input  logic                               copy_i,
    input  logic                               copy_half_i,
    input  logic            [        RowW-1:0] copy_row_i,
    output word_t                              copy_data_o     [           2][NumBanks],
    output logic            [             1:0] state_o,
    output logic            [             1:0] state_n_o
);

  localparam int unsigned RowAddrW = OpmemAddrW - 2;
  localparam int unsigned Depth = 2;

  typedef enum logic [1:0] {
    WB_IDLE  = 2'd0,
    WB_HALF0 = 2'd1,
    WB_HALF1 = 2'd2
  } write_state_e;

  typedef struct packed {
    logic                valid;
    logic                result_context;
    logic                last;
    logic [NumBanks-1:0] pending;
    logic [RowAddrW-1:0] row_addr;
  } write_row_t;

  // ===========================================================================
  // Port owner
  // ===========================================================================

  // The half that starts a write-back keeps the port until its last row is
  // written. A half whose buffer is being copied from does not start.
  write_state_e       state_q;
  (* keep *)logic         [1:0] state_n_q;
  logic               last_taken_q;
  logic               owner;
  logic         [1:0] elect;

  assign owner = state_q == WB_HALF1;

  logic start_ok;

  assign start_ok = state_q == WB_IDLE && !wipe_i && !halt_i;

  always_comb begin
    elect    = '0;
    elect[0] = start_ok && result_valid_i[0] && !lock_i[0];
    elect[1] = start_ok && result_valid_i[1] && !lock_i[1] && !elect[0];
  end

  // ===========================================================================
  // Row queue
  // ===========================================================================

  write_row_t                row_q     [Depth];
  word_t                     row_word_q[Depth] [NumBanks];
  logic                      take_half;
  logic                      take;
  write_row_t                take_row;
  logic                      write_go;
  logic       [NumBanks-1:0] granted;
  logic                      pop;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      result_ready_o[h] = !wipe_i && !halt_i && !last_taken_q && !row_q[Depth-1].valid &&
          (state_q == WB_IDLE ? elect[h] : owner == 1'(h));
    end
    take_half = state_q == WB_IDLE ? elect[1] : owner;
    take      = (result_ready_o & result_valid_i) != '0;
  end

  logic        [     1:0] take_slot;
  logic        [RowW-1:0] take_index;
  word_count_t            take_last_word;

  always_comb begin
    take_slot = {take_half, result_context_i[take_half]};
    take_index = result_index_i[take_half][IndexW-1:2];
    take_last_word = words_i[take_slot] - 1'b1;
    take_row = '{
        valid: 1'b1,
        result_context: result_context_i[take_half],
        last: take_index == RowW'(take_last_word >> 2),
        pending: '1,
        row_addr: dest_i[take_slot][OpmemAddrW-1:2] + RowAddrW'(take_index)
    };
    if (take_row.last) begin
      take_row.pending = 4'b1111 >> (2'd3 - take_last_word[1:0]);
    end
  end

  assign write_go = row_q[0].valid && !wipe_i && !halt_i;

  always_comb begin
    opmem_req_o = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      opmem_req_o[b].valid = write_go && row_q[0].pending[b];
      opmem_req_o[b].write = 1'b1;
      opmem_req_o[b].addr  = {row_q[0].row_addr, 2'(b)};
      opmem_req_o[b].wdata = row_word_q[0][b];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      granted[b] = write_go && row_q[0].pending[b] && opmem_gnt_i[b];
    end
    pop = write_go && (row_q[0].pending & ~granted) == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= WB_IDLE;
      state_n_q    <= ~WB_IDLE;
      last_taken_q <= 1'b0;
      row_q        <= '{default: '0};
    end else if (wipe_i) begin
      state_q      <= WB_IDLE;
      state_n_q    <= ~WB_IDLE;
      last_taken_q <= 1'b0;
      row_q        <= '{default: '0};
    end else begin
      if (elect != '0) begin
        state_q   <= elect[1] ? WB_HALF1 : WB_HALF0;
        state_n_q <= ~(elect[1] ? WB_HALF1 : WB_HALF0);
      end
      if (take && take_row.last) begin
        last_taken_q <= 1'b1;
      end
      if (pop && row_q[0].last) begin
        state_q      <= WB_IDLE;
        state_n_q    <= ~WB_IDLE;
        last_taken_q <= 1'b0;
      end

      row_q[0].pending <= row_q[0].pending & ~granted;
      if (pop) begin
        row_q[0] <= row_q[1];
        row_q[1] <= '0;
        if (take) begin
          if (row_q[1].valid) row_q[1] <= take_row;
          else row_q[0] <= take_row;
        end
      end else if (take) begin
        if (row_q[0].valid) row_q[1] <= take_row;
        else row_q[0] <= take_row;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      row_word_q[0] <= row_word_q[1];
      if (take && !row_q[1].valid) row_word_q[0] <= result_data_i[take_half];
      if (take && row_q[1].valid) row_word_q[1] <= result_data_i[take_half];
    end else if (take) begin
      if (row_q[0].valid) row_word_q[1] <= result_data_i[take_half];
      else row_word_q[0] <= result_data_i[take_half];
    end
  end

  always_comb begin
    product_done_o = '0;
    if (pop && row_q[0].last) begin
      product_done_o[{owner, row_q[0].result_context}] = 1'b1;
    end
  end

  // ===========================================================================
  // Buffer tags
  // ===========================================================================

  // A buffer is valid from the end of its write-back to the start of the
  // next one, tagged with the destination it was written to.
  logic        [1:0] buffer_valid_q;
  opmem_addr_t       buffer_tag_q   [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q <= '0;
      buffer_tag_q   <= '{default: '0};
    end else if (wipe_i) begin
      buffer_valid_q <= '0;
      buffer_tag_q   <= '{default: '0};
    end else begin
      buffer_valid_q <= buffer_valid_q & ~elect;
      if (pop && row_q[0].last) begin
        buffer_valid_q[owner] <= 1'b1;
        buffer_tag_q[owner]   <= dest_i[{owner, row_q[0].result_context}];
      end
    end
  end

  assign buffer_valid_o = buffer_valid_q;
  assign buffer_tag_o   = buffer_tag_q;
  assign writing_o      = {state_q == WB_HALF1, state_q == WB_HALF0} | elect;

  // ===========================================================================
  // Result buffers
  // ===========================================================================

  // One port per bank and half serves the write of a taken row, the copy
  // read and the wipe. The lock keeps the first two apart.
  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      logic             write;
      logic             read;
      logic  [RowW-1:0] addr;
      word_t            wdata;

      assign write = wipe_i || (take && take_half == 1'(h));
      assign read  = !wipe_i && copy_i && copy_half_i == 1'(h);
      assign addr  = wipe_i ? wipe_row_i : (read ? copy_row_i : result_index_i[h][IndexW-1:2]);
      assign wdata = wipe_i ? '0 : result_data_i[h][b];

      pri_ram_1p #(
          .Depth(MaxWords / NumBanks),
          .Width(WordW)
      ) u_buffer (
          .clk_i  (clk_i),
          .req_i  (write || read),
          .write_i(write),
          .addr_i (addr),
          .wdata_i(wdata),
          .rdata_o(copy_data_o[h][b])
      );

      `PRI_ASSERT(MontBufferPort, !(read && take && take_half == 1'(h)))
    end
  end

  assign active_o  = state_q != WB_IDLE;
  assign half_o    = owner;
  assign state_o   = state_q;
  assign state_n_o = state_n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(MontWriteOwner, row_q[0].valid |-> state_q != WB_IDLE)
  `PRI_ASSERT(MontWriteLock, (state_q == WB_IDLE && take) |-> !lock_i[take_half])

endmodule
