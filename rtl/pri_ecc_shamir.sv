// =============================================================================
// pri_ecc_shamir.sv : double-scalar digit merge and table addresses
// =============================================================================

module pri_ecc_shamir
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  logic                             clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             start_i,
    input  job_t                             job_i,
    input  logic                             halt_i,
    input  logic                             cmd_valid_i,
    output logic                             cmd_ready_o,
    input  verify_cmd_t                      cmd_i,
    output verify_flags_t                    flags_o,
    output opmem_addr_t                      entry_o,
    output logic                             idle_o,
    output logic                             scan_valid_o,
    input  logic                             scan_ready_i,
    output scan_req_t                        scan_req_o,
    input  logic                             token_valid_i,
    output logic                             token_ready_o,
    input  scan_token_t                      token_i,
    output logic          [ShamirStateW-1:0] state_q_o,
    output logic          [ShamirStateW-1:0] state_d_o
);

  `include "pri_assert.svh"

  // ===========================================================================
  // Local types
  // ===========================================================================

  // u1 of P-521 at width 2 has at most 261 windows and one tail token
  localparam int unsigned TokenDepth = 264;
  localparam int unsigned TokenAddrW = $clog2(TokenDepth);
  localparam int unsigned EntryW = 5;
  localparam int unsigned FirstTableReg = 32;
  localparam int unsigned TableEndWord = 992;

  typedef logic [BitIndexW-1:0] position_t;
  typedef logic [EntryW-1:0] entry_index_t;
  typedef logic [TokenAddrW-1:0] token_addr_t;
  typedef logic [WindowAddrW-1:0] offset_t;

  typedef enum logic [2:0] {
    SH_IDLE  = 3'd0,
    SH_COUNT = 3'd1,  // u2 once, for the sum of its shifts
    SH_FILL  = 3'd2,  // u1 into the token buffer
    SH_LIVE  = 3'd3,  // u2 again, consumed by the loop
    SH_END   = 3'd4
  } shamir_state_e;

  typedef struct packed {
    position_t    shift;
    entry_index_t entry;
    logic         negative;
    logic         nonzero;
  } stored_token_t;

  typedef struct packed {
    logic         valid;
    logic         last;
    logic         nonzero;
    logic         negative;
    entry_index_t entry;
  } stream_t;

  typedef struct packed {
    logic         add;
    logic         negative;
    entry_index_t entry;
  } step_digit_t;

  // ===========================================================================
  // Width and table layout
  // ===========================================================================

  // Largest odd window value M(w), and the entries (M(w) + 1) / 2 per point
  function automatic entry_index_t table_entries(logic [2:0] width);
    unique case (width)
      3'd3:    return entry_index_t'(3);
      3'd4:    return entry_index_t'(5);
      3'd5:    return entry_index_t'(11);
      3'd6:    return entry_index_t'(21);
      default: return entry_index_t'(1);
    endcase
  endfunction

  // Job width clamped to 2..6 and to the widest pair of tables below word 992
  function automatic logic [2:0] verify_width(logic [2:0] width, word_count_t words);
    logic [2:0] limit;
    logic [2:0] clamped;
    limit = 3'(WidthMin);
    for (int unsigned candidate = WidthMin; candidate <= WidthMax; candidate++) begin
      if ((FirstTableReg + 6 * int'(table_entries(
              3'(candidate)
          ))) * int'(pad4(
              words
          )) <= TableEndWord) begin
        limit = 3'(candidate);
      end
    end
    clamped = width;
    if (clamped < 3'(WidthMin)) clamped = 3'(WidthMin);
    if (clamped > limit) clamped = limit;
    return clamped;
  endfunction

  logic         [2:0] width_q;
  entry_index_t       entries_q;
  offset_t            stride_q;
  offset_t            g_base_q;
  offset_t            q_base_q;
  logic               window_q;
  size_bits_t         bits_q;
  logic               based_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      width_q   <= 3'(WidthMin);
      entries_q <= entry_index_t'(1);
      stride_q  <= '0;
      g_base_q  <= '0;
      window_q  <= 1'b0;
      bits_q    <= '0;
    end else if (start_i) begin
      width_q   <= verify_width(job_i.width, job_i.words);
      entries_q <= table_entries(verify_width(job_i.width, job_i.words));
      stride_q  <= offset_t'(3 * pad4(job_i.words));
      g_base_q  <= offset_t'(FirstTableReg * pad4(job_i.words));
      window_q  <= job_i.window;
      bits_q    <= size_bits_t'(curve_n_bits(job_i.curve));
    end
  end

  // The Q table starts after the G table. Its base is formed in the cycle
  // after the start from the registered width and stride, to keep the width
  // clamp off the path from the job inputs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      based_q  <= 1'b0;
      q_base_q <= '0;
    end else begin
      based_q <= start_i;
      if (based_q) begin
        q_base_q <= g_base_q + offset_t'(entries_q) * stride_q;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  shamir_state_e state_q;
  shamir_state_e state_d;
  logic          request_q;
  logic          request_d;
  opmem_addr_t   u1_addr_q;
  opmem_addr_t   u2_addr_q;
  logic          first_q;
  logic          first_d;
  position_t     top_u1_q;
  position_t     top_u1_d;
  position_t     top_u2_q;
  position_t     top_u2_d;
  token_addr_t   count_q;
  token_addr_t   count_d;

  // Loop position and the next digit of each scalar
  position_t     position_q;
  position_t     position_d;
  logic          finished_q;
  logic          finished_d;
  stream_t       u1_next_q;
  stream_t       u1_next_d;
  stream_t       u2_next_q;
  stream_t       u2_next_d;
  position_t     u1_pos_q;
  position_t     u1_pos_d;
  position_t     u2_pos_q;
  position_t     u2_pos_d;
  logic          u1_done_q;
  logic          u1_done_d;
  logic          u2_done_q;
  logic          u2_done_d;
  logic          u2_first_q;
  logic          u2_first_d;
  token_addr_t   read_addr_q;
  token_addr_t   read_addr_d;
  logic          read_wait_q;
  logic          read_wait_d;
  logic          read_last_q;
  logic          read_first_q;

  // Current step and table selection
  step_digit_t   step_g_q;
  step_digit_t   step_q_q;
  logic          step_last_q;
  entry_index_t  build_q;
  logic          build_full_q;
  entry_index_t  start_entries;

  assign start_entries = table_entries(verify_width(job_i.width, job_i.words));
  offset_t       build_offset_q;
  offset_t       entry_q;
  logic          negative_q;

  // ===========================================================================
  // Token buffer
  // ===========================================================================

  logic          ram_req;
  logic          ram_write;
  token_addr_t   ram_addr;
  stored_token_t ram_wdata;
  stored_token_t ram_rdata;

  pri_ram_1p #(
      .Depth(TokenDepth),
      .Width($bits(stored_token_t))
  ) u_tokens (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Scan requests and tokens
  // ===========================================================================

  logic token_take;
  logic step_take;
  logic step_ready;
  logic u1_here;
  logic u2_here;
  logic read_issue;

  assign scan_valid_o             = request_q && !halt_i;
  assign scan_req_o.addr          = (state_q == SH_FILL) ? u1_addr_q : u2_addr_q;
  assign scan_req_o.bits          = bits_q;
  assign scan_req_o.width         = width_q;
  assign scan_req_o.signed_digits = 1'b1;

  always_comb begin
    token_ready_o = 1'b0;
    unique case (state_q)
      SH_COUNT, SH_FILL: token_ready_o = !request_q;
      SH_LIVE:           token_ready_o = !request_q && !u2_next_q.valid && !u2_done_q;
      default:           token_ready_o = 1'b0;
    endcase
    if (halt_i) token_ready_o = 1'b0;
  end

  assign token_take = token_valid_i && token_ready_o;

  assign ram_wdata.shift = position_t'(token_i.shift);
  assign ram_wdata.entry = entry_index_t'(token_i.digit >> 1);
  assign ram_wdata.negative = token_i.negative;
  assign ram_wdata.nonzero = (token_i.digit != '0);

  assign read_issue = (state_q == SH_LIVE) && !u1_next_q.valid && !u1_done_q && !read_wait_q &&
      (read_addr_q != count_q) && !halt_i;
  assign ram_write = (state_q == SH_FILL) && token_take;
  assign ram_req = ram_write || read_issue;
  assign ram_addr = ram_write ? count_q : read_addr_q;

  // ===========================================================================
  // Steps
  // ===========================================================================

  assign u1_here = u1_next_q.valid && (u1_pos_q == position_q);
  assign u2_here = u2_next_q.valid && (u2_pos_q == position_q);
  assign step_ready = (state_q == SH_LIVE) && !finished_q && (u1_next_q.valid || u1_done_q) &&
      (u2_next_q.valid || u2_done_q);

  always_comb begin
    cmd_ready_o = 1'b0;
    unique case (cmd_i.func)
      VF_SCAN: cmd_ready_o = (state_q == SH_IDLE);
      VF_STEP: cmd_ready_o = step_ready;
      default: cmd_ready_o = 1'b1;
    endcase
    if (halt_i) cmd_ready_o = 1'b0;
  end

  assign step_take = cmd_valid_i && cmd_ready_o && (cmd_i.func == VF_STEP);

  // ===========================================================================
  // Control
  // ===========================================================================

  always_comb begin
    state_d     = state_q;
    request_d   = request_q && !scan_ready_i;
    first_d     = first_q;
    top_u1_d    = top_u1_q;
    top_u2_d    = top_u2_q;
    count_d     = count_q;
    position_d  = position_q;
    finished_d  = finished_q;
    u1_next_d   = u1_next_q;
    u2_next_d   = u2_next_q;
    u1_pos_d    = u1_pos_q;
    u2_pos_d    = u2_pos_q;
    u1_done_d   = u1_done_q;
    u2_done_d   = u2_done_q;
    u2_first_d  = u2_first_q;
    read_addr_d = read_addr_q;
    read_wait_d = read_wait_q;

    unique case (state_q)
      SH_IDLE: begin
        if (cmd_valid_i && cmd_ready_o && (cmd_i.func == VF_SCAN)) begin
          state_d    = SH_COUNT;
          request_d  = 1'b1;
          first_d    = 1'b1;
          top_u1_d   = '0;
          top_u2_d   = '0;
          count_d    = '0;
          finished_d = 1'b0;
        end
      end

      // The first token's shift is zero, so a scalar's top position is the
      // sum of the shifts of the tokens after it
      SH_COUNT: begin
        if (token_take) begin
          first_d = 1'b0;
          if (!first_q) top_u2_d = top_u2_q + position_t'(token_i.shift);
          if (token_i.last) begin
            state_d   = SH_FILL;
            request_d = 1'b1;
            first_d   = 1'b1;
          end
        end
      end

      SH_FILL: begin
        if (token_take) begin
          first_d = 1'b0;
          count_d = count_q + token_addr_t'(1);
          if (!first_q) top_u1_d = top_u1_q + position_t'(token_i.shift);
          if (token_i.last) begin
            state_d     = SH_LIVE;
            request_d   = 1'b1;
            position_d  = (top_u1_d > top_u2_q) ? top_u1_d : top_u2_q;
            u1_next_d   = '0;
            u2_next_d   = '0;
            u1_done_d   = 1'b0;
            u2_done_d   = 1'b0;
            u2_first_d  = 1'b1;
            read_addr_d = '0;
          end
        end
      end

      SH_LIVE: begin
        // u1 from the buffer
        if (read_issue) begin
          read_addr_d = read_addr_q + token_addr_t'(1);
          read_wait_d = 1'b1;
        end
        if (read_wait_q) begin
          read_wait_d        = 1'b0;
          u1_next_d.valid    = 1'b1;
          u1_next_d.last     = read_last_q;
          u1_next_d.nonzero  = ram_rdata.nonzero;
          u1_next_d.negative = ram_rdata.negative;
          u1_next_d.entry    = ram_rdata.entry;
          u1_pos_d           = read_first_q ? top_u1_q : u1_pos_q - ram_rdata.shift;
        end

        // u2 from the scan
        if (token_take) begin
          u2_first_d         = 1'b0;
          u2_next_d.valid    = 1'b1;
          u2_next_d.last     = token_i.last;
          u2_next_d.nonzero  = (token_i.digit != '0);
          u2_next_d.negative = token_i.negative;
          u2_next_d.entry    = entry_index_t'(token_i.digit >> 1);
          u2_pos_d           = u2_first_q ? top_u2_q : u2_pos_q - position_t'(token_i.shift);
        end

        if (step_take) begin
          if (u1_here) begin
            u1_next_d.valid = 1'b0;
            u1_done_d       = u1_next_q.last;
          end
          if (u2_here) begin
            u2_next_d.valid = 1'b0;
            u2_done_d       = u2_next_q.last;
          end
          if (position_q == '0) begin
            finished_d = 1'b1;
            state_d    = SH_END;
          end else begin
            position_d = position_q - position_t'(1);
          end
        end
      end

      SH_END: begin
        state_d = SH_IDLE;
      end

      default: state_d = SH_IDLE;
    endcase

    if (halt_i || start_i) begin
      state_d     = SH_IDLE;
      request_d   = 1'b0;
      finished_d  = 1'b0;
      u1_next_d   = '0;
      u2_next_d   = '0;
      u1_done_d   = 1'b0;
      u2_done_d   = 1'b0;
      read_wait_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SH_IDLE;
      request_q    <= 1'b0;
      first_q      <= 1'b0;
      top_u1_q     <= '0;
      top_u2_q     <= '0;
      count_q      <= '0;
      position_q   <= '0;
      finished_q   <= 1'b0;
      u1_next_q    <= '0;
      u2_next_q    <= '0;
      u1_pos_q     <= '0;
      u2_pos_q     <= '0;
      u1_done_q    <= 1'b0;
      u2_done_q    <= 1'b0;
      u2_first_q   <= 1'b0;
      read_addr_q  <= '0;
      read_wait_q  <= 1'b0;
      read_last_q  <= 1'b0;
      read_first_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      request_q   <= request_d;
      first_q     <= first_d;
      top_u1_q    <= top_u1_d;
      top_u2_q    <= top_u2_d;
      count_q     <= count_d;
      position_q  <= position_d;
      finished_q  <= finished_d;
      u1_next_q   <= u1_next_d;
      u2_next_q   <= u2_next_d;
      u1_pos_q    <= u1_pos_d;
      u2_pos_q    <= u2_pos_d;
      u1_done_q   <= u1_done_d;
      u2_done_q   <= u2_done_d;
      u2_first_q  <= u2_first_d;
      read_addr_q <= read_addr_d;
      read_wait_q <= read_wait_d;
      if (read_issue) begin
        read_last_q  <= (read_addr_q == count_q - token_addr_t'(1));
        read_first_q <= (read_addr_q == '0);
      end
    end
  end

  // ===========================================================================
  // Step digits and table entries
  // ===========================================================================

  logic         cmd_take;
  logic         table_g;
  entry_index_t step_entry;
  offset_t      step_offset;

  assign cmd_take    = cmd_valid_i && cmd_ready_o;
  assign table_g     = (cmd_i.func == VF_TABLE_G);
  assign step_entry  = table_g ? step_g_q.entry : step_q_q.entry;
  assign step_offset = offset_t'(step_entry) * stride_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_g_q       <= '0;
      step_q_q       <= '0;
      step_last_q    <= 1'b0;
      build_q        <= '0;
      build_full_q   <= 1'b1;
      build_offset_q <= '0;
      entry_q        <= '0;
      negative_q     <= 1'b0;
    end else if (start_i) begin
      step_g_q       <= '0;
      step_q_q       <= '0;
      step_last_q    <= 1'b0;
      build_q        <= '0;
      build_full_q   <= (start_entries == entry_index_t'(1));
      build_offset_q <= '0;
      negative_q     <= 1'b0;
    end else if (cmd_take) begin
      unique case (cmd_i.func)
        VF_STEP: begin
          step_g_q.add      <= u1_here && u1_next_q.nonzero;
          step_g_q.negative <= u1_next_q.negative;
          step_g_q.entry    <= u1_next_q.entry;
          step_q_q.add      <= u2_here && u2_next_q.nonzero;
          step_q_q.negative <= u2_next_q.negative;
          step_q_q.entry    <= u2_next_q.entry;
          step_last_q       <= (position_q == '0);
        end
        VF_TABLE_G, VF_TABLE_Q: begin
          entry_q    <= (table_g ? g_base_q : q_base_q) + step_offset;
          negative_q <= table_g ? step_g_q.negative : step_q_q.negative;
        end
        VF_BUILD_G: begin
          entry_q    <= g_base_q + build_offset_q;
          negative_q <= 1'b0;
        end
        VF_BUILD_Q: begin
          entry_q    <= q_base_q + build_offset_q;
          negative_q <= 1'b0;
        end
        VF_FIRST: begin
          build_q        <= '0;
          build_full_q   <= (entries_q == entry_index_t'(1));
          build_offset_q <= '0;
        end
        VF_NEXT: begin
          build_q        <= build_q + entry_index_t'(1);
          build_full_q   <= (build_q + entry_index_t'(2) == entries_q);
          build_offset_q <= build_offset_q + stride_q;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      u1_addr_q <= '0;
      u2_addr_q <= '0;
    end else if (cmd_take && (cmd_i.func == VF_SCAN)) begin
      u1_addr_q <= cmd_i.u1;
      u2_addr_q <= cmd_i.u2;
    end
  end

  assign entry_o          = {window_q, entry_q};
  assign flags_o.add_g    = step_g_q.add;
  assign flags_o.add_q    = step_q_q.add;
  assign flags_o.negative = negative_q;
  assign flags_o.last     = step_last_q;
  // The full flag is registered, which keeps the compare off the fetch path
  assign flags_o.full     = build_full_q;
  assign idle_o           = (state_q == SH_IDLE) && !request_q;

  logic unused_job;
  assign unused_job = ^{job_i.ring, job_i.index, job_i.tag, job_i.opcode, job_i.slot,
                        job_i.size_bits, job_i.in0_bits, job_i.in1_bits, job_i.in2_bits};

  assign state_q_o = {state_q, request_q, position_q, u1_done_q, u2_done_q, count_q};
  assign state_d_o = {state_d, request_d, position_d, u1_done_d, u2_done_d, count_d};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(scan_request, scan_valid_o, scan_ready_i, scan_req_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT(buffer_room, ram_write |-> (count_q < token_addr_t'(TokenDepth)))
  `PRI_ASSERT(u1_not_passed, (state_q == SH_LIVE) && u1_next_q.valid |-> u1_pos_q <= position_q)
  `PRI_ASSERT(u2_not_passed, (state_q == SH_LIVE) && u2_next_q.valid |-> u2_pos_q <= position_q)
  `PRI_ASSERT(
      streams_end_together,
      step_take && (position_q == '0) |-> (u1_here || u1_done_q) && (u2_here || u2_done_q) && (!u1_here || u1_next_q.last) && (!u2_here || u2_next_q.last))
  `PRI_ASSERT(no_token_when_idle, token_valid_i && !halt_i |-> (state_q != SH_IDLE))
  `PRI_ASSERT(entry_below_random, int'(entry_q) + int'(stride_q) <= int'(TableEndWord))
  `PRI_ASSERT(build_in_table, cmd_take && (cmd_i.func == VF_NEXT) |-> build_q < entries_q)
  `PRI_ASSERT(build_full_flag, build_full_q == (build_q == entries_q - entry_index_t'(1)))

endmodule
