// =============================================================================
// pri_dma_unpack.sv : octet string to operand-memory words
// =============================================================================

`include "pri_assert.svh"

module pri_dma_unpack
  import pri_pkg::*;
  import pri_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                       start_i,
    input logic        [ByteLenW-1:0] byte_len_i,
    input opmem_addr_t                opmem_addr_i,
    input logic        [         7:0] field_words_i,
    input logic                       drop_i,
    input logic        [         1:0] cancel_i,

    input  logic                 beat_valid_i,
    input  logic [ AxiDataW-1:0] beat_data_i,
    output logic                 space_o,
    output logic                 fill_done_o,
    output logic                 idle_o,
    output logic [BitCountW-1:0] bits_o,

    output opmem_port_req_t opmem_req_o,
    input  opmem_port_gnt_t opmem_gnt_i,

    output unpack_phase_e phase_o,
    output unpack_phase_e phase_next_o
);

  localparam int unsigned QueueCountW = $clog2(BankQueueDepth + 1);

  // Bytes of the last beat that the next word pair can start in
  localparam int unsigned PrevBytes = 7;

  unpack_phase_e                                    phase_q;
  unpack_phase_e                                    phase_d;

  logic          [   ByteLenW-1:0]                  byte_len_q;
  opmem_addr_t                                      base_q;
  logic          [            7:0]                  field_words_q;

  logic          [            2:0]                  pad_q;
  logic signed   [ WordIndexW-1:0]                  index_q;
  opmem_addr_t                                      addr_q;
  logic          [            8:0]                  fill_index_q;
  opmem_addr_t                                      fill_addr_q;

  logic                                             s0_valid_q;
  logic          [   AxiDataW-1:0]                  s0_beat_q;
  logic          [8*PrevBytes-1:0]                  prev_top_q;

  logic                                             s1_valid_q;
  word_t                                            s1_high_q;
  word_t                                            s1_low_q;
  logic signed   [ WordIndexW-1:0]                  s1_index_q;
  opmem_addr_t                                      s1_addr_q;

  logic                                             seen_q;
  logic          [  BitCountW-1:0]                  bits_q;

  logic          [   NumBanks-1:0]                  push;
  bank_entry_t   [   NumBanks-1:0]                  push_entry;
  logic          [   NumBanks-1:0]                  pop;
  bank_entry_t   [   NumBanks-1:0]                  head;
  logic          [   NumBanks-1:0]                  empty;
  logic          [   NumBanks-1:0]                  full;
  logic          [   NumBanks-1:0][QueueCountW-1:0] count;

  // ===========================================================================
  // Phase and derived parameters
  // ===========================================================================

  // Words and fill take the drop a cycle late, to keep the cancel input off
  // the queues. A word let through in the first cycle of a cancel is
  // discarded at the queue head, because the cancel is held until the queues
  // drain.
  logic                                             drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= drop_i;
    end
  end

  logic [8:0] word_total;
  logic       fill_active;
  logic       fill_step;

  assign word_total  = 9'(({1'b0, byte_len_q} + 12'd7) >> 3);
  assign fill_active = (phase_q == UP_FILL) && !drop_q && (fill_index_q < {1'b0, field_words_q});
  assign fill_step   = fill_active && !(|full);

  always_comb begin
    phase_d = phase_q;
    if (start_i) begin
      phase_d = UP_SETUP;
    end else begin
      unique case (phase_q)
        UP_SETUP: phase_d = UP_FILL;
        UP_FILL:  if (!fill_active) phase_d = UP_DATA;
        default:  phase_d = phase_q;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= UP_IDLE;
      byte_len_q    <= '0;
      base_q        <= '0;
      field_words_q <= '0;
      pad_q         <= '0;
      index_q       <= '0;
      addr_q        <= '0;
      fill_index_q  <= '0;
      fill_addr_q   <= '0;
    end else begin
      phase_q <= phase_d;

      if (start_i) begin
        byte_len_q    <= byte_len_i;
        base_q        <= opmem_addr_i;
        field_words_q <= field_words_i;
      end

      if (phase_q == UP_SETUP) begin
        pad_q        <= 3'(-byte_len_q[2:0]);
        index_q      <= WordIndexW'(word_total) - 1'b1;
        addr_q       <= base_q + OpmemAddrW'(word_total) - 1'b1;
        fill_index_q <= word_total;
        fill_addr_q  <= base_q + OpmemAddrW'(word_total);
      end else if (fill_step) begin
        fill_index_q <= fill_index_q + 9'd4;
        fill_addr_q  <= fill_addr_q + OpmemAddrW'(4);
      end else if (s0_valid_q) begin
        index_q <= index_q - WordIndexW'(2);
        addr_q  <= addr_q - OpmemAddrW'(2);
      end
    end
  end

  assign fill_done_o  = (phase_q == UP_DATA) || (phase_q == UP_IDLE);
  assign phase_o      = phase_q;
  assign phase_next_o = phase_d;

  // ===========================================================================
  // Beat register
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
    end else begin
      s0_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) s0_beat_q <= beat_data_i;
    if (phase_q == UP_SETUP) prev_top_q <= '0;
    else if (s0_valid_q) prev_top_q <= s0_beat_q[AxiDataW-1-:8*PrevBytes];
  end

  // ===========================================================================
  // Realign to word boundaries
  // ===========================================================================

  // The string is padded in front with pad_q zero bytes so that its length is
  // a multiple of eight. The words then sit on eight-byte boundaries of the
  // padded stream, most significant first. The word pair starts 7 - pad_q
  // (~pad_q) bytes into the top of the last beat and the new beat, and a
  // shifter of three levels takes it from there, one bit of ~pad_q each.
  logic [AxiDataW+8*PrevBytes-1:0] joined;
  logic [        AxiDataW+8*3-1:0] align_four;
  logic [          AxiDataW+8-1:0] align_two;
  logic [            AxiDataW-1:0] aligned;
  logic [                     2:0] align_skip;

  assign joined     = {s0_beat_q, prev_top_q};
  assign align_skip = ~pad_q;
  assign align_four = align_skip[2] ? joined[8*4+:AxiDataW+8*3] : joined[0+:AxiDataW+8*3];
  assign align_two  = align_skip[1] ? align_four[8*2+:AxiDataW+8] : align_four[0+:AxiDataW+8];
  assign aligned    = align_skip[0] ? align_two[8+:AxiDataW] : align_two[0+:AxiDataW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_index_q <= '0;
      s1_addr_q  <= '0;
    end else begin
      s1_valid_q <= s0_valid_q;
      if (s0_valid_q) begin
        s1_index_q <= index_q;
        s1_addr_q  <= addr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s0_valid_q) begin
      s1_high_q <= byte_swap(aligned[WordW-1:0]);
      s1_low_q  <= byte_swap(aligned[AxiDataW-1:WordW]);
    end
  end

  // ===========================================================================
  // Bit length
  // ===========================================================================

  function automatic logic [6:0] bit_length(word_t value);
    logic [6:0] length;
    length = '0;
    for (int unsigned i = 0; i < WordW; i++) begin
      if (value[i]) length = 7'(i + 1);
    end
    return length;
  endfunction

  logic                         high_in_value;
  logic                         low_in_value;
  logic                         high_nonzero;
  logic                         low_nonzero;
  logic signed [WordIndexW-1:0] low_index;

  assign low_index     = s1_index_q - 1'b1;
  assign high_in_value = s1_valid_q && (s1_index_q >= 0);
  assign low_in_value  = s1_valid_q && (low_index >= 0);
  assign high_nonzero  = high_in_value && (s1_high_q != '0);
  assign low_nonzero   = low_in_value && (s1_low_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      bits_q <= '0;
    end else if (phase_q == UP_SETUP) begin
      seen_q <= 1'b0;
      bits_q <= '0;
    end else if (!seen_q && high_nonzero) begin
      seen_q <= 1'b1;
      bits_q <= {BitCountW'(s1_index_q[6:0]) << 6} + BitCountW'(bit_length(s1_high_q));
    end else if (!seen_q && low_nonzero) begin
      seen_q <= 1'b1;
      bits_q <= {BitCountW'(low_index[6:0]) << 6} + BitCountW'(bit_length(s1_low_q));
    end
  end

  assign bits_o = bits_q;

  // ===========================================================================
  // Bank queues
  // ===========================================================================

  logic        high_write;
  logic        low_write;
  opmem_addr_t low_addr;

  assign low_addr   = s1_addr_q - 1'b1;
  assign high_write = high_in_value && !drop_q && (s1_index_q < WordIndexW'(field_words_q));
  assign low_write  = low_in_value && !drop_q && (low_index < WordIndexW'(field_words_q));

  opmem_addr_t [NumBanks-1:0] fill_target;
  logic        [NumBanks-1:0] fill_in_field;

  for (genvar i = 0; i < NumBanks; i++) begin : gen_fill
    assign fill_target[i]   = fill_addr_q + OpmemAddrW'(i);
    assign fill_in_field[i] = (fill_index_q + 9'(i)) < {1'b0, field_words_q};
  end

  always_comb begin
    push       = '0;
    push_entry = '0;
    if (fill_step) begin
      for (int unsigned i = 0; i < NumBanks; i++) begin
        if (fill_in_field[i]) begin
          push[fill_target[i][1:0]]       = 1'b1;
          push_entry[fill_target[i][1:0]] = '{addr: fill_target[i], data: '0};
        end
      end
    end else begin
      if (high_write) begin
        push[s1_addr_q[1:0]]       = 1'b1;
        push_entry[s1_addr_q[1:0]] = '{addr: s1_addr_q, data: s1_high_q};
      end
      if (low_write) begin
        push[low_addr[1:0]]       = 1'b1;
        push_entry[low_addr[1:0]] = '{addr: low_addr, data: s1_low_q};
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    logic discard;

    pri_fifo #(
        .Width($bits(bank_entry_t)),
        .Depth(BankQueueDepth)
    ) u_queue (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(1'b0),
        .push_i (push[bank]),
        .data_i (push_entry[bank]),
        .pop_i  (pop[bank]),
        .data_o (head[bank]),
        .empty_o(empty[bank]),
        .full_o (full[bank]),
        .count_o(count[bank])
    );

    // Words of a cancelled window leave the queue without a write
    assign discard                   = !empty[bank] && cancel_i[head[bank].addr[OpmemAddrW-1]];
    assign opmem_req_o[bank].valid   = !empty[bank] && !discard;
    assign opmem_req_o[bank].write   = 1'b1;
    assign opmem_req_o[bank].addr    = head[bank].addr;
    assign opmem_req_o[bank].wdata   = head[bank].data;
    assign opmem_req_o[bank].wparity = 1'b0;
    assign pop[bank]                 = discard || (opmem_req_o[bank].valid && opmem_gnt_i[bank]);

    `PRI_ASSERT(bank_lane_match, opmem_req_o[bank].valid |-> head[bank].addr[1:0] == 2'(bank))
    `PRI_ASSERT(bank_push_room, push[bank] |-> !full[bank])
  end

  // A beat puts at most one word into each bank, so every queue needs room
  // for the two beats in flight and the new one
  always_comb begin
    space_o = (phase_q == UP_DATA);
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      if (count[bank] > QueueCountW'(BankQueueDepth - 3)) space_o = 1'b0;
    end
  end

  assign idle_o = (phase_q == UP_DATA || phase_q == UP_IDLE) && !s0_valid_q && !s1_valid_q
                  && (&empty);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(beat_only_in_data, beat_valid_i |-> phase_q == UP_DATA)
  `PRI_ASSERT(no_start_while_busy, start_i |-> idle_o)

endmodule
