// =============================================================================
// pri_dma_read.sv : AXI4 read engine for descriptors and operands
// =============================================================================

`include "pri_assert.svh"

module pri_dma_read
  import pri_pkg::*;
  import pri_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic            cmd_valid_i,
    input  read_cmd_t       cmd_i,
    output logic            cmd_pop_o,
    input  logic      [1:0] cancel_i,

    output logic       rsp_valid_o,
    output dma_rsp_t   rsp_o,
    input  logic       rsp_ack_i,
    output desc_beat_t desc_beat_o,

    output logic                   ar_valid_o,
    output axi_ax_t                ar_o,
    input  logic                   ar_ready_i,
    input  logic                   r_valid_i,
    input  logic    [AxiDataW-1:0] r_data_i,
    input  logic                   r_error_i,
    input  logic                   r_last_i,
    output logic                   r_ready_o,

    output opmem_port_req_t opmem_req_o,
    input  opmem_port_gnt_t opmem_gnt_i,

    output logic [6:0] state_o,
    output logic [6:0] state_next_o
);

  // ===========================================================================
  // Address side
  // ===========================================================================

  ar_state_e                         ar_state_q;
  ar_state_e                         ar_state_d;
  logic        [          PageW-1:0] ar_page_q;
  logic        [        PageHalfW:0] ar_page_low_q;
  logic        [PageW-PageHalfW-1:0] ar_page_high_q;
  logic        [          PageW-1:0] ar_page_next;
  logic        [    PageOffsetW-1:0] ar_offset_q;
  logic        [     BeatCountW-1:0] ar_remaining_q;
  logic                              ar_window_q;
  logic                              ar_cancellable_q;
  axi_ax_t                           ar_entry_q       [2];
  logic                              ar_write_ptr_q;
  logic                              ar_read_ptr_q;
  logic        [                1:0] ar_count_q;
  logic        [      ReadsOutW-1:0] reads_reserved_q;

  logic                              job_push;
  logic                              job_pop;
  read_job_t                         job_head;
  logic                              job_empty;
  logic                              job_full;

  logic                              burst_push;
  read_burst_t                       burst_in;
  logic                              burst_pop;
  read_burst_t                       burst_head;
  logic                              burst_empty;
  logic                              burst_full;

  logic        [      BurstLenW-1:0] next_beats;
  logic                              ar_stop;
  logic                              ar_slot_free;
  logic                              ar_slot;
  logic                              ar_load;
  logic                              ar_close;
  logic                              ar_pop;
  logic        [      PageOffsetW:0] offset_sum;
  logic                              r_burst_done;

  assign cmd_pop_o = (ar_state_q == AR_IDLE) && cmd_valid_i && !job_full;
  assign job_push = cmd_pop_o;

  assign next_beats = burst_beats(ar_offset_q[PageOffsetW-1:4], ar_remaining_q);
  assign ar_stop = (ar_remaining_q == '0) || (ar_cancellable_q && cancel_i[ar_window_q]);
  // Two address entries sit between the burst slot and the AR port, so the
  // ready input moves only the entry pointers and never the address
  // registers' enables
  assign ar_slot_free = (ar_count_q != 2'd2);
  assign ar_pop = (ar_count_q != '0) && ar_ready_i;

  // The address registers advance in every free slot, and a burst is loaded
  // only while the job is not cancelled. This keeps the cancel input off their
  // enables. A cancelled slot always closes the job in the same cycle, so the
  // skipped advance is never used.
  assign ar_slot = (ar_state_q == AR_ISSUE) && (ar_remaining_q != '0) && ar_slot_free
                   && !burst_full && (reads_reserved_q < ReadsOutW'(AxiReadsOut));
  assign ar_load = ar_slot && !ar_stop;
  assign ar_close = (ar_state_q == AR_ISSUE) && ar_stop && !burst_full;
  assign offset_sum = {1'b0, ar_offset_q} + {(PageOffsetW - 3)'(next_beats), 4'b0000};

  always_comb begin
    burst_push = ar_load || ar_close;
    burst_in   = '{last: 1'b1, beats: '0};
    if (ar_load)
      burst_in = '{last: (ar_remaining_q == BeatCountW'(next_beats)), beats: next_beats};
  end

  always_comb begin
    ar_state_d = ar_state_q;
    unique case (ar_state_q)
      AR_IDLE:  if (cmd_pop_o) ar_state_d = AR_SETUP;
      AR_SETUP: ar_state_d = AR_ISSUE;
      AR_ISSUE: begin
        if (ar_close) ar_state_d = AR_IDLE;
        else if (ar_load && burst_in.last) ar_state_d = AR_IDLE;
      end
      default:  ar_state_d = AR_IDLE;
    endcase
  end

  // The page increment is split in halves, registered, so no carry chain
  // runs the width of the address
  assign ar_page_next = {
    ar_page_low_q[PageHalfW] ? ar_page_high_q : ar_page_q[PageW-1:PageHalfW],
    ar_page_low_q[PageHalfW-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_state_q       <= AR_IDLE;
      ar_page_q        <= '0;
      ar_page_low_q    <= '0;
      ar_page_high_q   <= '0;
      ar_offset_q      <= '0;
      ar_remaining_q   <= '0;
      ar_window_q      <= 1'b0;
      ar_cancellable_q <= 1'b0;
      ar_entry_q       <= '{default: '0};
      ar_write_ptr_q   <= 1'b0;
      ar_read_ptr_q    <= 1'b0;
      ar_count_q       <= '0;
      reads_reserved_q <= '0;
    end else begin
      ar_state_q     <= ar_state_d;
      ar_page_low_q  <= {1'b0, ar_page_q[PageHalfW-1:0]} + 1'b1;
      ar_page_high_q <= ar_page_q[PageW-1:PageHalfW] + 1'b1;

      if (cmd_pop_o) begin
        ar_page_q <= cmd_i.host_addr[AxiAddrW-1:PageOffsetW];
        ar_offset_q <= {cmd_i.host_addr[PageOffsetW-1:4], 4'b0000};
        ar_remaining_q <= (cmd_i.job.kind == DK_DESC) ? BeatCountW'(DescBeats) : beats_of(
            cmd_i.job.byte_len
        );
        ar_window_q <= cmd_i.job.window;
        ar_cancellable_q <= (cmd_i.job.kind == DK_OPERAND);
      end else if (ar_slot) begin
        ar_offset_q    <= offset_sum[PageOffsetW-1:0];
        ar_remaining_q <= ar_remaining_q - BeatCountW'(next_beats);
        if (offset_sum[PageOffsetW]) ar_page_q <= ar_page_next;
      end

      // The free entry is written in every slot and kept only by a load
      if (ar_slot) begin
        ar_entry_q[ar_write_ptr_q] <= '{
            id: '0,
            addr: {ar_page_q, ar_offset_q},
            len: 8'(next_beats - 1'b1),
            size: AxiSize16,
            burst: AxiBurstIncr,
            cache: AxiCacheBufferable,
            prot: 3'b000
        };
      end
      if (ar_load) ar_write_ptr_q <= !ar_write_ptr_q;
      if (ar_pop) ar_read_ptr_q <= !ar_read_ptr_q;
      unique case ({
        ar_load, ar_pop
      })
        2'b10:   ar_count_q <= ar_count_q + 1'b1;
        2'b01:   ar_count_q <= ar_count_q - 1'b1;
        default: ar_count_q <= ar_count_q;
      endcase

      unique case ({
        ar_load, r_burst_done
      })
        2'b10:   reads_reserved_q <= reads_reserved_q + 1'b1;
        2'b01:   reads_reserved_q <= reads_reserved_q - 1'b1;
        default: reads_reserved_q <= reads_reserved_q;
      endcase
    end
  end

  assign ar_valid_o = (ar_count_q != '0);
  assign ar_o       = ar_entry_q[ar_read_ptr_q];

  pri_fifo #(
      .Width($bits(read_job_t)),
      .Depth(CmdQueueDepth)
  ) u_job_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (job_push),
      .data_i (cmd_i.job),
      .pop_i  (job_pop),
      .data_o (job_head),
      .empty_o(job_empty),
      .full_o (job_full),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fullness is enough here
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  pri_fifo #(
      .Width($bits(read_burst_t)),
      .Depth(ReadBurstDepth)
  ) u_burst_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (burst_push),
      .data_i (burst_in),
      .pop_i  (burst_pop),
      .data_o (burst_head),
      .empty_o(burst_empty),
      .full_o (burst_full),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fullness is enough here
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Data side
  // ===========================================================================

  rd_state_e                     rd_state_q;
  rd_state_e                     rd_state_d;
  dma_kind_e                     job_kind_q;
  logic                          job_window_q;
  ring_id_t                      job_ring_q;
  field_bits_t                   job_field_bits_q;
  status_e                       status_q;
  logic                          cancelled_q;
  logic          [BurstLenW-1:0] beat_q;
  logic          [          1:0] desc_index_q;
  desc_beat_t                    desc_beat_q;
  logic                          rsp_valid_q;
  dma_rsp_t                      rsp_q;

  logic                          is_operand;
  logic                          dropping;
  logic                          terminator;
  logic                          r_hs;
  logic                          r_error;
  logic                          unpack_start;
  logic                          unpack_space;
  logic                          unpack_fill_done;
  logic                          unpack_idle;
  logic          [BitCountW-1:0] unpack_bits;
  status_e                       final_status;
  field_bits_t                   rsp_bits;
  unpack_phase_e                 unpack_phase;
  unpack_phase_e                 unpack_phase_next;

  assign is_operand = (job_kind_q == DK_OPERAND);
  assign dropping = is_operand && (cancelled_q || cancel_i[job_window_q]);
  assign terminator = !burst_empty && (burst_head.beats == '0);
  assign job_pop = (rd_state_q == RD_IDLE) && !job_empty;
  assign unpack_start = job_pop && (job_head.kind == DK_OPERAND);

  assign r_ready_o = (rd_state_q == RD_DATA) && !burst_empty && !terminator
                     && (!is_operand || dropping || unpack_space);
  assign r_hs = r_valid_i && r_ready_o;
  assign r_error = r_hs && r_error_i;
  assign r_burst_done = r_hs && (beat_q == burst_head.beats - 1'b1);
  assign burst_pop = r_burst_done || ((rd_state_q == RD_DATA) && terminator);

  // Bit lengths past the field width saturate, and such a value is always
  // too long for its field
  assign rsp_bits = FieldBitsW'(unpack_bits);

  always_comb begin
    final_status = status_q;
    if (status_q == ST_OK && is_operand && (unpack_bits > BitCountW'(job_field_bits_q))) begin
      final_status = ST_OPERAND_LONG;
    end
  end

  always_comb begin
    rd_state_d = rd_state_q;
    unique case (rd_state_q)
      RD_IDLE: begin
        if (job_pop) rd_state_d = (job_head.kind == DK_OPERAND) ? RD_FILL : RD_DATA;
      end
      RD_FILL:  if (unpack_fill_done) rd_state_d = RD_DATA;
      RD_DATA: begin
        if ((terminator || r_burst_done) && burst_head.last) rd_state_d = RD_FLUSH;
      end
      RD_FLUSH: if (unpack_idle) rd_state_d = RD_RSP;
      RD_RSP:   if (rsp_ack_i) rd_state_d = RD_IDLE;
      default:  rd_state_d = RD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q       <= RD_IDLE;
      job_kind_q       <= DK_DESC;
      job_window_q     <= 1'b0;
      job_ring_q       <= '0;
      job_field_bits_q <= '0;
      status_q         <= ST_OK;
      cancelled_q      <= 1'b0;
      beat_q           <= '0;
      desc_index_q     <= '0;
      desc_beat_q      <= '0;
      rsp_valid_q      <= 1'b0;
      rsp_q            <= '0;
    end else begin
      rd_state_q        <= rd_state_d;
      desc_beat_q.valid <= 1'b0;

      if (job_pop) begin
        job_kind_q       <= job_head.kind;
        job_window_q     <= job_head.window;
        job_ring_q       <= job_head.ring;
        job_field_bits_q <= job_head.field_bits;
        status_q         <= ST_OK;
        cancelled_q      <= 1'b0;
        beat_q           <= '0;
        desc_index_q     <= '0;
      end else begin
        if (rd_state_q != RD_IDLE && is_operand && cancel_i[job_window_q]) begin
          cancelled_q <= 1'b1;
          if (status_q == ST_OK) status_q <= ST_ABORTED;
        end
        if (r_error && status_q == ST_OK && !dropping) status_q <= ST_AXI_READ;
        if (r_hs) beat_q <= r_burst_done ? '0 : beat_q + 1'b1;
      end

      if (r_hs && job_kind_q == DK_DESC) begin
        desc_beat_q  <= '{valid: 1'b1, ring: job_ring_q, beat: desc_index_q, data: r_data_i};
        desc_index_q <= desc_index_q + 1'b1;
      end

      if (rd_state_q == RD_FLUSH && unpack_idle) begin
        rsp_valid_q <= 1'b1;
        rsp_q <= '{
            valid: 1'b1,
            kind: job_kind_q,
            window: job_window_q,
            ring: job_ring_q,
            status: final_status,
            bits: rsp_bits
        };
      end else if (rsp_ack_i) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;
  assign desc_beat_o = desc_beat_q;

  pri_dma_unpack u_unpack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (unpack_start),
      .byte_len_i   (job_head.byte_len),
      .opmem_addr_i (job_head.opmem_addr),
      .field_words_i(job_head.field_words),
      .drop_i       (dropping),
      .cancel_i     (cancel_i),
      .beat_valid_i (r_hs && is_operand && !dropping),
      .beat_data_i  (r_data_i),
      .space_o      (unpack_space),
      .fill_done_o  (unpack_fill_done),
      .idle_o       (unpack_idle),
      .bits_o       (unpack_bits),
      .opmem_req_o  (opmem_req_o),
      .opmem_gnt_i  (opmem_gnt_i),
      .phase_o      (unpack_phase),
      .phase_next_o (unpack_phase_next)
  );

  assign state_o      = {ar_state_q, rd_state_q, unpack_phase};
  assign state_next_o = {ar_state_d, rd_state_d, unpack_phase_next};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(ar_handshake, ar_valid_o, ar_ready_i, ar_o)
  `PRI_ASSERT(ar_entries_in_range, ar_count_q <= 2'd2)
  `PRI_ASSERT(reads_outstanding_limit, reads_reserved_q <= ReadsOutW'(AxiReadsOut))
  `PRI_ASSERT(
      ar_within_page,
      ar_valid_o |-> ({1'b0, ar_o.addr[PageOffsetW-1:0]} + ((13'(ar_o.len) + 1'b1) << 4)) <= 13'(4096))
  `PRI_ASSERT(ar_burst_length, ar_valid_o |-> ar_o.len < 8'(AxiMaxBeats))
  `PRI_ASSERT(r_last_matches, r_hs |-> (r_last_i == r_burst_done))
  `PRI_ASSERT(r_only_when_expected, r_valid_i |-> !burst_empty)
  `PRI_ASSERT(rsp_held_until_ack, (rsp_valid_o && !rsp_ack_i) |=> rsp_valid_o)

  `PRI_COVER(ar_entries_full, ar_count_q == 2'd2)
  `PRI_COVER(reads_at_limit, reads_reserved_q == ReadsOutW'(AxiReadsOut))
  `PRI_COVER(read_burst_to_page_end, ar_load && offset_sum[PageOffsetW])
  `PRI_COVER(read_cancelled_in_flight, r_hs && dropping)

endmodule
