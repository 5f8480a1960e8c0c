// =============================================================================
// pri_mont_half_seq.sv : block sequencer of one context
// =============================================================================

`include "pri_assert.svh"

module pri_mont_half_seq
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW      = 64,
    parameter  int unsigned BlockDigits = 4,
    parameter  int unsigned Lanes       = 8,
    parameter  int unsigned MaxDigits   = 64,
    parameter  bit          ContextId   = 1'b0,
    localparam int unsigned Groups      = Lanes / BlockDigits,
    localparam int unsigned Entries     = MaxDigits / Groups,
    localparam int unsigned EntryW      = $clog2(Entries),
    localparam int unsigned IndexW      = $clog2(MaxDigits),
    localparam int unsigned WordsW      = $clog2(MaxDigits + 1),
    localparam int unsigned BlockW      = DigitW * BlockDigits,
    localparam int unsigned Ports       = 4
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      wipe_i,
    // operation
    input  logic                      start_i,
    input  core_op_e                  start_op_i,
    input  logic         [WordsW-1:0] start_words_i,
    // operand words written to this context
    input  logic                      load_valid_i  [      Ports],
    input  operand_sel_e              load_operand_i,
    input  logic         [IndexW-1:0] load_index_i  [      Ports],
    input  logic         [DigitW-1:0] load_data_i   [      Ports],
    // issue
    output logic                      request_o,
    output logic                      lock_o,
    output logic                      late_o,
    output issue_tag_t                tag_o,
    output logic         [DigitW-1:0] digits_o      [BlockDigits],
    output logic         [BlockW-1:0] factor_x_o,
    output logic         [BlockW-1:0] factor_y_o,
    output logic         [DigitW-1:0] m_digits_o    [BlockDigits],
    output logic         [       6:0] cycle_o,
    output logic         [       6:0] ahead_cycle_o,
    output logic                      ahead_o,
    input  logic                      grant_i,
    // digits of B, read one cycle after the entry
    output logic         [EntryW-1:0] b_entry_o,
    input  logic         [DigitW-1:0] b_data_i      [     Groups],
    // results for this context
    input  logic                      low_valid_i,
    input  logic                      low_soon_i,
    input  logic         [BlockW-1:0] low_i,
    input  logic                      block_valid_i,
    input  logic                      block_soon_i,
    input  logic         [BlockW-1:0] block_i,
    input  logic                      short_valid_i,
    input  logic         [DigitW-1:0] short_i,
    input  logic                      final_valid_i,
    input  logic                      out_done_i,
    // status
    output logic         [WordsW-1:0] words_o,
    output logic                      final_o,
    output logic                      busy_o,
    output logic                      done_o,
    output logic         [       3:0] state_o,
    output logic         [       3:0] state_n_o
);

  localparam int unsigned K = BlockDigits;
  localparam int unsigned Products = K * (K + 1) / 2;
  localparam bit TwoQ = Products > Lanes;
  localparam int unsigned CycleW = 7;
  localparam int unsigned BlockIdxW = $clog2(MaxDigits / K + 1);
  localparam int unsigned ByteW = 8;
  // Wide digits start Newton from a 16-bit inverse
  localparam int unsigned SeedW = (DigitW >= 16) ? 16 : ByteW;

  function automatic int unsigned newton_steps();
    int unsigned bits;
    int unsigned steps;
    bits  = SeedW;
    steps = 0;
    while (bits < BlockW) begin
      bits  = bits * 2;
      steps = steps + 1;
    end
    return steps;
  endfunction

  // Steps whose target precision fits one digit use lane 0 alone
  function automatic int unsigned short_steps();
    int unsigned bits;
    int unsigned steps;
    bits  = 2 * SeedW;
    steps = 0;
    while (bits <= DigitW) begin
      bits  = bits * 2;
      steps = steps + 1;
    end
    return (steps > newton_steps()) ? newton_steps() : steps;
  endfunction

  localparam int unsigned NewtonSteps = newton_steps();
  localparam int unsigned ShortSteps = short_steps();
  localparam int unsigned IterW = $clog2(NewtonSteps + 2);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  half_state_e state_q, state_d;
  (* keep *)logic [          3:0] state_n_q;

  logic [   WordsW-1:0] words_q;
  logic [BlockIdxW-1:0] block_q;
  logic [   CycleW-1:0] cycle_q;
  logic [   CycleW-1:0] pass_cycles;
  logic                 last_block;
  logic [          2:0] last_shift;
  logic [   CycleW-1:0] operand_cycles;
  logic [   CycleW-1:0] issue_cycles;
  logic                 tail_apart;

  // A pass issues its operand cycles only, and the accumulator retires its
  // top columns on its own tail adders, except in the M*N pass of the last
  // block, whose columns feed the final subtraction in order.
  // The counts of a size are registered at the start, to keep their adds off
  // the request and issue paths
  logic [   CycleW-1:0] pass_cycles_q;
  logic [   CycleW-1:0] operand_cycles_q;
  logic [BlockIdxW-1:0] last_index_q;
  logic [          2:0] last_shift_q;

  function automatic logic [BlockIdxW-1:0] blocks_of(logic [WordsW-1:0] size);
    return BlockIdxW'((32'(size) + K - 1) / K);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_cycles_q    <= '0;
      operand_cycles_q <= '0;
      last_index_q     <= '0;
      last_shift_q     <= '0;
    end else if (wipe_i) begin
      pass_cycles_q    <= '0;
      operand_cycles_q <= '0;
      last_index_q     <= '0;
      last_shift_q     <= '0;
    end else if (state_q == HS_IDLE && start_i) begin
      pass_cycles_q    <= CycleW'((32'(start_words_i) + K + Groups) / Groups);
      operand_cycles_q <= CycleW'((32'(start_words_i) + Groups - 1) / Groups);
      last_index_q     <= blocks_of(start_words_i) - 1'b1;
      last_shift_q     <= 3'(32'(start_words_i) - K * (32'(blocks_of(start_words_i)) - 1));
    end
  end

  always_comb begin
    pass_cycles    = pass_cycles_q;
    operand_cycles = operand_cycles_q;
    last_block     = (block_q == last_index_q);
    last_shift     = last_shift_q;
    tail_apart     = (state_q == HS_A) || !last_block;
    issue_cycles   = tail_apart ? operand_cycles : pass_cycles;
  end

  // ===========================================================================
  // Operand arrival, B digits and seed
  // ===========================================================================

  logic              a_ready;
  logic              ahead_a_ready;
  logic              n_all_ready;
  logic [BlockW-1:0] modulus_low;
  logic [DigitW-1:0] b_digits      [K];
  logic              b_ready;
  logic              b_start;
  logic              seed_done;
  logic [BlockW-1:0] seed_value;
  logic [CycleW-1:0] ahead_q;
  logic              a_last_grant;

  pri_mont_half_arrive #(
      .DigitW     (DigitW),
      .BlockDigits(K),
      .Lanes      (Lanes),
      .MaxDigits  (MaxDigits),
      .ContextId  (ContextId),
      .CycleW     (CycleW)
  ) u_arrive (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wipe_i         (wipe_i),
      .start_i        (start_i && state_q == HS_IDLE),
      .start_op_i     (start_op_i),
      .words_i        (words_q),
      .load_valid_i   (load_valid_i),
      .load_operand_i (load_operand_i),
      .load_index_i   (load_index_i),
      .load_data_i    (load_data_i),
      .cycle_i        (cycle_q),
      .ahead_i        (ahead_q),
      .a_ready_o      (a_ready),
      .ahead_a_ready_o(ahead_a_ready),
      .n_all_ready_o  (n_all_ready),
      .modulus_low_o  (modulus_low),
      .b_start_i      (b_start),
      .b_first_i      (state_q == HS_IDLE),
      .block_i        (block_q),
      .b_release_i    (a_last_grant),
      .b_entry_o      (b_entry_o),
      .b_data_i       (b_data_i),
      .b_digits_o     (b_digits),
      .b_ready_o      (b_ready),
      .seed_i         (state_q == HS_SEED),
      .seed_done_o    (seed_done),
      .seed_o         (seed_value)
  );

  // The quotient of a block issues as soon as its low sum is ready, also
  // while the last cycles of its A pass still wait for their columns
  logic [1:0] early_q_q;
  logic       early_q1;
  logic       early_q2;
  logic       low_ready_q;
  logic       low_taken_q;
  logic       low_late;
  logic       a_row_grant;

  // A first Q cycle may be granted a cycle before its low sum arrives, and
  // the lanes then take the low sum as it arrives
  assign low_late = !low_ready_q && !low_valid_i;

  assign early_q2 = state_q == HS_A && early_q_q == 2'd1;
  assign early_q1 = state_q == HS_A && early_q_q == 2'd0 &&
      (low_ready_q || (low_valid_i && !low_taken_q) || low_soon_i);
  assign a_row_grant = grant_i && state_q == HS_A && !early_q1 && !early_q2;
  assign a_last_grant = a_row_grant && cycle_q == issue_cycles - 1'b1;
  assign b_start      = (state_q == HS_IDLE && start_i && start_op_i == CO_PRODUCT) ||
      (a_last_grant && !last_block);

  // ===========================================================================
  // Written columns of the last A and M*N passes
  // ===========================================================================

  logic              a_grant;
  logic              mn_grant;
  logic              ahead_ok;
  logic              ahead_grant;
  logic [CycleW-1:0] a_cycle;
  logic              pass_last_grant;
  logic              columns_ready;

  assign ahead_grant     = grant_i && ahead_ok;
  assign a_grant         = a_row_grant || ahead_grant;
  assign mn_grant        = grant_i && (state_q == HS_MN || state_q == HS_M_WAIT) && !ahead_ok;
  assign a_cycle         = ahead_ok ? ahead_q : cycle_q;
  assign pass_last_grant = (a_row_grant || mn_grant) && cycle_q == issue_cycles - 1'b1;

  pri_mont_half_written #(
      .BlockDigits(K),
      .Lanes      (Lanes),
      .CycleW     (CycleW)
  ) u_written (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wipe_i          (wipe_i),
      .mn_phase_i      (state_q == HS_MN || state_q == HS_M_WAIT),
      .mn_pass_i       (state_q == HS_MN),
      .first_block_i   (block_q == '0),
      .last_block_i    (last_block),
      .cycle_i         (cycle_q),
      .ahead_i         (ahead_q),
      .pass_cycles_i   (pass_cycles),
      .operand_cycles_i(operand_cycles),
      .b_ready_i       (b_ready),
      .ahead_a_ready_i (ahead_a_ready),
      .a_grant_i       (a_grant),
      .a_cycle_i       (a_cycle),
      .mn_grant_i      (mn_grant),
      .tail_start_i    (pass_last_grant && tail_apart),
      .ahead_ok_o      (ahead_ok),
      .columns_ready_o (columns_ready)
  );

  // ===========================================================================
  // Quotient, M and Newton registers
  // ===========================================================================

  logic [BlockW-1:0] low_q;
  logic [BlockW-1:0] m_q;
  logic              m_ready_q;
  logic [BlockW-1:0] nprime_q;
  logic [BlockW-1:0] newton_y_q;
  logic [BlockW-1:0] newton_t_q;
  logic [ IterW-1:0] iter_q;
  logic              step_q;
  logic              short_step;
  logic [BlockW-1:0] digit_mask;

  logic              next_short;

  if (ShortSteps == 0) begin : g_no_short
    assign short_step = 1'b0;
    assign next_short = 1'b0;
  end else begin : g_short
    assign short_step = (iter_q < IterW'(ShortSteps));
    assign next_short = step_q ? (32'(iter_q) + 1 < ShortSteps) : short_step;
  end

  always_comb begin
    for (int unsigned k = 0; k < K; k++) begin
      digit_mask[DigitW*k+:DigitW] = (!last_block || k < 32'(last_shift)) ? '1 : '0;
    end
  end

  // ===========================================================================
  // Newton results and the next step
  // ===========================================================================

  // Results are used in the cycle they arrive, so a step issues without a
  // cycle of its own to store them.
  logic              newton_result;
  logic [BlockW-1:0] newton_value;
  logic              newton_last;
  logic [BlockW-1:0] low_now;
  logic [BlockW-1:0] m_now;
  logic              m_available;

  always_comb begin
    newton_result = short_step ? short_valid_i : block_valid_i;
    newton_value  = block_i;
    if (short_step) begin
      newton_value             = '0;
      newton_value[DigitW-1:0] = short_i;
    end
    newton_last = step_q && iter_q == IterW'(NewtonSteps - 1);
    low_now     = low_valid_i ? low_i : low_q;
    m_now       = (m_ready_q || !block_valid_i) ? m_q : (block_i & digit_mask);
    m_available = m_ready_q || block_valid_i;
    for (int unsigned k = 0; k < K; k++) m_digits_o[k] = m_now[DigitW*k+:DigitW];
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      HS_IDLE: begin
        if (start_i) state_d = (start_op_i == CO_NPRIME) ? HS_SEED : HS_A;
      end
      HS_SEED: begin
        if (seed_done) state_d = (NewtonSteps == 0) ? HS_NP_STORE : HS_NP_MUL;
      end
      HS_NP_MUL: begin
        if (grant_i) state_d = (TwoQ && !short_step) ? HS_NP_MUL2 : HS_NP_WAIT;
      end
      HS_NP_MUL2: begin
        if (grant_i) state_d = HS_NP_WAIT;
      end
      HS_NP_WAIT: begin
        if (newton_result) begin
          if (newton_last) begin
            state_d = HS_NP_DONE;
          end else if (grant_i) begin
            state_d = (TwoQ && !next_short) ? HS_NP_MUL2 : HS_NP_WAIT;
          end else begin
            state_d = HS_NP_MUL;
          end
        end
      end
      HS_NP_STORE: state_d = HS_NP_DONE;
      HS_NP_DONE: begin
        if (n_all_ready) state_d = HS_DONE;
      end
      HS_A: begin
        if (a_last_grant) state_d = (early_q_q == 2'd2) ? HS_M_WAIT : HS_LOW;
      end
      HS_LOW: begin
        if (grant_i) state_d = TwoQ ? HS_Q2 : HS_M_WAIT;
      end
      HS_Q2: begin
        if (grant_i) state_d = HS_M_WAIT;
      end
      HS_M_WAIT: begin
        if (grant_i) state_d = HS_MN;
      end
      HS_MN: begin
        if (pass_last_grant) state_d = last_block ? HS_FINAL : HS_A;
      end
      HS_FINAL: begin
        if (final_valid_i) state_d = HS_OUT;
      end
      HS_OUT: begin
        if (out_done_i) state_d = HS_DONE;
      end
      HS_DONE:     state_d = HS_IDLE;
      default:     state_d = HS_IDLE;
    endcase
    if (wipe_i) state_d = HS_IDLE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= HS_IDLE;
      state_n_q   <= ~HS_IDLE;
      words_q     <= '0;
      block_q     <= '0;
      cycle_q     <= '0;
      ahead_q     <= '0;
      early_q_q   <= 2'd0;
      low_ready_q <= 1'b0;
      low_taken_q <= 1'b0;
      m_ready_q   <= 1'b0;
      iter_q      <= '0;
      step_q      <= 1'b0;
    end else begin
      state_q   <= state_d;
      state_n_q <= ~state_d;
      if (wipe_i) begin
        words_q     <= '0;
        block_q     <= '0;
        cycle_q     <= '0;
        ahead_q     <= '0;
        early_q_q   <= 2'd0;
        low_ready_q <= 1'b0;
        low_taken_q <= 1'b0;
        m_ready_q   <= 1'b0;
        iter_q      <= '0;
        step_q      <= 1'b0;
      end else begin
        if (state_q == HS_IDLE && start_i) begin
          words_q     <= start_words_i;
          block_q     <= '0;
          cycle_q     <= '0;
          ahead_q     <= '0;
          early_q_q   <= 2'd0;
          low_ready_q <= 1'b0;
          m_ready_q   <= 1'b0;
          iter_q      <= '0;
          step_q      <= 1'b0;
        end
        if (ahead_grant) ahead_q <= ahead_q + 1'b1;
        if (a_row_grant || mn_grant) begin
          cycle_q <= pass_last_grant ? '0 : cycle_q + 1'b1;
          if (state_q == HS_MN && pass_last_grant) begin
            block_q <= block_q + 1'b1;
            cycle_q <= ahead_q;
            ahead_q <= '0;
          end
        end
        low_taken_q <= (state_q == HS_LOW || early_q1) && grant_i && low_late;
        if ((state_q == HS_LOW || early_q1) && grant_i) begin
          low_ready_q <= 1'b0;
        end else if (low_valid_i && !low_taken_q) begin
          low_ready_q <= 1'b1;
        end
        if (early_q1 && grant_i) early_q_q <= TwoQ ? 2'd1 : 2'd2;
        if (early_q2 && grant_i) early_q_q <= 2'd2;
        if (state_q == HS_M_WAIT && grant_i) begin
          m_ready_q <= 1'b0;
          early_q_q <= 2'd0;
        end else if (block_valid_i && (state_q == HS_M_WAIT || state_q == HS_A)) begin
          m_ready_q <= 1'b1;
        end
        if (state_q == HS_NP_WAIT && newton_result) begin
          step_q <= ~step_q;
          if (step_q) iter_q <= iter_q + 1'b1;
        end
      end
    end
  end

  // Copies of the two counts for the operand-file reads, so that the read
  // multiplexers load neither count that the requests compare
  (* keep *)logic [CycleW-1:0] row_q;
  (* keep *)logic [CycleW-1:0] ahead_row_q;

  // The next values are formed from registers, and the grant, which comes
  // late from the issue choice, selects them at the registers' inputs
  logic              row_request;
  logic              row_last;
  logic [CycleW-1:0] row_next;
  logic [CycleW-1:0] ahead_row_next;
  logic              ahead_row_move;

  assign row_request = (state_q == HS_A && !early_q1 && !early_q2) ||
      ((state_q == HS_MN || state_q == HS_M_WAIT) && !ahead_ok);
  assign row_last = cycle_q == issue_cycles - 1'b1;
  assign ahead_row_move = ahead_ok || (state_q == HS_MN && row_last);

  always_comb begin
    row_next = row_q + 1'b1;
    if (row_last) row_next = (state_q == HS_MN) ? ahead_row_q : '0;
    ahead_row_next = ahead_ok ? ahead_row_q + 1'b1 : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q       <= '0;
      ahead_row_q <= '0;
    end else if (wipe_i) begin
      row_q       <= '0;
      ahead_row_q <= '0;
    end else begin
      if (state_q == HS_IDLE && start_i) begin
        row_q       <= '0;
        ahead_row_q <= '0;
      end
      if (grant_i && ahead_row_move) ahead_row_q <= ahead_row_next;
      if (grant_i && row_request) row_q <= row_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      low_q      <= '0;
      m_q        <= '0;
      nprime_q   <= '0;
      newton_y_q <= '0;
      newton_t_q <= '0;
    end else begin
      if (low_valid_i) low_q <= low_i;
      // M that arrives after its first M*N row was granted is taken in HS_MN
      if (block_valid_i && (state_q == HS_M_WAIT || state_q == HS_A || state_q == HS_MN)) begin
        m_q <= block_i & digit_mask;
      end
      if (state_q == HS_SEED && seed_done) newton_y_q <= seed_value;
      if (state_q == HS_NP_WAIT && newton_result) begin
        if (step_q) newton_y_q <= newton_value;
        else newton_t_q <= newton_value;
        if (newton_last) nprime_q <= newton_value;
      end
      if (state_q == HS_NP_STORE) nprime_q <= newton_y_q;
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  always_comb begin
    request_o   = 1'b0;
    lock_o      = 1'b0;
    late_o      = 1'b0;
    tag_o       = '0;
    factor_x_o  = low_now;
    factor_y_o  = nprime_q;
    digits_o    = b_digits;
    tag_o.cycle = cycle_q;
    tag_o.first = (block_q == '0);
    tag_o.last  = last_block;
    unique case (state_q)
      HS_A: begin
        request_o  = b_ready && a_ready && columns_ready;
        tag_o.kind = IK_A;
        if (early_q2) begin
          request_o  = 1'b1;
          lock_o     = 1'b1;
          tag_o.kind = IK_Q2;
        end else if (early_q1) begin
          request_o  = 1'b1;
          late_o     = low_late;
          tag_o.kind = IK_Q1;
        end
      end
      HS_LOW: begin
        request_o  = low_ready_q || (low_valid_i && !low_taken_q) || low_soon_i;
        late_o     = low_late;
        tag_o.kind = IK_Q1;
      end
      HS_Q2: begin
        request_o  = 1'b1;
        lock_o     = 1'b1;
        tag_o.kind = IK_Q2;
      end
      HS_M_WAIT, HS_MN: begin
        request_o   = columns_ready && (state_q == HS_MN || m_available || block_soon_i);
        late_o      = state_q == HS_M_WAIT && !m_available;
        tag_o.kind  = IK_MN;
        tag_o.shift = last_block ? last_shift : 3'(K);
        for (int unsigned k = 0; k < K; k++) begin
          digits_o[k] = m_now[DigitW*k+:DigitW];
        end
        if (ahead_ok) begin
          request_o   = 1'b1;
          tag_o.kind  = IK_A;
          tag_o.cycle = ahead_q;
          tag_o.first = 1'b0;
          tag_o.last  = (block_q + 1'b1 == last_index_q);
          tag_o.shift = '0;
          late_o      = 1'b0;
          digits_o    = b_digits;
        end
      end
      HS_NP_MUL, HS_NP_MUL2: begin
        request_o    = 1'b1;
        lock_o       = (state_q == HS_NP_MUL2);
        tag_o.kind   = short_step ? IK_SHORT : (state_q == HS_NP_MUL2) ? IK_Q2 : IK_Q1;
        tag_o.newton = 1'b1;
        tag_o.addend = !step_q;
        factor_x_o   = step_q ? newton_y_q : modulus_low;
        factor_y_o   = step_q ? newton_t_q : newton_y_q;
      end
      HS_NP_WAIT: begin
        // The next step on the result just in
        request_o    = newton_result && !newton_last;
        tag_o.kind   = next_short ? IK_SHORT : IK_Q1;
        tag_o.newton = 1'b1;
        tag_o.addend = step_q;
        factor_x_o   = step_q ? modulus_low : newton_y_q;
        factor_y_o   = newton_value;
      end
      default: ;
    endcase
  end

  // Both A rows that a request may name, for the issue's reads
  assign cycle_o       = row_q;
  assign ahead_cycle_o = ahead_row_q;
  assign ahead_o       = ahead_ok;

  assign words_o       = words_q;
  assign final_o       = (state_q == HS_OUT);
  assign busy_o        = (state_q != HS_IDLE);
  assign done_o        = (state_q == HS_DONE);
  assign state_o       = state_q;
  assign state_n_o     = state_n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(SeqStartIdle, !start_i || state_q == HS_IDLE || wipe_i)
  `PRI_ASSERT(SeqStateCopy, state_q == ~state_n_q)
  `PRI_ASSERT(SeqGrantRequested, !grant_i || request_o)
  `PRI_ASSERT(SeqWordsInRange,
              !start_i || (32'(start_words_i) >= 3 && 32'(start_words_i) <= MaxDigits))
  // A row granted ahead of its late factor finds the factor in the next cycle
  `PRI_ASSERT(SeqLateLow, !$past(grant_i && late_o && tag_o.kind == IK_Q1) || low_valid_i)
  `PRI_ASSERT(SeqLateM, !$past(grant_i && late_o && tag_o.kind == IK_MN) || block_valid_i)
  `PRI_ASSERT(SeqLateKind, !late_o || tag_o.kind == IK_Q1 || tag_o.kind == IK_MN)
  `PRI_ASSERT(SeqRowCopy, row_q == cycle_q && ahead_row_q == ahead_q)
  `PRI_ASSERT(SeqAheadNotLast, !ahead_grant || ahead_q != operand_cycles - 1'b1)
  // Words of a running operation only for the product just started
  `PRI_ASSERT(
      SeqLoadWhileRunning,
      !(busy_o && (load_valid_i[0] || load_valid_i[1] || load_valid_i[2] || load_valid_i[3])) || (state_q != HS_OUT && state_q != HS_FINAL))

endmodule
