// =============================================================================
// pri_mont_front_write.sv : array write-back queue
// =============================================================================

`include "pri_assert.svh"

module pri_mont_front_write
  import pri_pkg::*;
  import pri_mont_front_pkg::*;
#(
    localparam int unsigned RowW = $clog2(StoreRows)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               drop_i,
    input  logic                               port_drop_i,
    // results whose first row is selected, and every row after it
    input  logic                               clear_i,
    input  logic            [NumMontSlots-1:0] push_i,
    input  logic            [NumMontSlots-1:0] row_i,
    input  logic            [NumMontSlots-1:0] last_i,
    input  opmem_addr_t                        push_dest_i      [NumMontSlots],
    input  word_count_t                        push_words_i     [NumMontSlots],
    // rows entering the stores
    input  logic            [NumMontSlots-1:0] first_i,
    input  logic            [             1:0] take_i,
    input  logic            [             1:0] take_context_i,
    input  logic            [        RowW-1:0] take_row_i       [           2],
    // store row port
    output chain_read_t                        store_read_o,
    input  chain_row_t                         store_row_i,
    // operand-memory port, writes only
    input  logic                               reader_memory_i,
    output opmem_port_req_t                    opmem_req_o,
    input  opmem_port_gnt_t                    opmem_gnt_i,
    output logic            [NumMontSlots-1:0] pending_o,
    output logic            [NumMontSlots-1:0] unwritten_o,
    output logic            [NumMontSlots-1:0] done_o,
    output logic                               empty_o,
    // last result written back on each half
    output logic            [             1:0] forward_valid_o,
    output logic            [             1:0] forward_context_o,
    output opmem_addr_t                        forward_dest_o   [           2],
    output logic            [             1:0] state_o,
    output logic            [             1:0] state_n_o
);

  localparam int unsigned RowAddrW = OpmemAddrW - 2;

  // ===========================================================================
  // Queue
  // ===========================================================================

  // One result a slot at most. Results leave in the order of their first
  // selects, the lower slot first within a cycle, and a row leaves once it
  // is in the store.
  logic        [NumMontSlots-1:0] pending_q;
  logic        [NumMontSlots-1:0] complete_q;
  logic        [          RowW:0] selected_q [NumMontSlots];
  logic        [NumMontSlots-1:0] older_q    [NumMontSlots];
  opmem_addr_t                    dest_q     [NumMontSlots];
  logic        [        RowW-1:0] last_row_q [NumMontSlots];
  logic        [    NumBanks-1:0] tail_q     [NumMontSlots];
  logic        [        RowW-1:0] row_q;
  logic        [    NumBanks-1:0] issued_q;
  logic                           busy_q;
  logic                           last_q;
  (* keep *)logic        [             1:0] state_n_q;

  logic        [NumMontSlots-1:0] head;
  logic        [             1:0] head_slot;

  always_comb begin
    head      = '0;
    head_slot = '0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      head[k] = pending_q[k] && (pending_q & older_q[k]) == '0;
      if (head[k]) head_slot = 2'(k);
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  logic                write_go;
  logic                head_last;
  logic [NumBanks-1:0] need;
  logic [NumBanks-1:0] granted;
  logic                row_done;
  logic                result_done;

  assign write_go  = head != '0 && !reader_memory_i && !port_drop_i &&
      (complete_q[head_slot] || {1'b0, row_q} < selected_q[head_slot]);
  assign head_last = row_q == last_row_q[head_slot];

  always_comb begin
    need         = head_last ? tail_q[head_slot] : '1;
    store_read_o = '{valid: write_go, store: head_slot, row: row_q};
    opmem_req_o  = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      opmem_req_o[b].valid   = write_go && need[b] && !issued_q[b];
      opmem_req_o[b].write   = 1'b1;
      opmem_req_o[b].addr    = {dest_q[head_slot][OpmemAddrW-1:2] + RowAddrW'(row_q), 2'(b)};
      opmem_req_o[b].wdata   = store_row_i[b].data;
      opmem_req_o[b].wparity = store_row_i[b].parity;
      granted[b]             = opmem_req_o[b].valid && opmem_gnt_i[b];
    end
    row_done    = write_go && (need & ~issued_q & ~granted) == '0;
    result_done = row_done && head_last;
  end

  always_comb begin
    done_o = '0;
    if (result_done) done_o[head_slot] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      complete_q <= '0;
      selected_q <= '{default: '0};
      older_q    <= '{default: '0};
      dest_q     <= '{default: '0};
      last_row_q <= '{default: '0};
      tail_q     <= '{default: '0};
      row_q      <= '0;
      issued_q   <= '0;
      busy_q     <= 1'b0;
      last_q     <= 1'b0;
      state_n_q  <= 2'b11;
    end else if (drop_i) begin
      pending_q <= '0;
      row_q     <= '0;
      issued_q  <= '0;
      busy_q    <= 1'b0;
      last_q    <= 1'b0;
      state_n_q <= 2'b11;
    end else begin
      if (row_done) begin
        row_q    <= head_last ? '0 : row_q + 1'b1;
        issued_q <= '0;
      end else begin
        issued_q <= issued_q | granted;
      end
      if (result_done) pending_q[head_slot] <= 1'b0;

      for (int unsigned k = 0; k < NumMontSlots; k++) begin
        if (row_i[k]) selected_q[k] <= selected_q[k] + 1'b1;
        if (last_i[k]) complete_q[k] <= 1'b1;
      end

      for (int unsigned k = 0; k < NumMontSlots; k++) begin
        if (push_i[k]) begin
          word_count_t last_word;
          last_word = push_words_i[k] - 1'b1;
          pending_q[k]  <= 1'b1;
          complete_q[k] <= last_i[k];
          selected_q[k] <= (RowW + 1)'(1);
          dest_q[k]     <= push_dest_i[k];
          last_row_q[k] <= RowW'(last_word >> 2);
          tail_q[k]     <= 4'b1111 >> (2'd3 - last_word[1:0]);
          for (int unsigned j = 0; j < NumMontSlots; j++) begin
            older_q[k][j] <= (pending_q[j] && !(result_done && head_slot == 2'(j))) ||
                (push_i[j] && j < k);
            older_q[j][k] <= 1'b0;
          end
        end
      end
      // A CLEAR keeps only the results whose last row was selected
      if (clear_i) pending_q <= pending_q & (complete_q | last_i) & ~done_o;

      busy_q    <= (pending_q & ~done_o) != '0 || push_i != '0;
      last_q    <= write_go && head_last;
      state_n_q <= ~{write_go && head_last, (pending_q & ~done_o) != '0 || push_i != '0};
    end
  end

  assign pending_o   = pending_q;
  assign empty_o     = pending_q == '0;
  assign state_o     = {last_q, busy_q};
  assign state_n_o   = state_n_q;

  // A slot whose last result is selected and still queued holds the first
  // row of its next result on the half's result port, so that its store
  // keeps the result until the write-back has read it. Only refused grants
  // let the queue fall that far behind.
  assign unwritten_o = pending_q & complete_q;

  // ===========================================================================
  // Forwarding by address
  // ===========================================================================

  // Each half remembers the last result it wrote back, for sources that are
  // still forwarded by address. The record ends when that slot's store
  // starts to take its next result.
  logic        [1:0] forward_valid_q;
  logic        [1:0] forward_context_q;
  opmem_addr_t       forward_dest_q    [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_valid_q   <= '0;
      forward_context_q <= '0;
      forward_dest_q    <= '{default: '0};
    end else if (drop_i) begin
      forward_valid_q <= '0;
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (first_i[2*h+32'(forward_context_q[h])]) forward_valid_q[h] <= 1'b0;
        if (result_done && head_slot[1] == 1'(h)) begin
          forward_valid_q[h]   <= 1'b1;
          forward_context_q[h] <= head_slot[0];
          forward_dest_q[h]    <= dest_q[head_slot];
        end
      end
    end
  end

  assign forward_valid_o   = forward_valid_q;
  assign forward_context_o = forward_context_q;
  assign forward_dest_o    = forward_dest_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A store row is overwritten only after its write-back has read it
  for (genvar h = 0; h < 2; h++) begin : g_written_check
    logic [1:0] slot;
    assign slot = {1'(h), take_context_i[h]};
    `PRI_ASSERT(MontStoreWritten,
                (take_i[h] && pending_q[slot] && complete_q[slot]) |->
                (head_slot == slot && head != '0 && take_row_i[h] < row_q))
  end
  `PRI_ASSERT(MontWritePush, (push_i & pending_q & ~done_o) == '0)
  `PRI_ASSERT(MontWriteHead, $onehot0(head))

endmodule
