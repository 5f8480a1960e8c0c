// =============================================================================
// pri_dma_pack.sv : result buffer, region scan and write beats
// =============================================================================

`include "pri_assert.svh"

module pri_dma_pack
  import pri_pkg::*;
  import pri_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic              scan_start_i,
    input  opmem_addr_t       scan_base_i,
    input  logic        [6:0] scan_words_i,
    input  logic              scan_abort_i,
    output logic              scan_busy_o,
    output logic              scan_parity_o,
    output logic              scan_secret_o,

    output opmem_port_req_t opmem_req_o,
    input  opmem_port_gnt_t opmem_gnt_i,
    input  opmem_port_rsp_t opmem_rsp_i,

    input  logic                       stream_start_i,
    input  logic        [ByteLenW-1:0] stream_len_i,
    input  logic                       stream_zero_i,
    input  logic                       stream_record_i,
    input  logic        [AxiDataW-1:0] record_i,
    input  logic                       stream_flush_i,
    output logic                       beat_valid_o,
    output write_beat_t                beat_o,
    input  logic                       beat_pop_i,

    output logic [1:0] state_o,
    output logic [1:0] state_next_o
);

  localparam int unsigned LaneCountW = 5;
  localparam int unsigned BeatQueueCountW = $clog2(BeatQueueDepth + 1);

  word_t                                                          buffer_q     [BufferWords];
  logic        [         6:0]                                     words_q;

  // ===========================================================================
  // Region scan
  // ===========================================================================

  logic                                                           scanning_q;
  logic                                                           scanning_d;
  opmem_addr_t                                                    base_q;
  logic        [NumBanks-1:0][  LaneCountW-1:0]                   lane_count_q;
  logic        [NumBanks-1:0][OpmemReadLat-1:0]                   pipe_valid_q;
  logic        [NumBanks-1:0][OpmemReadLat-1:0][BufferIndexW-1:0] pipe_index_q;
  logic                                                           parity_q;
  logic                                                           secret_q;

  logic        [NumBanks-1:0][             7:0]                   lane_index;
  logic        [NumBanks-1:0]                                     lane_active;
  logic        [NumBanks-1:0]                                     lane_granted;

  for (genvar lane = 0; lane < NumBanks; lane++) begin : gen_lane
    logic [1:0] first;

    assign first                     = 2'(lane) - base_q[1:0];
    assign lane_index[lane]          = {lane_count_q[lane], 2'b00} + 8'(first);
    assign lane_active[lane]         = scanning_q && (lane_index[lane] < {1'b0, words_q});
    assign lane_granted[lane]        = lane_active[lane] && opmem_gnt_i[lane];

    assign opmem_req_o[lane].valid   = lane_active[lane];
    assign opmem_req_o[lane].write   = 1'b0;
    assign opmem_req_o[lane].addr    = base_q + OpmemAddrW'(lane_index[lane]);
    assign opmem_req_o[lane].wdata   = '0;
    assign opmem_req_o[lane].wparity = 1'b0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lane_count_q[lane] <= '0;
        pipe_valid_q[lane] <= '0;
        pipe_index_q[lane] <= '0;
      end else begin
        if (scan_start_i) lane_count_q[lane] <= '0;
        else if (lane_granted[lane]) lane_count_q[lane] <= lane_count_q[lane] + 1'b1;
        pipe_valid_q[lane] <= {pipe_valid_q[lane][0], lane_granted[lane]};
        pipe_index_q[lane] <= {pipe_index_q[lane][0], BufferIndexW'(lane_index[lane])};
      end
    end

    `PRI_ASSERT(read_data_on_time, opmem_rsp_i[lane].rvalid == pipe_valid_q[lane][1])
    `PRI_ASSERT(scan_lane_bank, opmem_req_o[lane].valid |-> opmem_req_o[lane].addr[1:0] == 2'(lane))
  end

  always_comb begin
    scanning_d = scanning_q;
    if (scan_start_i) scanning_d = 1'b1;
    else if (scan_abort_i || !(|lane_active)) scanning_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scanning_q <= 1'b0;
      base_q     <= '0;
      words_q    <= '0;
      parity_q   <= 1'b0;
      secret_q   <= 1'b0;
    end else begin
      scanning_q <= scanning_d;
      if (scan_start_i) begin
        base_q   <= scan_base_i;
        words_q  <= scan_words_i;
        parity_q <= 1'b0;
        secret_q <= 1'b0;
      end else begin
        for (int unsigned lane = 0; lane < NumBanks; lane++) begin
          if (pipe_valid_q[lane][1] && opmem_rsp_i[lane].parity_error) parity_q <= 1'b1;
          if (pipe_valid_q[lane][1] && opmem_rsp_i[lane].secret) secret_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      if (pipe_valid_q[lane][1]) buffer_q[pipe_index_q[lane][1]] <= opmem_rsp_i[lane].rdata;
    end
  end

  assign scan_busy_o   = scanning_q || (|pipe_valid_q);
  assign scan_parity_o = parity_q;
  assign scan_secret_o = secret_q;

  // ===========================================================================
  // Beat stream
  // ===========================================================================

  // Beat k holds the value bytes from q = len - 16(k+1) up, reversed. They lie
  // in words w, w+1, w+2 with w = floor(q/8), always at byte offset len mod 8.
  // Word pairs are read top down, and each beat takes one pair and the high
  // word of the next.
  logic                              streaming_q;
  logic                              streaming_d;
  logic                              zero_q;
  logic        [                2:0] offset_q;
  logic        [     BeatCountW-1:0] beats_q;
  logic        [       BeatCountW:0] pairs_left_q;
  logic signed [     WordIndexW-1:0] high_index_q;
  logic        [       AxiStrbW-1:0] last_strb_q;

  logic                              pair_valid_q;
  word_t                             pair_high_q;
  word_t                             pair_low_q;
  logic                              have_prev_q;
  word_t                             prev_high_q;
  word_t                             prev_low_q;
  logic        [     BeatCountW-1:0] beat_index_q;

  logic                              stage_push;
  logic                              stage_valid_q;
  write_beat_t                       stage_beat_q;
  write_beat_t                       queue_in;
  logic                              queue_empty;
  logic        [BeatQueueCountW-1:0] queue_count;
  logic                              pair_issue;
  logic signed [     WordIndexW-1:0] low_index;
  word_t                             high_word;
  word_t                             low_word;
  logic        [        3*WordW-1:0] window;
  logic        [       AxiDataW-1:0] shifted;
  logic        [       AxiDataW-1:0] beat_data;
  logic        [         ByteLenW:0] len_rounded;

  assign low_index = high_index_q - 1'b1;

  always_comb begin
    high_word = '0;
    low_word  = '0;
    if (!zero_q && high_index_q >= 0 && high_index_q < WordIndexW'(words_q)) begin
      high_word = buffer_q[high_index_q[BufferIndexW-1:0]];
    end
    if (!zero_q && low_index >= 0 && low_index < WordIndexW'(words_q)) begin
      low_word = buffer_q[low_index[BufferIndexW-1:0]];
    end
  end

  assign len_rounded = {1'b0, stream_len_i} + (ByteLenW + 1)'(BeatBytes - 1);

  // Room for the pair in flight, the staged beat and the beat of this pair
  assign pair_issue = streaming_q && (pairs_left_q != '0)
                      && (32'(queue_count) + 32'(pair_valid_q) + 32'(stage_valid_q)
                          <= 32'(BeatQueueDepth - 1));

  always_comb begin
    streaming_d = streaming_q;
    if (stream_flush_i) streaming_d = 1'b0;
    else if (stream_start_i) streaming_d = !stream_record_i;
    else if (pair_issue && pairs_left_q == (BeatCountW + 1)'(1)) streaming_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streaming_q  <= 1'b0;
      zero_q       <= 1'b0;
      offset_q     <= '0;
      beats_q      <= '0;
      pairs_left_q <= '0;
      high_index_q <= '0;
      last_strb_q  <= '0;
      pair_valid_q <= 1'b0;
      have_prev_q  <= 1'b0;
      beat_index_q <= '0;
    end else begin
      streaming_q <= streaming_d;
      if (stream_flush_i) begin
        pair_valid_q <= 1'b0;
        have_prev_q  <= 1'b0;
      end else if (stream_start_i) begin
        zero_q <= stream_zero_i;
        offset_q <= stream_len_i[2:0];
        beats_q <= BeatCountW'(len_rounded >> 4);
        pairs_left_q <= (BeatCountW + 1)'(len_rounded >> 4) + 1'b1;
        high_index_q <= WordIndexW'(stream_len_i >> 3);
        last_strb_q  <= (stream_len_i[3:0] == '0) ? '1 : AxiStrbW'((17'd1 << stream_len_i[3:0]) - 17'd1);
        pair_valid_q <= 1'b0;
        have_prev_q <= 1'b0;
        beat_index_q <= '0;
      end else begin
        pair_valid_q <= pair_issue;
        if (pair_issue) begin
          pairs_left_q <= pairs_left_q - 1'b1;
          high_index_q <= high_index_q - WordIndexW'(2);
        end
        if (pair_valid_q) begin
          have_prev_q <= 1'b1;
          if (have_prev_q) beat_index_q <= beat_index_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_issue) begin
      pair_high_q <= high_word;
      pair_low_q  <= low_word;
    end
    if (pair_valid_q) begin
      prev_high_q <= pair_high_q;
      prev_low_q  <= pair_low_q;
    end
  end

  assign window  = {prev_high_q, prev_low_q, pair_high_q};
  assign shifted = AxiDataW'(window >> (8 * 32'(offset_q)));

  for (genvar i = 0; i < BeatBytes; i++) begin : gen_reverse
    assign beat_data[8*i+:8] = shifted[8*(BeatBytes-1-i)+:8];
  end

  always_comb begin
    queue_in.data = beat_data;
    queue_in.strb = (beat_index_q == beats_q - 1'b1) ? last_strb_q : '1;
    if (stream_start_i && stream_record_i) begin
      queue_in = '{data: record_i, strb: '1};
    end
  end

  assign stage_push = !stream_flush_i && ((stream_start_i && stream_record_i)
                                          || (pair_valid_q && have_prev_q));

  // Beats pass a register on their way into the queue, so the start and the
  // flush of a stream do not reach the queue's storage enables in the same
  // cycle. A flush drops the staged beat with the queue. The staged beat is
  // loaded in every cycle and used only when its valid flag is set, which
  // keeps the start and flush off its enables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= stage_push;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_beat_q <= queue_in;
  end

  pri_fifo #(
      .Width($bits(write_beat_t)),
      .Depth(BeatQueueDepth)
  ) u_beat_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(stream_flush_i),
      .push_i (stage_valid_q),
      .data_i (stage_beat_q),
      .pop_i  (beat_pop_i),
      .data_o (beat_o),
      .empty_o(queue_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // The count gives the room
      .full_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .count_o(queue_count)
  );

  assign beat_valid_o = !queue_empty;

  assign state_o      = {scanning_q, streaming_q};
  assign state_next_o = {scanning_d, streaming_d};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(scan_words_in_buffer, scan_start_i |-> scan_words_i <= 7'(BufferWords))
  `PRI_ASSERT(no_scan_while_streaming, scan_start_i |-> !streaming_q)
  `PRI_ASSERT(no_stream_while_scanning, stream_start_i |-> !scan_busy_o)
  `PRI_ASSERT(record_into_empty_queue,
              (stream_start_i && stream_record_i) |-> (queue_empty && !stage_valid_q))
  `PRI_ASSERT(
      stage_into_room,
      (stage_valid_q && !stream_flush_i) |-> (queue_count < BeatQueueCountW'(BeatQueueDepth)))

endmodule
