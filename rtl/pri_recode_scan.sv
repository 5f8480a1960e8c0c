// =============================================================================
// pri_recode_scan.sv : two-pass exponent scanner, tokens most significant first
// =============================================================================

`include "pri_assert.svh"

module pri_recode_scan
  import pri_pkg::*;
  import pri_recode_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic      scan_valid_i,
    output logic      scan_ready_o,
    input  scan_req_t scan_req_i,

    output logic        token_valid_o,
    input  logic        token_ready_i,
    output scan_token_t token_o,

    output opmem_port_req_t                opmem_req_o,
    output logic            [NumBanks-1:0] opmem_claim_o,
    input  opmem_port_gnt_t                opmem_gnt_i,
    input  opmem_port_rsp_t                opmem_rsp_i,

    input  logic halt_i,
    output logic idle_o,

    // Control state for the complement copy
    output logic [ScanStateW-1:0] state_q_o,
    output logic [ScanStateW-1:0] state_d_o
);

  localparam int unsigned LastBit = WordW - 1;

  // Pass 1 walks the words upwards and keeps the partition state at every
  // word boundary. Pass 2 walks them downwards, replays one word from its
  // boundary state and then emits that word's windows from the top.
  typedef enum logic [2:0] {
    SC_IDLE    = 3'd0,
    SC_FORWARD = 3'd1,
    SC_REPLAY  = 3'd2,
    SC_EMIT    = 3'd3,
    SC_TAIL    = 3'd4,
    SC_DRAIN   = 3'd5
  } scan_state_e;

  typedef logic [DigitWordW-1:0] digit_word_t;
  typedef logic [BitIndexW-1:0] bit_index_t;
  typedef logic [RemainW-1:0] remain_t;

  // ===========================================================================
  // Registers
  // ===========================================================================

  scan_state_e                   state_q;
  scan_state_e                   state_d;

  // Request
  opmem_addr_t                   base_q;
  opmem_addr_t                   base_d;
  size_bits_t                    bits_q;
  size_bits_t                    bits_d;
  logic        [            2:0] width_q;
  logic        [            2:0] width_d;
  logic                          signed_q;
  logic                          signed_d;
  digit_word_t                   words_q;
  digit_word_t                   words_d;
  digit_word_t                   top_word_q;
  digit_word_t                   top_word_d;

  // Position and partition state
  digit_word_t                   word_q;
  digit_word_t                   word_d;
  bit_index_t                    digit_q;
  bit_index_t                    digit_d;
  remain_t                       remain_q;
  remain_t                       remain_d;
  logic                          carry_q;
  logic                          carry_d;

  // Word being scanned and the word above it
  word_t                         current_q;
  word_t                         current_d;
  logic                          current_valid_q;
  logic                          current_valid_d;
  word_t                         upper_q;
  word_t                         upper_d;
  logic                          upper_valid_q;
  logic                          upper_valid_d;

  logic        [CheckpointW-1:0] checkpoint_q       [Checkpoints];

  // Digits of the replayed word
  logic        [      WordW-1:0] nonzero_q;
  logic        [      WordW-1:0] nonzero_d;
  logic        [      WordW-1:0] negative_q;
  logic        [      WordW-1:0] negative_d;
  logic        [      WordW-1:0] start_q;
  logic        [      WordW-1:0] start_d;

  // Emission
  logic        [   WidthMax-1:0] window_plus_q;
  logic        [   WidthMax-1:0] window_plus_d;
  logic        [   WidthMax-1:0] window_minus_q;
  logic        [   WidthMax-1:0] window_minus_d;
  size_bits_t                    gap_q;
  size_bits_t                    gap_d;
  logic                          first_q;
  logic                          first_d;
  scan_token_t                   token_q;
  scan_token_t                   token_d;
  logic                          token_valid_q;
  logic                          token_valid_d;

  // Word fetch
  logic                          fetch_pending_q;
  logic                          fetch_pending_d;
  logic                          fetch_wait_q;
  logic                          fetch_wait_d;
  logic                          fetch_to_current_q;
  logic                          fetch_to_current_d;
  digit_word_t                   fetch_index_q;
  digit_word_t                   fetch_index_d;
  logic        [            1:0] fetch_lane_q;
  logic        [            1:0] fetch_lane_d;

  // ===========================================================================
  // Word fetch
  // ===========================================================================

  opmem_addr_t                   fetch_addr;
  logic        [            1:0] fetch_lane;
  logic                          fetch_claim;
  logic                          fetch_read;
  logic                          fetch_zero;
  logic                          fetch_granted;
  logic                          fetch_return;
  word_t                         top_mask;
  word_t                         fetch_data;

  logic                          launch;
  logic                          launch_to_current;
  digit_word_t                   launch_index;

  assign fetch_addr = base_q + OpmemAddrW'(fetch_index_q);
  assign fetch_lane = fetch_addr[1:0];
  assign fetch_claim = fetch_pending_q && !fetch_wait_q && (fetch_index_q < words_q) &&
      (state_q != SC_DRAIN);
  assign fetch_read = fetch_claim && !halt_i;
  assign fetch_zero = fetch_pending_q && !fetch_wait_q && (fetch_index_q >= words_q);
  assign fetch_granted = fetch_read && opmem_gnt_i[fetch_lane];
  assign fetch_return = fetch_wait_q && opmem_rsp_i[fetch_lane_q].rvalid;

  // Bits above the stated length are ignored
  assign top_mask = (bits_q[BitIndexW-1:0] == '0) ? '1 : ~({WordW{1'b1}} << bits_q[BitIndexW-1:0]);

  always_comb begin
    fetch_data = opmem_rsp_i[fetch_lane_q].rdata;
    if (fetch_index_q == (words_q - DigitWordW'(1'b1))) fetch_data = fetch_data & top_mask;
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_lane
    localparam int unsigned Lane = bank;

    assign opmem_req_o[bank].valid   = fetch_read && (fetch_lane == 2'(Lane));
    assign opmem_claim_o[bank]       = fetch_claim && (fetch_lane == 2'(Lane));
    assign opmem_req_o[bank].write   = 1'b0;
    assign opmem_req_o[bank].addr    = fetch_addr;
    assign opmem_req_o[bank].wdata   = '0;
    assign opmem_req_o[bank].wparity = 1'b0;
  end

  // ===========================================================================
  // Digit step
  // ===========================================================================

  logic    bit_now;
  logic    bit_up;
  logic    digit_nonzero;
  logic    digit_negative;
  logic    carry_step;
  logic    window_start;
  remain_t remain_step;

  assign bit_now = current_q[0];
  assign bit_up  = (digit_q == BitIndexW'(LastBit)) ? upper_q[0] : current_q[1];

  // Canonical signed digits, least significant first: an odd partial sum
  // gives +1 or -1, chosen so that the next digit is zero
  always_comb begin
    digit_nonzero  = bit_now;
    digit_negative = 1'b0;
    carry_step     = 1'b0;
    if (signed_q) begin
      digit_nonzero  = bit_now ^ carry_q;
      digit_negative = digit_nonzero && bit_up;
      carry_step     = (bit_now && carry_q) || (digit_nonzero && bit_up);
    end
  end

  // Constant-length-nonzero partition: a nonzero digit outside a window
  // opens a window of exactly width digits
  assign window_start = (remain_q == '0) && digit_nonzero;
  always_comb begin
    if (remain_q != '0) remain_step = remain_q - remain_t'(1'b1);
    else if (digit_nonzero) remain_step = remain_t'(width_q - 3'd1);
    else remain_step = '0;
  end

  // ===========================================================================
  // Window value
  // ===========================================================================

  logic                emit_nonzero;
  logic                emit_negative;
  logic                emit_start;
  logic [WidthMax-1:0] width_mask;
  logic [  WidthMax:0] window_value;
  logic [WidthMax-1:0] window_magnitude;
  logic                at_bottom;

  // The digit registers hold still while the word is emitted
  assign emit_nonzero  = nonzero_q[digit_q];
  assign emit_negative = negative_q[digit_q];
  assign emit_start    = start_q[digit_q];
  assign at_bottom     = (word_q == '0) && (digit_q == '0);
  assign width_mask    = ~({WidthMax{1'b1}} << width_q);

  always_comb begin
    logic [WidthMax-1:0] positive_digits;
    logic [WidthMax-1:0] negative_digits;
    positive_digits = {window_plus_q[WidthMax-2:0], emit_nonzero && !emit_negative} & width_mask;
    negative_digits = {window_minus_q[WidthMax-2:0], emit_nonzero && emit_negative} & width_mask;
    window_value = {1'b0, positive_digits} - {1'b0, negative_digits};
    window_magnitude = window_value[WidthMax] ? WidthMax'(-window_value) :
        window_value[WidthMax-1:0];
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  logic                          blocked;
  logic                          hold;
  logic                          accept;
  logic        [CheckpointW-1:0] restore;
  logic        [  BitIndexW-1:0] restore_index;
  logic        [  SizeBitsW-1:0] last_index;
  logic        [            2:0] request_width;
  digit_word_t                   request_words;
  digit_word_t                   request_top_word;

  // An emit in this cycle needs the token slot. The token port only picks
  // between the held state and the fully formed next state, to keep it late.
  assign blocked = token_valid_q && (((state_q == SC_EMIT) && emit_start) || (state_q == SC_TAIL));
  assign hold = blocked && !token_ready_i;
  assign scan_ready_o = (state_q == SC_IDLE) && !token_valid_q && !halt_i;
  assign accept = scan_valid_i && scan_ready_o;
  assign last_index = scan_req_i.bits - size_bits_t'(1'b1) + size_bits_t'(scan_req_i.signed_digits);
  assign restore_index = BitIndexW'(word_q - DigitWordW'(2'd2));

  // Request decode
  always_comb begin
    request_width = scan_req_i.width;
    if (scan_req_i.width < 3'(WidthMin)) request_width = 3'(WidthMin);
    if (scan_req_i.width > 3'(WidthMax)) request_width = 3'(WidthMax);
  end

  assign request_words = DigitWordW'(scan_req_i.bits >> BitIndexW) +
      DigitWordW'(|scan_req_i.bits[BitIndexW-1:0]);
  assign request_top_word = DigitWordW'(last_index >> BitIndexW);

  // Entry state of the word below the one being emitted
  assign restore = (word_q <= DigitWordW'(1'b1)) ? '0 : checkpoint_q[restore_index];

  always_comb begin
    state_d           = state_q;
    base_d            = base_q;
    bits_d            = bits_q;
    width_d           = width_q;
    signed_d          = signed_q;
    words_d           = words_q;
    top_word_d        = top_word_q;
    word_d            = word_q;
    digit_d           = digit_q;
    remain_d          = remain_q;
    carry_d           = carry_q;
    current_d         = current_q;
    current_valid_d   = current_valid_q;
    upper_d           = upper_q;
    upper_valid_d     = upper_valid_q;
    nonzero_d         = nonzero_q;
    negative_d        = negative_q;
    start_d           = start_q;
    window_plus_d     = window_plus_q;
    window_minus_d    = window_minus_q;
    gap_d             = gap_q;
    first_d           = first_q;
    token_d           = token_q;
    token_valid_d     = token_valid_q && !token_ready_i;
    launch            = 1'b0;
    launch_to_current = 1'b0;
    launch_index      = '0;

    case (state_q)
      // The word above is cleared in every idle cycle rather than on the
      // accept, which keeps the halt input off its enables
      SC_IDLE: begin
        upper_d = '0;
        if (accept) begin
          base_d            = scan_req_i.addr;
          bits_d            = scan_req_i.bits;
          signed_d          = scan_req_i.signed_digits;
          width_d           = request_width;
          words_d           = request_words;
          top_word_d        = request_top_word;
          word_d            = '0;
          digit_d           = '0;
          remain_d          = '0;
          carry_d           = 1'b0;
          current_valid_d   = 1'b0;
          upper_valid_d     = (request_top_word == '0);
          window_plus_d     = '0;
          window_minus_d    = '0;
          gap_d             = '0;
          first_d           = 1'b1;
          state_d           = (request_top_word == '0) ? SC_REPLAY : SC_FORWARD;
          launch            = 1'b1;
          launch_to_current = 1'b1;
        end
      end

      // Pass 1: partition state at each word boundary
      SC_FORWARD: begin
        if (current_valid_q && !upper_valid_q && !fetch_pending_q) begin
          launch       = 1'b1;
          launch_index = word_q + DigitWordW'(1'b1);
        end
        if (current_valid_q && ((digit_q != BitIndexW'(LastBit)) || upper_valid_q)) begin
          current_d = {current_q[0], current_q[WordW-1:1]};
          remain_d  = remain_step;
          carry_d   = carry_step;
          digit_d   = digit_q + BitIndexW'(1'b1);
          if (digit_q == BitIndexW'(LastBit)) begin
            word_d        = word_q + DigitWordW'(1'b1);
            current_d     = upper_q;
            upper_valid_d = 1'b0;
            if (word_d == top_word_q) begin
              state_d       = SC_REPLAY;
              upper_d       = '0;
              upper_valid_d = 1'b1;
            end
          end
        end
      end

      // Pass 2: digits and window starts of one word
      SC_REPLAY: begin
        if (current_valid_q && upper_valid_q) begin
          current_d  = {current_q[0], current_q[WordW-1:1]};
          remain_d   = remain_step;
          carry_d    = carry_step;
          digit_d    = digit_q + BitIndexW'(1'b1);
          nonzero_d  = {digit_nonzero, nonzero_q[WordW-1:1]};
          negative_d = {digit_negative, negative_q[WordW-1:1]};
          start_d    = {window_start, start_q[WordW-1:1]};
          if (digit_q == BitIndexW'(LastBit)) begin
            state_d         = SC_EMIT;
            digit_d         = BitIndexW'(LastBit);
            upper_d         = current_d;
            current_valid_d = 1'b0;
            if (word_q != '0) begin
              launch            = 1'b1;
              launch_to_current = 1'b1;
              launch_index      = word_q - DigitWordW'(1'b1);
            end
          end
        end
      end

      // Pass 2: windows of the word, top digit first
      SC_EMIT: begin
        window_plus_d  = {window_plus_q[WidthMax-2:0], emit_nonzero && !emit_negative};
        window_minus_d = {window_minus_q[WidthMax-2:0], emit_nonzero && emit_negative};
        gap_d          = gap_q + size_bits_t'(1'b1);
        digit_d        = digit_q - BitIndexW'(1'b1);
        if (emit_start) begin
          token_valid_d    = 1'b1;
          token_d.shift    = first_q ? '0 : gap_q + size_bits_t'(1'b1);
          token_d.digit    = window_magnitude;
          token_d.negative = window_value[WidthMax];
          token_d.last     = at_bottom;
          gap_d            = '0;
          first_d          = 1'b0;
        end
        if (digit_q == '0) begin
          if (word_q == '0) begin
            state_d = emit_start ? SC_IDLE : SC_TAIL;
          end else begin
            state_d  = SC_REPLAY;
            word_d   = word_q - DigitWordW'(1'b1);
            digit_d  = '0;
            remain_d = restore[CheckpointW-1:1];
            carry_d  = restore[0];
          end
        end
      end

      // Squarings below the lowest window
      SC_TAIL: begin
        token_valid_d    = 1'b1;
        token_d.shift    = gap_q;
        token_d.digit    = '0;
        token_d.negative = 1'b0;
        token_d.last     = 1'b1;
        state_d          = SC_IDLE;
      end

      // Halted: let an issued read return, then clear the datapath
      SC_DRAIN: begin
        current_d       = '0;
        upper_d         = '0;
        current_valid_d = 1'b0;
        upper_valid_d   = 1'b0;
        nonzero_d       = '0;
        negative_d      = '0;
        start_d         = '0;
        window_plus_d   = '0;
        window_minus_d  = '0;
        if (!fetch_wait_q) state_d = SC_IDLE;
      end

      default: state_d = SC_IDLE;
    endcase

    // Token slot still full
    if (hold) begin
      state_d        = state_q;
      word_d         = word_q;
      digit_d        = digit_q;
      remain_d       = remain_q;
      carry_d        = carry_q;
      window_plus_d  = window_plus_q;
      window_minus_d = window_minus_q;
      gap_d          = gap_q;
      first_d        = first_q;
      token_d        = token_q;
    end

    if (halt_i && (state_q != SC_IDLE) && (state_q != SC_DRAIN)) begin
      state_d = SC_DRAIN;
      launch  = 1'b0;
    end
    if (halt_i) token_valid_d = 1'b0;

    // Fetched word into its register
    if ((state_q != SC_DRAIN) && (fetch_return || fetch_zero)) begin
      if (fetch_to_current_q) begin
        current_d       = fetch_return ? fetch_data : '0;
        current_valid_d = 1'b1;
      end else begin
        upper_d       = fetch_return ? fetch_data : '0;
        upper_valid_d = 1'b1;
      end
    end
  end

  // Fetch sequencing
  always_comb begin
    fetch_pending_d    = fetch_pending_q;
    fetch_wait_d       = fetch_wait_q;
    fetch_to_current_d = fetch_to_current_q;
    fetch_index_d      = fetch_index_q;
    fetch_lane_d       = fetch_lane_q;
    if (fetch_return) begin
      fetch_pending_d = 1'b0;
      fetch_wait_d    = 1'b0;
    end else if (fetch_zero) begin
      fetch_pending_d = 1'b0;
    end else if (fetch_granted) begin
      fetch_wait_d = 1'b1;
      fetch_lane_d = fetch_lane;
    end
    if (halt_i && !fetch_wait_d) fetch_pending_d = 1'b0;
    if (launch) begin
      fetch_pending_d    = 1'b1;
      fetch_to_current_d = launch_to_current;
      fetch_index_d      = launch_index;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= SC_IDLE;
      base_q             <= '0;
      bits_q             <= '0;
      width_q            <= 3'(WidthMin);
      signed_q           <= 1'b0;
      words_q            <= '0;
      top_word_q         <= '0;
      word_q             <= '0;
      digit_q            <= '0;
      remain_q           <= '0;
      carry_q            <= 1'b0;
      current_valid_q    <= 1'b0;
      upper_valid_q      <= 1'b0;
      gap_q              <= '0;
      first_q            <= 1'b0;
      token_valid_q      <= 1'b0;
      fetch_pending_q    <= 1'b0;
      fetch_wait_q       <= 1'b0;
      fetch_to_current_q <= 1'b0;
      fetch_index_q      <= '0;
      fetch_lane_q       <= '0;
    end else begin
      state_q            <= state_d;
      base_q             <= base_d;
      bits_q             <= bits_d;
      width_q            <= width_d;
      signed_q           <= signed_d;
      words_q            <= words_d;
      top_word_q         <= top_word_d;
      word_q             <= word_d;
      digit_q            <= digit_d;
      remain_q           <= remain_d;
      carry_q            <= carry_d;
      current_valid_q    <= current_valid_d;
      upper_valid_q      <= upper_valid_d;
      gap_q              <= gap_d;
      first_q            <= first_d;
      token_valid_q      <= token_valid_d;
      fetch_pending_q    <= fetch_pending_d;
      fetch_wait_q       <= fetch_wait_d;
      fetch_to_current_q <= fetch_to_current_d;
      fetch_index_q      <= fetch_index_d;
      fetch_lane_q       <= fetch_lane_d;
    end
  end

  always_ff @(posedge clk_i) begin
    current_q      <= current_d;
    upper_q        <= upper_d;
    nonzero_q      <= nonzero_d;
    negative_q     <= negative_d;
    start_q        <= start_d;
    window_plus_q  <= window_plus_d;
    window_minus_q <= window_minus_d;
    token_q        <= token_d;
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == SC_FORWARD) && current_valid_q && upper_valid_q &&
        (digit_q == BitIndexW'(LastBit))) begin
      checkpoint_q[word_q[5:0]] <= {remain_step, carry_step};
    end
  end

  assign token_valid_o = token_valid_q;
  assign token_o       = token_q;
  assign idle_o        = (state_q == SC_IDLE) && !token_valid_q;
  assign state_q_o     = {state_q, word_q, digit_q, remain_q, carry_q};
  assign state_d_o     = {state_d, word_d, digit_d, remain_d, carry_d};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(scan_request, scan_valid_i, scan_ready_o, scan_req_i)
  // Halt withdraws a waiting token, so the token handshake is checked outside halt
  `PRI_ASSERT(token_out_hold, token_valid_o && !token_ready_i && !halt_i |=> token_valid_o)
  `PRI_ASSERT(token_out_stable, token_valid_o && !token_ready_i && !halt_i |=> $stable(token_o))
  `PRI_ASSERT(scan_bits_nonzero, accept |-> (scan_req_i.bits != '0))
  `PRI_ASSERT(scan_bits_in_range, accept |-> (scan_req_i.bits <= size_bits_t'(MaxWords * WordW)))
  `PRI_ASSERT(token_digit_odd, token_valid_o && (token_o.digit != '0) |-> token_o.digit[0])
  `PRI_ASSERT(token_digit_zero_only_last, token_valid_o && (token_o.digit == '0) |-> token_o.last)
  `PRI_ASSERT(fetch_one_outstanding, fetch_granted |-> !fetch_wait_q)
  `PRI_ASSERT(fetch_lane_matches_bank,
              fetch_read |-> (opmem_req_o[fetch_lane].addr[1:0] == fetch_lane))
  `PRI_ASSERT(checkpoint_index_in_range,
              (state_q == SC_FORWARD) |-> (word_q < DigitWordW'(Checkpoints)))

endmodule
