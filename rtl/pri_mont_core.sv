// =============================================================================
// pri_mont_core.sv : block-quotient CIOS engine over the lane array
// =============================================================================

`include "pri_assert.svh"

module pri_mont_core
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW      = 64,
    parameter  int unsigned BlockDigits = 4,
    parameter  int unsigned Lanes       = 16,
    parameter  int unsigned MaxDigits   = 64,
    parameter  int unsigned Slots       = 4,
    parameter  int unsigned WritePorts  = 4,
    localparam int unsigned WordsW      = $clog2(MaxDigits + 1),
    localparam int unsigned IndexW      = $clog2(MaxDigits),
    localparam int unsigned SlotW       = (Slots > 1) ? $clog2(Slots) : 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      clear_i,
    // command, held while busy_o
    input  logic                      start_i,
    input  core_op_e                  op_i,
    input  logic         [WordsW-1:0] words_i,
    input  logic         [ SlotW-1:0] slot_i,
    input  logic                      dual_i,
    input  logic         [ SlotW-1:0] slot_dual_i,
    input  logic         [IndexW-1:0] base_i,
    input  logic                      pair_i,
    // operand register write ports
    input  logic                      write_valid_i[WritePorts],
    input  operand_sel_e              write_sel_i  [WritePorts],
    input  logic         [IndexW-1:0] write_index_i[WritePorts],
    input  logic         [DigitW-1:0] write_data_i [WritePorts],
    input  logic                      write_dual_i,
    output logic                      busy_o,
    output logic                      done_o,
    output logic                      done_second_o,
    output logic         [DigitW-1:0] result_o     [ MaxDigits],
    output logic         [       4:0] state_o,
    output logic         [       4:0] state_n_o
);

  localparam int unsigned K = BlockDigits;
  localparam int unsigned Groups = Lanes / K;
  localparam int unsigned KShift = $clog2(K);
  localparam int unsigned GroupShift = $clog2(Groups);
  localparam int unsigned CarryW = $clog2(2 * K + 2);
  localparam int unsigned Products = K * (K + 1) / 2;
  localparam int unsigned BlockW = DigitW * K;
  localparam int unsigned GroupsMax = (MaxDigits + 2 * K + Groups) / Groups;
  localparam int unsigned SumWords = Groups * GroupsMax;
  localparam int unsigned GroupW = $clog2(GroupsMax + 1);
  localparam int unsigned ColumnW = $clog2(SumWords + 2);
  localparam int unsigned BlocksMax = (MaxDigits + K - 1) / K;
  localparam int unsigned BlockIdxW = $clog2(BlocksMax + 1);
  localparam int unsigned LaneLat = 1 + MulStages;
  localparam int unsigned ColumnLat = 2;
  localparam int unsigned WipeCycles = 20;
  localparam int unsigned WipeW = $clog2(WipeCycles);
  localparam int unsigned HalfDigits = MaxDigits / 2;
  localparam int unsigned SeedW = 8;
  localparam int unsigned SeedBits = (DigitW * BlockDigits < SeedW) ? DigitW * BlockDigits : SeedW;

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

  localparam int unsigned NewtonSteps = newton_steps();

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
    return (steps > NewtonSteps) ? NewtonSteps : steps;
  endfunction

  localparam int unsigned ShortSteps = short_steps();
  localparam int unsigned PassGap = ColumnLat + 2;
  localparam int unsigned IterW = $clog2(NewtonSteps + 2);

  function automatic int unsigned pair_a(int unsigned index);
    int unsigned count;
    count = 0;
    for (int unsigned a = 0; a < K; a++) begin
      for (int unsigned b = 0; b < K - a; b++) begin
        if (count == index) return a;
        count++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned pair_b(int unsigned index);
    int unsigned count;
    count = 0;
    for (int unsigned a = 0; a < K; a++) begin
      for (int unsigned b = 0; b < K - a; b++) begin
        if (count == index) return b;
        count++;
      end
    end
    return 0;
  endfunction

  localparam logic [SeedW-1:0] Two = 2;
  localparam logic [SeedW-1:0] Three = 3;

  // Inverse modulo 2^8 of an odd byte: 5-bit seed, one Newton step
  function automatic logic [SeedW-1:0] inverse_seed(logic [SeedW-1:0] value);
    logic [SeedW-1:0] x;
    x = (value * Three) ^ Two;
    x = x * (Two - value * x);
    return x;
  endfunction

  typedef enum logic [4:0] {
    CS_IDLE       = 5'd0,
    CS_WIPE       = 5'd1,
    CS_NP_INIT    = 5'd2,
    CS_NP_MUL     = 5'd3,
    CS_NP_WAIT    = 5'd4,
    CS_NP_STORE   = 5'd5,
    CS_AB         = 5'd6,
    CS_SUM_WAIT   = 5'd7,
    CS_Q          = 5'd8,
    CS_Q_WAIT     = 5'd9,
    CS_MN         = 5'd10,
    CS_DRAIN      = 5'd11,
    CS_FINAL      = 5'd12,
    CS_FINAL_WAIT = 5'd13,
    CS_DONE       = 5'd14
  } core_state_e;

  typedef struct packed {
    logic              valid;
    logic              quotient;
    logic              narrow;
    logic              second;
    logic              reduce;
    logic [GroupW-1:0] group;
  } tag_t;

  // ===========================================================================
  // Control registers
  // ===========================================================================

  core_state_e state_q, state_d;
  (* keep *)logic [          4:0] state_n_q;

  logic [   WordsW-1:0] words_q;
  logic [    SlotW-1:0] slot_q;
  logic                 dual_q;
  logic [    SlotW-1:0] slot_dual_q;
  logic [   IndexW-1:0] base_q;
  logic [BlockIdxW-1:0] block_q;
  logic [   GroupW-1:0] group_q;
  logic [    IterW-1:0] iter_q;
  logic                 newton_step_q;
  logic [    WipeW-1:0] wipe_q;
  logic [   GroupW-1:0] gap_q;
  logic                 short_step;
  logic [          1:0] sum_ready_q;
  logic [          1:0] m_ready_q;
  logic                 pair_q;
  logic                 second_q;
  logic [   IndexW-1:0] base_cur;
  logic [    SlotW-1:0] slot_cur;

  logic [BlockIdxW-1:0] blocks;
  logic [   GroupW-1:0] groups;
  logic [     KShift:0] block_digits;
  logic                 last_block;

  always_comb begin
    logic [WordsW+1:0] padded;
    padded = (WordsW + 2)'(words_q) + (WordsW + 2)'(K - 1);
    blocks = BlockIdxW'(padded >> KShift);
    padded = (WordsW + 2)'(words_q) + (WordsW + 2)'(2 * K + Groups);
    groups = GroupW'(padded >> GroupShift);
    last_block = (block_q == blocks - 1'b1);
    block_digits = last_block ?
        (KShift + 1)'(words_q - (WordsW'(block_q) << KShift)) : (KShift + 1)'(K);
  end

  // ===========================================================================
  // Operand registers
  // ===========================================================================

  logic [DigitW-1:0] a_q     [MaxDigits];
  logic [DigitW-1:0] b_q     [MaxDigits];
  logic [DigitW-1:0] c_q     [MaxDigits];
  logic [DigitW-1:0] n_q     [MaxDigits];
  logic [BlockW-1:0] nprime_q[    Slots];

  logic              wiping;
  assign wiping = (state_q == CS_WIPE);

  // Operand writes are registered once to keep the port decode off the
  // register file enables.
  logic                      write_valid_q[WritePorts];
  operand_sel_e              write_sel_q  [WritePorts];
  logic         [IndexW-1:0] write_index_q[WritePorts];
  logic         [DigitW-1:0] write_data_q [WritePorts];
  logic                      write_dual_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= '{default: '0};
      write_dual_q  <= 1'b0;
    end else begin
      write_valid_q <= wiping ? '{default: '0} : write_valid_i;
      write_dual_q  <= write_dual_i;
    end
  end

  always_ff @(posedge clk_i) begin
    write_sel_q   <= write_sel_i;
    write_index_q <= write_index_i;
    write_data_q  <= wiping ? '{default: '0} : write_data_i;
  end

  always_ff @(posedge clk_i) begin
    if (wiping) begin
      a_q <= '{default: '0};
      b_q <= '{default: '0};
      c_q <= '{default: '0};
      n_q <= '{default: '0};
    end else begin
      for (int unsigned port = 0; port < WritePorts; port++) begin
        if (write_valid_q[port]) begin
          unique case (write_sel_q[port])
            OS_A: a_q[write_index_q[port]] <= write_data_q[port];
            OS_B: b_q[write_index_q[port]] <= write_data_q[port];
            OS_C: c_q[write_index_q[port]] <= write_data_q[port];
            OS_N: begin
              n_q[write_index_q[port]] <= write_data_q[port];
              if (write_dual_q) begin
                n_q[write_index_q[port]+IndexW'(HalfDigits)] <= write_data_q[port];
              end
            end
          endcase
        end
      end
    end
  end

  function automatic logic [DigitW-1:0] modulus_word(int unsigned index, logic [IndexW-1:0] base,
                                                     logic [WordsW-1:0] words);
    logic [IndexW:0] address;
    address = (IndexW + 1)'(base) + (IndexW + 1)'(index);
    if (index >= words || address >= (IndexW + 1)'(MaxDigits)) return '0;
    return n_q[address[IndexW-1:0]];
  endfunction

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic [  DigitW-1:0] lane_x      [Lanes];
  logic [  DigitW-1:0] lane_y      [Lanes];
  logic [2*DigitW-1:0] lane_p      [Lanes];
  tag_t                issue;

  logic [  BlockW-1:0] quotient_a;
  logic [  BlockW-1:0] quotient_b;
  logic [  BlockW-1:0] modulus_low;
  logic [  BlockW-1:0] sum_low_q   [    2];
  logic [  BlockW-1:0] m_q         [    2];
  logic [  BlockW-1:0] y_q;
  logic [  BlockW-1:0] t_q;
  logic [  BlockW-1:0] addend_q;

  always_comb begin
    for (int unsigned k = 0; k < K; k++) begin
      modulus_low[DigitW*k+:DigitW] = modulus_word(k, base_q, words_q);
    end
  end

  always_comb begin
    logic [ColumnW-1:0] index;
    logic [ColumnW-1:0] digit;
    lane_x     = '{default: '0};
    lane_y     = '{default: '0};
    issue      = '0;
    quotient_a = '0;
    quotient_b = '0;
    index      = '0;
    digit      = '0;

    if (state_q == CS_NP_MUL) begin
      quotient_a = newton_step_q ? y_q : modulus_low;
      quotient_b = newton_step_q ? t_q : y_q;
    end else if (state_q == CS_Q) begin
      quotient_a = sum_low_q[second_q];
      quotient_b = nprime_q[slot_cur];
    end

    if (state_q == CS_NP_MUL || state_q == CS_Q) begin
      issue.valid    = 1'b1;
      issue.quotient = 1'b1;
      issue.narrow   = (state_q == CS_NP_MUL) && short_step;
      issue.second   = second_q;
      for (int unsigned l = 0; l < Products; l++) begin
        lane_x[l] = quotient_a[DigitW*pair_a(l)+:DigitW];
        lane_y[l] = quotient_b[DigitW*pair_b(l)+:DigitW];
      end
    end

    if (state_q == CS_AB || state_q == CS_MN) begin
      issue.valid  = 1'b1;
      issue.reduce = (state_q == CS_MN);
      issue.second = second_q;
      issue.group  = group_q;
      for (int unsigned g = 0; g < Groups; g++) begin
        index = (ColumnW'(group_q) << GroupShift) + ColumnW'(g);
        for (int unsigned t = 0; t < K; t++) begin
          digit = (ColumnW'(block_q) << KShift) + ColumnW'(t);
          if (state_q == CS_MN) begin
            lane_x[g*K+t] = modulus_word(32'(index), base_cur, words_q);
            lane_y[g*K+t] = m_q[second_q][DigitW*t+:DigitW];
          end else begin
            if (32'(index) < 32'(words_q)) lane_x[g*K+t] = a_q[index[IndexW-1:0]];
            if (32'(digit) < 32'(words_q)) begin
              lane_y[g*K+t] = second_q ? c_q[digit[IndexW-1:0]] : b_q[digit[IndexW-1:0]];
            end
          end
        end
      end
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    pri_mont_lane #(
        .DigitW(DigitW)
    ) u_lane (
        .clk_i(clk_i),
        .x_i  (lane_x[l]),
        .y_i  (lane_y[l]),
        .p_o  (lane_p[l])
    );
  end

  tag_t lane_tag_q[LaneLat];
  tag_t arrive;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_tag_q <= '{default: '0};
    end else begin
      lane_tag_q[0] <= wiping ? '0 : issue;
      for (int unsigned i = 1; i < LaneLat; i++) begin
        lane_tag_q[i] <= wiping ? '0 : lane_tag_q[i-1];
      end
    end
  end

  assign arrive = lane_tag_q[LaneLat-1];

  // ===========================================================================
  // Column accumulate
  // ===========================================================================

  logic [DigitW-1:0] column_word   [     Groups];
  logic [CarryW-1:0] column_carry  [     Groups];
  logic              retire_valid;
  logic              retire_second;
  logic              retire_reduce;
  logic [GroupW-1:0] retire_group;
  logic              accum_busy;
  logic [  KShift:0] shift_q;
  logic              clear_sum;
  logic [DigitW-1:0] final_word    [MaxDigits+1];
  logic [CarryW-1:0] final_carry   [MaxDigits+1];

  assign clear_sum = wiping || (state_q == CS_IDLE && start_i && op_i == CO_PRODUCT);

  pri_mont_accum #(
      .DigitW     (DigitW),
      .BlockDigits(K),
      .Lanes      (Lanes),
      .MaxDigits  (MaxDigits),
      .SumWords   (SumWords),
      .GroupW     (GroupW),
      .CarryW     (CarryW)
  ) u_accum (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .wipe_i         (wiping),
      .clear_sum_i    (clear_sum),
      .valid_i        (arrive.valid && !arrive.quotient),
      .second_i       (arrive.second),
      .reduce_i       (arrive.reduce),
      .group_i        (arrive.group),
      .products_i     (lane_p),
      .shift_i        (shift_q),
      .column_word_o  (column_word),
      .column_carry_o (column_carry),
      .retire_valid_o (retire_valid),
      .retire_second_o(retire_second),
      .retire_reduce_o(retire_reduce),
      .retire_group_o (retire_group),
      .busy_o         (accum_busy),
      .select_second_i(second_q),
      .sum_word_o     (final_word),
      .sum_carry_o    (final_carry)
  );

  logic pass_busy;

  always_comb begin
    pass_busy = accum_busy;
    for (int unsigned i = 0; i < LaneLat; i++) begin
      pass_busy = pass_busy | (lane_tag_q[i].valid && !lane_tag_q[i].quotient);
    end
  end

  // ===========================================================================
  // Quotient
  // ===========================================================================

  logic [2*DigitW-1:0] quotient_p     [Products];
  logic [  DigitW-1:0] low_word       [       K];
  logic [  CarryW-1:0] low_word_carry [       K];
  logic                sum_low_valid;
  logic [  BlockW-1:0] sum_low;
  logic                quotient_valid;
  logic [  BlockW-1:0] quotient;

  always_comb begin
    for (int unsigned l = 0; l < Products; l++) begin
      quotient_p[l] = lane_p[l];
    end
    for (int unsigned k = 0; k < K; k++) begin
      low_word[k]       = column_word[k];
      low_word_carry[k] = column_carry[k];
    end
  end

  pri_mont_quotient #(
      .DigitW     (DigitW),
      .BlockDigits(K),
      .CarryW     (CarryW)
  ) u_quotient (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sum_valid_i   (retire_valid && !retire_reduce && retire_group == '0),
      .sum_word_i    (low_word),
      .sum_carry_i   (low_word_carry),
      .sum_valid_o   (sum_low_valid),
      .sum_o         (sum_low),
      .prod_valid_i  (arrive.valid && arrive.quotient && !arrive.narrow),
      .prod_i        (quotient_p),
      .addend_i      (addend_q),
      .result_valid_o(quotient_valid),
      .result_o      (quotient)
  );

  logic [BlockW-1:0] digit_mask;

  always_comb begin
    for (int unsigned k = 0; k < K; k++) begin
      digit_mask[DigitW*k+:DigitW] = (k < block_digits) ? '1 : '0;
    end
  end

  logic              newton_valid;
  logic [BlockW-1:0] newton_result;

  if (ShortSteps == 0) begin : g_no_short
    assign short_step = 1'b0;
  end else begin : g_short
    assign short_step = (iter_q < IterW'(ShortSteps));
  end

  always_comb begin
    newton_valid  = short_step ? (arrive.valid && arrive.narrow) : quotient_valid;
    newton_result = quotient;
    if (short_step) begin
      newton_result             = '0;
      newton_result[DigitW-1:0] = lane_p[0][DigitW-1:0] + addend_q[DigitW-1:0];
    end
  end

  // ===========================================================================
  // Final subtraction
  // ===========================================================================

  logic [DigitW-1:0] final_modulus[MaxDigits];
  logic              final_valid;

  always_comb begin
    for (int unsigned k = 0; k < MaxDigits; k++) begin
      final_modulus[k] = modulus_word(k, base_cur, words_q);
    end
  end

  pri_mont_final #(
      .DigitW   (DigitW),
      .MaxDigits(MaxDigits),
      .CarryW   (CarryW)
  ) u_final (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (wiping),
      .start_i    (state_q == CS_FINAL),
      .sum_word_i (final_word),
      .sum_carry_i(final_carry),
      .modulus_i  (final_modulus),
      .valid_o    (final_valid),
      .result_o   (result_o)
  );

  // ===========================================================================
  // Product of each result
  // ===========================================================================

  // Quotient and low-sum results return in issue order at fixed latencies, so
  // the product they belong to travels beside them.
  localparam int unsigned SumLat = 2;
  localparam int unsigned QuotientLat = ColumnLat + 2;

  logic [     SumLat-1:0] sum_second_q;
  logic [QuotientLat-1:0] quotient_second_q;
  logic                   sum_second;
  logic                   quotient_second;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_second_q      <= '0;
      quotient_second_q <= '0;
    end else begin
      sum_second_q      <= {sum_second_q[SumLat-2:0], retire_second};
      quotient_second_q <= {quotient_second_q[QuotientLat-2:0], arrive.second};
    end
  end

  assign sum_second      = sum_second_q[SumLat-1];
  assign quotient_second = quotient_second_q[QuotientLat-1];

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic last_group;
  logic next_ready;

  assign last_group = (group_q == groups - 1'b1);
  assign base_cur   = second_q ? IndexW'(32'(base_q) + HalfDigits) : base_q;
  assign slot_cur   = second_q ? slot_dual_q : slot_q;

  // A single product may start its next block once the reduce pass is PassGap
  // groups ahead. With two products the other product's pass fills the gap.
  assign next_ready = pair_q || 32'(groups) + 32'(gap_q) >= PassGap;

  always_comb begin
    state_d = state_q;
    case (state_q)
      CS_IDLE: begin
        if (clear_i) begin
          state_d = CS_WIPE;
        end else if (start_i) begin
          state_d = (op_i == CO_NPRIME) ? CS_NP_INIT : CS_AB;
        end
      end
      CS_WIPE: begin
        if (wipe_q == '0 && !clear_i) state_d = CS_IDLE;
      end
      CS_NP_INIT:  state_d = (NewtonSteps == 0) ? CS_NP_STORE : CS_NP_MUL;
      CS_NP_MUL:   state_d = CS_NP_WAIT;
      CS_NP_WAIT: begin
        if (newton_valid) begin
          if (newton_step_q && iter_q == IterW'(NewtonSteps - 1)) begin
            state_d = CS_NP_STORE;
          end else begin
            state_d = CS_NP_MUL;
          end
        end
      end
      CS_NP_STORE: state_d = CS_DONE;
      CS_AB: begin
        if (last_group) state_d = (pair_q && !second_q) ? CS_AB : CS_SUM_WAIT;
      end
      CS_SUM_WAIT: begin
        if (sum_ready_q[second_q] || (sum_low_valid && sum_second == second_q)) state_d = CS_Q;
      end
      CS_Q:        state_d = (pair_q && !second_q) ? CS_SUM_WAIT : CS_Q_WAIT;
      CS_Q_WAIT: begin
        if (m_ready_q[second_q] || (quotient_valid && quotient_second == second_q)) begin
          state_d = CS_MN;
        end
      end
      CS_MN: begin
        if (last_group) begin
          if (pair_q && !second_q) begin
            state_d = CS_Q_WAIT;
          end else if (!last_block && next_ready) begin
            state_d = CS_AB;
          end else begin
            state_d = CS_DRAIN;
          end
        end
      end
      CS_DRAIN: begin
        if (last_block) begin
          if (!pass_busy) state_d = CS_FINAL;
        end else if (next_ready) begin
          state_d = CS_AB;
        end
      end
      CS_FINAL:    state_d = CS_FINAL_WAIT;
      CS_FINAL_WAIT: begin
        if (final_valid) state_d = CS_DONE;
      end
      CS_DONE:     state_d = (pair_q && !second_q) ? CS_FINAL : CS_IDLE;
      default:     state_d = CS_WIPE;
    endcase
    if (clear_i) state_d = CS_WIPE;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= CS_IDLE;
      state_n_q     <= ~CS_IDLE;
      words_q       <= '0;
      slot_q        <= '0;
      dual_q        <= 1'b0;
      slot_dual_q   <= '0;
      base_q        <= '0;
      pair_q        <= 1'b0;
      second_q      <= 1'b0;
      block_q       <= '0;
      group_q       <= '0;
      iter_q        <= '0;
      newton_step_q <= 1'b0;
      wipe_q        <= '0;
      shift_q       <= '0;
      sum_ready_q   <= '0;
      m_ready_q     <= '0;
      gap_q         <= '0;
    end else begin
      state_q   <= state_d;
      state_n_q <= ~state_d;

      if (state_q == CS_IDLE && start_i && !clear_i) begin
        words_q       <= words_i;
        slot_q        <= slot_i;
        dual_q        <= dual_i;
        slot_dual_q   <= slot_dual_i;
        base_q        <= base_i;
        pair_q        <= pair_i && (op_i == CO_PRODUCT);
        second_q      <= 1'b0;
        block_q       <= '0;
        group_q       <= '0;
        iter_q        <= '0;
        newton_step_q <= 1'b0;
        sum_ready_q   <= '0;
        m_ready_q     <= '0;
      end

      if (state_d == CS_WIPE && state_q != CS_WIPE) begin
        wipe_q <= WipeW'(WipeCycles - 1);
      end else if (wiping && wipe_q != '0) begin
        wipe_q <= wipe_q - 1'b1;
      end

      // Group counter and product selector
      if ((state_q == CS_AB || state_q == CS_MN) && !last_group) begin
        group_q <= group_q + 1'b1;
      end else begin
        group_q <= '0;
      end

      if (pair_q && state_d != state_q &&
          (state_q == CS_AB || state_q == CS_Q || state_q == CS_MN || state_q == CS_DONE)) begin
        second_q <= ~second_q;
      end
      if (pair_q && state_q == CS_AB && last_group && !second_q) begin
        second_q <= 1'b1;
      end

      if (state_q == CS_Q) begin
        shift_q <= block_digits;
      end

      // Low sums and quotients ready per product
      for (int unsigned p = 0; p < 2; p++) begin
        if (state_q == CS_Q && 32'(second_q) == p) begin
          sum_ready_q[p] <= 1'b0;
        end else if (sum_low_valid && 32'(sum_second) == p) begin
          sum_ready_q[p] <= 1'b1;
        end
        if (state_q == CS_MN && 32'(second_q) == p) begin
          m_ready_q[p] <= 1'b0;
        end else if (quotient_valid && state_q != CS_NP_WAIT && 32'(quotient_second) == p) begin
          m_ready_q[p] <= 1'b1;
        end
      end

      if ((state_q == CS_DRAIN || state_q == CS_MN) && state_d == CS_AB) begin
        block_q <= block_q + 1'b1;
      end

      if (state_q == CS_DRAIN) begin
        gap_q <= gap_q + 1'b1;
      end else begin
        gap_q <= '0;
      end

      if (state_q == CS_NP_WAIT && newton_valid) begin
        newton_step_q <= ~newton_step_q;
        if (newton_step_q) iter_q <= iter_q + 1'b1;
      end

      if (wiping) begin
        words_q     <= '0;
        block_q     <= '0;
        group_q     <= '0;
        base_q      <= '0;
        pair_q      <= 1'b0;
        second_q    <= 1'b0;
        sum_ready_q <= '0;
        m_ready_q   <= '0;
      end
    end
  end

  // ===========================================================================
  // Quotient and Newton registers
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (wiping) begin
      sum_low_q <= '{default: '0};
      m_q       <= '{default: '0};
      y_q       <= '0;
      t_q       <= '0;
      addend_q  <= '0;
      nprime_q  <= '{default: '0};
    end else begin
      if (sum_low_valid) begin
        sum_low_q[sum_second] <= sum_low;
      end

      if (quotient_valid && state_q != CS_NP_WAIT) begin
        m_q[quotient_second] <= quotient & digit_mask;
      end

      if (state_q == CS_NP_INIT) begin
        logic [BlockW-1:0] seed;
        logic [ SeedW-1:0] low_byte;
        logic [ SeedW-1:0] negated;
        low_byte               = '0;
        low_byte[SeedBits-1:0] = modulus_low[SeedBits-1:0];
        negated                = -inverse_seed(low_byte);
        seed                   = '1;
        seed[SeedBits-1:0]     = negated[SeedBits-1:0];
        y_q <= seed;
      end

      if (state_q == CS_NP_MUL) begin
        addend_q <= newton_step_q ? '0 : BlockW'(2);
      end else if (state_q == CS_Q) begin
        addend_q <= '0;
      end

      if (state_q == CS_NP_WAIT && newton_valid) begin
        if (newton_step_q) y_q <= newton_result;
        else t_q <= newton_result;
      end

      if (state_q == CS_NP_STORE) begin
        nprime_q[slot_q] <= y_q;
        if (dual_q) nprime_q[slot_dual_q] <= y_q;
      end
    end
  end

  assign busy_o        = (state_q != CS_IDLE);
  assign done_o        = (state_q == CS_DONE);
  assign done_second_o = second_q;
  assign state_o       = state_q;
  assign state_n_o     = state_n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(CoreStartIdle, !start_i || state_q == CS_IDLE)
  `PRI_ASSERT(CoreStateCopy, 5'(state_q) == ~state_n_q)
  `PRI_ASSERT(CorePairProduct, !pair_q || words_q <= WordsW'(HalfDigits))

endmodule
