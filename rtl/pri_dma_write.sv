// =============================================================================
// pri_dma_write.sv : AXI4 write engine for results and records
// =============================================================================

`include "pri_assert.svh"

module pri_dma_write
  import pri_pkg::*;
  import pri_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic             cmd_valid_i,
    input  write_cmd_t       cmd_i,
    output logic             cmd_pop_o,
    input  logic       [1:0] cancel_i,

    output logic     rsp_valid_o,
    output dma_rsp_t rsp_o,
    input  logic     rsp_ack_i,

    output logic                   aw_valid_o,
    output axi_ax_t                aw_o,
    input  logic                   aw_ready_i,
    output logic                   w_valid_o,
    output logic    [AxiDataW-1:0] w_data_o,
    output logic    [AxiStrbW-1:0] w_strb_o,
    output logic                   w_last_o,
    input  logic                   w_ready_i,
    input  logic                   b_valid_i,
    input  logic                   b_error_i,
    output logic                   b_ready_o,

    output opmem_port_req_t opmem_req_o,
    input  opmem_port_gnt_t opmem_gnt_i,
    input  opmem_port_rsp_t opmem_rsp_i,

    output logic [6:0] state_o,
    output logic [6:0] state_next_o
);

  wr_state_e                    state_q;
  wr_state_e                    state_d;
  dma_kind_e                    kind_q;
  logic                         window_q;
  ring_id_t                     ring_q;
  logic        [  AxiAddrW-1:4] host_addr_q;
  logic        [  ByteLenW-1:0] byte_len_q;
  logic        [  AxiDataW-1:0] record_q;
  status_e                      status_q;
  logic        [BeatCountW-1:0] issued_beats_q;
  logic                         wipe_q;

  logic                         is_result;
  logic                         cancelled;
  logic                         scan_start;
  logic                         scan_busy;
  logic                         scan_parity;
  logic                         scan_secret;
  logic                         start_request;
  logic                         zero_request;
  logic                         phase_start_q;
  logic                         phase_zero_q;
  logic                         phase_done;
  logic                         rewrite;
  logic                         stream_flush;
  logic                         beat_valid;
  write_beat_t                  beat;
  logic        [           1:0] pack_state;
  logic        [           1:0] pack_state_next;

  assign is_result = (kind_q == DK_RESULT);
  assign cancelled = is_result && cancel_i[window_q];

  // ===========================================================================
  // Burst generator
  // ===========================================================================

  logic                          gen_active_q;
  logic                          gen_active_d;
  logic                          gen_setup_q;
  logic    [          PageW-1:0] page_q;
  logic    [        PageHalfW:0] page_low_q;
  logic    [PageW-PageHalfW-1:0] page_high_q;
  logic    [          PageW-1:0] page_next;
  logic    [    PageOffsetW-1:0] offset_q;
  logic    [     BeatCountW-1:0] remaining_q;
  logic                          aw_valid_q;
  axi_ax_t                       aw_q;
  logic    [     WritesOutW-1:0] writes_reserved_q;

  logic    [      BurstLenW-1:0] next_beats;
  logic    [      PageOffsetW:0] offset_sum;
  logic                          gen_halt;
  logic                          gen_stop;
  logic                          slot_open;
  logic                          aw_slot;
  logic                          aw_load;
  logic                          aw_valid_d;
  logic                          aw_hs;
  logic                          b_hs;
  logic                          live_q;

  // The address ready input would otherwise reach some 150 enables through
  // one slot net. Each group of registers below takes its slot from its own
  // copy of the address valid, and the keep attribute stops synthesis from
  // joining the copies again.
  localparam int unsigned SlotPageLow = 0;
  localparam int unsigned SlotPageHigh = 1;
  localparam int unsigned SlotAddrLow = 2;
  localparam int unsigned SlotAddrMid = 3;
  localparam int unsigned SlotAddrHigh = 4;
  localparam int unsigned SlotCount = 5;
  localparam int unsigned SlotCopies = 6;
  localparam int unsigned AddrMidLsb = 24;
  localparam int unsigned AddrHighLsb = 44;

  (* keep *)logic [SlotCopies-1:0] aw_valid_copy_q;
  logic [SlotCopies-1:0] slot;

  assign next_beats = burst_beats(offset_q[PageOffsetW-1:4], remaining_q);
  assign offset_sum = {1'b0, offset_q} + {(PageOffsetW - 3)'(next_beats), 4'b0000};
  // The address registers advance in every free slot, and a burst is loaded
  // only while the phase is not halted. This keeps the cancel input off their
  // enables. A halted result phase never loads again, and the zero rewrite
  // starts from the buffer address, so the skipped advance is never used.
  // A wipe is never halted, so a refused burst does not keep zeros from the
  // bursts after it.
  assign gen_halt = (state_q == WR_SEND) && !wipe_q && (cancelled || status_q != ST_OK);
  assign gen_stop = (remaining_q == '0) || gen_halt;
  assign slot_open = gen_active_q && !gen_setup_q && (remaining_q != '0)
                     && (writes_reserved_q < WritesOutW'(AxiWritesOut));
  assign aw_slot = slot_open && (!aw_valid_q || aw_ready_i);
  assign aw_load = aw_slot && !gen_halt;
  assign aw_valid_d = aw_load || (aw_valid_q && !aw_ready_i);

  for (genvar copy = 0; copy < SlotCopies; copy++) begin : g_slot
    assign slot[copy] = slot_open && (!aw_valid_copy_q[copy] || aw_ready_i);
  end
  assign aw_hs = aw_valid_q && aw_ready_i;
  assign b_hs  = b_valid_i && b_ready_o;

  // Ready stays low in reset and for the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign b_ready_o = live_q;

  always_comb begin
    gen_active_d = gen_active_q;
    if (phase_start_q) gen_active_d = 1'b1;
    else if (gen_active_q && !gen_setup_q && !aw_load && gen_stop) gen_active_d = 1'b0;
  end

  // The page increment is split in halves, registered, so no carry chain
  // runs the width of the address
  assign page_next = {
    page_low_q[PageHalfW] ? page_high_q : page_q[PageW-1:PageHalfW], page_low_q[PageHalfW-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_active_q      <= 1'b0;
      gen_setup_q       <= 1'b0;
      page_q            <= '0;
      page_low_q        <= '0;
      page_high_q       <= '0;
      offset_q          <= '0;
      remaining_q       <= '0;
      aw_valid_q        <= 1'b0;
      aw_valid_copy_q   <= '0;
      aw_q              <= '0;
      writes_reserved_q <= '0;
      issued_beats_q    <= '0;
    end else begin
      page_low_q   <= {1'b0, page_q[PageHalfW-1:0]} + 1'b1;
      page_high_q  <= page_q[PageW-1:PageHalfW] + 1'b1;
      gen_setup_q  <= phase_start_q;
      gen_active_q <= gen_active_d;

      if (phase_start_q) begin
        page_q   <= host_addr_q[AxiAddrW-1:PageOffsetW];
        offset_q <= {host_addr_q[PageOffsetW-1:4], 4'b0000};
        if (phase_zero_q) begin
          remaining_q <= issued_beats_q;
        end else begin
          remaining_q    <= (kind_q == DK_RECORD) ? BeatCountW'(1) : beats_of(byte_len_q);
          issued_beats_q <= '0;
        end
      end else begin
        if (slot[SlotCount]) begin
          offset_q    <= offset_sum[PageOffsetW-1:0];
          remaining_q <= remaining_q - BeatCountW'(next_beats);
          if (!gen_halt && state_q == WR_SEND)
            issued_beats_q <= issued_beats_q + BeatCountW'(next_beats);
        end
        if (slot[SlotPageLow] && offset_sum[PageOffsetW])
          page_q[PageHalfW-1:0] <= page_next[PageHalfW-1:0];
        if (slot[SlotPageHigh] && offset_sum[PageOffsetW])
          page_q[PageW-1:PageHalfW] <= page_next[PageW-1:PageHalfW];
      end

      aw_valid_q      <= aw_valid_d;
      aw_valid_copy_q <= {SlotCopies{aw_valid_d}};

      if (slot[SlotAddrLow]) begin
        aw_q.id                   <= '0;
        aw_q.addr[AddrMidLsb-1:0] <= {page_q[AddrMidLsb-PageOffsetW-1:0], offset_q};
        aw_q.len                  <= 8'(next_beats - 1'b1);
        aw_q.size                 <= AxiSize16;
        aw_q.burst                <= AxiBurstIncr;
        aw_q.cache                <= AxiCacheBufferable;
        aw_q.prot                 <= 3'b000;
      end
      if (slot[SlotAddrMid]) begin
        aw_q.addr[AddrHighLsb-1:AddrMidLsb] <= page_q[AddrHighLsb-PageOffsetW-1:AddrMidLsb-PageOffsetW];
      end
      if (slot[SlotAddrHigh]) begin
        aw_q.addr[AxiAddrW-1:AddrHighLsb] <= page_q[PageW-1:AddrHighLsb-PageOffsetW];
      end

      unique case ({
        aw_load, b_hs
      })
        2'b10:   writes_reserved_q <= writes_reserved_q + 1'b1;
        2'b01:   writes_reserved_q <= writes_reserved_q - 1'b1;
        default: writes_reserved_q <= writes_reserved_q;
      endcase
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o       = aw_q;

  // A phase ends when the generator has stopped and every burst it loaded
  // has had its response
  assign phase_done = !gen_active_q && !gen_setup_q && !phase_start_q && (writes_reserved_q == '0);

  // ===========================================================================
  // Write data
  // ===========================================================================

  logic [3:0] w_count_q;
  logic [3:0] w_len_head;
  logic       w_len_empty;
  logic       w_hs;

  pri_fifo #(
      .Width(4),
      .Depth(WriteBurstDepth)
  ) u_len_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (aw_hs),
      .data_i (aw_q.len[3:0]),
      .pop_i  (w_hs && w_last_o),
      .data_o (w_len_head),
      .empty_o(w_len_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // At most four bursts are loaded
      .full_o (),
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign w_valid_o = beat_valid && !w_len_empty;
  assign w_data_o  = beat.data;
  assign w_strb_o  = beat.strb;
  // The length queue holds no reset value, so an empty queue drives the
  // last flag low rather than its unknown head
  assign w_last_o  = !w_len_empty && (w_count_q == w_len_head);
  assign w_hs      = w_valid_o && w_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
    end else if (w_hs) begin
      w_count_q <= w_last_o ? '0 : w_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Command sequence
  // ===========================================================================

  assign cmd_pop_o = (state_q == WR_IDLE) && cmd_valid_i;
  assign stream_flush = phase_done && (state_q == WR_SEND || state_q == WR_ZERO);

  // A wipe already wrote zeros, so a refused one is answered without a rewrite
  assign rewrite = is_result && !wipe_q && (status_q != ST_OK || cancelled)
                   && (issued_beats_q != '0);

  always_comb begin
    state_d       = state_q;
    scan_start    = 1'b0;
    start_request = 1'b0;
    zero_request  = 1'b0;
    unique case (state_q)
      WR_IDLE: begin
        if (cmd_pop_o) begin
          if (cmd_i.kind == DK_RESULT) begin
            state_d    = cancel_i[cmd_i.window] ? WR_RSP : WR_SCAN;
            scan_start = !cancel_i[cmd_i.window];
          end else begin
            state_d       = WR_SEND;
            start_request = 1'b1;
          end
        end
      end
      WR_SCAN: begin
        if (!scan_busy) begin
          if (status_q != ST_OK || cancelled || scan_parity || scan_secret
              || byte_len_q == '0) begin
            state_d = WR_RSP;
          end else begin
            state_d       = WR_SEND;
            start_request = 1'b1;
          end
        end
      end
      WR_SEND: begin
        if (phase_done) begin
          if (rewrite) begin
            state_d       = WR_ZERO;
            start_request = 1'b1;
            zero_request  = 1'b1;
          end else begin
            state_d = WR_RSP;
          end
        end
      end
      WR_ZERO: if (phase_done) state_d = WR_RSP;
      WR_RSP:  if (rsp_ack_i) state_d = WR_IDLE;
      default: state_d = WR_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= WR_IDLE;
      kind_q        <= DK_RECORD;
      window_q      <= 1'b0;
      ring_q        <= '0;
      host_addr_q   <= '0;
      byte_len_q    <= '0;
      status_q      <= ST_OK;
      phase_start_q <= 1'b0;
      phase_zero_q  <= 1'b0;
      wipe_q        <= 1'b0;
    end else begin
      state_q       <= state_d;
      phase_start_q <= start_request;
      phase_zero_q  <= zero_request;

      if (cmd_pop_o) begin
        kind_q      <= cmd_i.kind;
        window_q    <= cmd_i.window;
        ring_q      <= cmd_i.ring;
        host_addr_q <= cmd_i.host_addr;
        byte_len_q  <= cmd_i.byte_len;
        // The job wipes a result by writing it again from no words
        wipe_q      <= (cmd_i.kind == DK_RESULT) && (cmd_i.field_words == '0);
        status_q    <= (cmd_i.kind == DK_RESULT && cancel_i[cmd_i.window]) ? ST_ABORTED : ST_OK;
      end else if (status_q == ST_OK) begin
        if (state_q == WR_SCAN && !scan_busy && scan_parity) status_q <= ST_OPMEM_PARITY;
        else if (state_q == WR_SCAN && !scan_busy && scan_secret) status_q <= ST_SECRET_TAG;
        else if (b_hs && b_error_i) status_q <= ST_AXI_WRITE;
        else if (cancelled && state_q != WR_RSP) status_q <= ST_ABORTED;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_pop_o) record_q <= cmd_i.record;
  end

  assign rsp_valid_o = (state_q == WR_RSP);
  assign rsp_o = '{
          valid: 1'b1,
          kind: kind_q,
          window: window_q,
          ring: ring_q,
          status: status_q,
          bits: '0
      };

  // ===========================================================================
  // Buffer and beats
  // ===========================================================================

  logic stream_start;
  logic scan_abort;

  assign stream_start = phase_start_q;
  assign scan_abort   = (state_q == WR_SCAN) && cancelled;

  pri_dma_pack u_pack (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .scan_start_i   (scan_start),
      .scan_base_i    (cmd_i.opmem_addr),
      .scan_words_i   (cmd_i.field_words),
      .scan_abort_i   (scan_abort),
      .scan_busy_o    (scan_busy),
      .scan_parity_o  (scan_parity),
      .scan_secret_o  (scan_secret),
      .opmem_req_o    (opmem_req_o),
      .opmem_gnt_i    (opmem_gnt_i),
      .opmem_rsp_i    (opmem_rsp_i),
      .stream_start_i (stream_start),
      .stream_len_i   ((kind_q == DK_RECORD) ? ByteLenW'(BeatBytes) : byte_len_q),
      .stream_zero_i  (phase_zero_q),
      .stream_record_i(kind_q == DK_RECORD),
      .record_i       (record_q),
      .stream_flush_i (stream_flush),
      .beat_valid_o   (beat_valid),
      .beat_o         (beat),
      .beat_pop_i     (w_hs),
      .state_o        (pack_state),
      .state_next_o   (pack_state_next)
  );

  assign state_o      = {state_q, gen_active_q, gen_setup_q, pack_state};
  assign state_next_o = {state_d, gen_active_d, phase_start_q, pack_state_next};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(aw_handshake, aw_valid_o, aw_ready_i, aw_o)
  `PRI_ASSERT_HANDSHAKE(w_handshake, w_valid_o, w_ready_i, {w_data_o, w_strb_o, w_last_o})
  `PRI_ASSERT(writes_outstanding_limit, writes_reserved_q <= WritesOutW'(AxiWritesOut))
  `PRI_ASSERT(
      aw_within_page,
      aw_valid_o |-> ({1'b0, aw_o.addr[PageOffsetW-1:0]} + ((13'(aw_o.len) + 1'b1) << 4)) <= 13'(4096))
  `PRI_ASSERT(aw_burst_length, aw_valid_o |-> aw_o.len < 8'(AxiMaxBeats))
  `PRI_ASSERT(no_write_after_cancel, (aw_load && state_q == WR_SEND && !wipe_q) |-> !cancelled)
  `PRI_ASSERT(rewrite_is_zero, (w_valid_o && state_q == WR_ZERO) |-> w_data_o == '0)
  // The job takes a result answered ST_OK as not rewritten
  `PRI_ASSERT(rewrite_answers_failure, (state_q == WR_ZERO) |-> status_q != ST_OK)
  `PRI_ASSERT(no_write_before_scan, aw_load |-> state_q inside {WR_SEND, WR_ZERO})
  `PRI_ASSERT(b_only_when_expected, b_valid_i |-> writes_reserved_q != '0)
  `PRI_ASSERT(slot_copies_equal, aw_valid_copy_q == {SlotCopies{aw_valid_q}})

  `PRI_COVER(writes_at_limit, writes_reserved_q == WritesOutW'(AxiWritesOut))
  `PRI_COVER(write_burst_to_page_end, aw_load && offset_sum[PageOffsetW])
  `PRI_COVER(zero_rewrite_started, phase_start_q && phase_zero_q)
  `PRI_COVER(cancel_while_sending, state_q == WR_SEND && cancelled && writes_reserved_q != '0)

  // Burst lengths are recorded at the address handshake and every data
  // burst is counted against them
`ifndef PRI_NO_ASSERT
  logic [AxiWritesOut-1:0][3:0] check_len_q;
  logic [             1:0]      check_head_q;
  logic [             1:0]      check_tail_q;
  logic [  WritesOutW-1:0]      check_count_q;
  logic [             4:0]      check_beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_len_q   <= '0;
      check_head_q  <= '0;
      check_tail_q  <= '0;
      check_count_q <= '0;
      check_beats_q <= '0;
    end else begin
      if (aw_hs) begin
        check_len_q[check_tail_q] <= aw_o.len[3:0];
        check_tail_q              <= check_tail_q + 1'b1;
      end
      if (w_hs) check_beats_q <= w_last_o ? '0 : check_beats_q + 1'b1;
      if (w_hs && w_last_o) check_head_q <= check_head_q + 1'b1;
      unique case ({
        aw_hs, w_hs && w_last_o
      })
        2'b10:   check_count_q <= check_count_q + 1'b1;
        2'b01:   check_count_q <= check_count_q - 1'b1;
        default: check_count_q <= check_count_q;
      endcase
    end
  end

  `PRI_ASSERT(w_after_aw, w_valid_o |-> check_count_q != '0)
  `PRI_ASSERT(w_last_matches_aw_len,
              w_hs |-> (w_last_o == (check_beats_q == {1'b0, check_len_q[check_head_q]})))

  // Wipes are told apart here again, from the command itself
  logic check_wipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_wipe_q <= 1'b0;
    else if (cmd_pop_o) check_wipe_q <= (cmd_i.kind == DK_RESULT) && (cmd_i.field_words == '0);
  end

  `PRI_ASSERT(wipe_is_zero, (w_valid_o && check_wipe_q) |-> w_data_o == '0)
  `PRI_ASSERT(wipe_not_rewritten, (state_q == WR_ZERO) |-> !check_wipe_q)
`endif

endmodule
