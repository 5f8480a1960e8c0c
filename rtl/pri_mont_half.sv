// =============================================================================
// pri_mont_half.sv : half engine, eight lanes and two contexts
// =============================================================================

`include "pri_assert.svh"

module pri_mont_half
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW      = 64,
    parameter  int unsigned BlockDigits = 4,
    parameter  int unsigned Lanes       = 8,
    parameter  int unsigned MaxDigits   = 64,
    localparam int unsigned IndexW      = $clog2(MaxDigits),
    localparam int unsigned WordsW      = $clog2(MaxDigits + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      wipe_i,
    // operand words
    input  logic         [       3:0] load_valid_i,
    input  logic                      load_context_i,
    input  operand_sel_e              load_operand_i,
    input  logic         [IndexW-1:0] load_index_i    [4],
    input  logic         [DigitW-1:0] load_data_i     [4],
    // operations
    input  logic                      start_i,
    input  logic                      start_context_i,
    input  core_op_e                  start_op_i,
    input  logic         [WordsW-1:0] start_words_i,
    // result words
    output logic                      result_valid_o,
    output logic                      result_context_o,
    output logic         [IndexW-1:0] result_index_o,
    output logic                      result_last_o,
    output logic         [       1:0] last_context_o,
    output logic         [DigitW-1:0] result_data_o   [4],
    input  logic                      result_ready_i,
    // status
    output logic         [       1:0] done_o,
    output logic         [       1:0] busy_o,
    output logic                      idle_o,
    output logic         [      15:0] state_o,
    output logic         [      15:0] state_n_o
);

  localparam int unsigned K = BlockDigits;
  localparam int unsigned Groups = Lanes / K;
  localparam int unsigned Entries = MaxDigits / Groups;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned SumEntries = Entries + K;
  localparam int unsigned BlockW = DigitW * K;
  localparam int unsigned Products = K * (K + 1) / 2;
  localparam int unsigned CarryW = 4;
  localparam int unsigned Ports = 4;
  localparam int unsigned SumLat = 2;
  localparam int unsigned FirstProducts = (Products < Lanes) ? Products : Lanes;
  localparam int unsigned LateW = (Products > Lanes) ? Products - Lanes : 1;
  // One carry-save stage and the two-stage block add
  localparam int unsigned BlockLat = 3;
  localparam int unsigned WipeCycles = 16;
  localparam int unsigned WipeW = $clog2(WipeCycles + 1);
  localparam int unsigned Rows = (MaxDigits + Ports - 1) / Ports;
  localparam int unsigned RowW = $clog2(Rows + 1);

  // ===========================================================================
  // Wipe
  // ===========================================================================

  logic [WipeW-1:0] wipe_count_q;
  logic             wiping;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wipe_count_q <= '0;
    end else if (wipe_i) begin
      wipe_count_q <= WipeW'(WipeCycles);
    end else if (wipe_count_q != '0) begin
      wipe_count_q <= wipe_count_q - 1'b1;
    end
  end

  assign wiping = wipe_i || wipe_count_q != '0;

  // ===========================================================================
  // Operand words, registered once
  // ===========================================================================

  logic                      load_valid_q   [Ports];
  logic                      load_context_q;
  operand_sel_e              load_operand_q;
  logic         [IndexW-1:0] load_index_q   [Ports];
  logic         [DigitW-1:0] load_data_q    [Ports];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= '{default: '0};
    end else begin
      for (int unsigned p = 0; p < Ports; p++) load_valid_q[p] <= !wiping && load_valid_i[p];
    end
  end

  always_ff @(posedge clk_i) begin
    load_context_q <= load_context_i;
    load_operand_q <= load_operand_i;
    load_index_q   <= load_index_i;
    for (int unsigned p = 0; p < Ports; p++) load_data_q[p] <= wiping ? '0 : load_data_i[p];
  end

  // Starts are delayed with the words so that the counts see both in order
  logic                  start_q;
  logic                  start_context_q;
  core_op_e              start_op_q;
  logic     [WordsW-1:0] start_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q         <= 1'b0;
      start_context_q <= 1'b0;
      start_op_q      <= CO_NPRIME;
      start_words_q   <= '0;
    end else begin
      start_q         <= !wiping && start_i;
      start_context_q <= start_context_i;
      start_op_q      <= start_op_i;
      start_words_q   <= start_words_i;
    end
  end

  // ===========================================================================
  // Operand files: A (and D), B (and T), N
  // ===========================================================================

  logic              final_write_valid[Groups];
  logic [EntryW-1:0] final_write_entry[Groups];
  logic [DigitW-1:0] final_sum        [Groups];
  logic [DigitW-1:0] final_difference [Groups];
  logic [EntryW-1:0] a_entry          [     2];
  logic [EntryW-1:0] a_ahead_entry    [     2];
  logic [EntryW-1:0] n_entry          [     2];
  logic [EntryW-1:0] b_entry          [     2];
  logic [EntryW-1:0] final_n_entry    [Groups];
  logic [EntryW-1:0] pair_entry;
  logic [DigitW-1:0] a_data           [     2] [Groups];
  logic [DigitW-1:0] a_ahead_data     [     2] [Groups];
  logic [DigitW-1:0] n_data           [     2] [Groups];
  logic [DigitW-1:0] final_n          [Groups];
  logic [DigitW-1:0] b_data           [     2] [Groups];
  logic [DigitW-1:0] a_pair_data      [Groups] [     2];
  logic [DigitW-1:0] b_pair_data      [Groups] [     2];

  pri_mont_half_operands #(
      .DigitW   (DigitW),
      .Groups   (Groups),
      .MaxDigits(MaxDigits)
  ) u_operands (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wipe_i            (wiping),
      .load_valid_i      (load_valid_q),
      .load_context_i    (load_context_q),
      .load_operand_i    (load_operand_q),
      .load_index_i      (load_index_q),
      .load_data_i       (load_data_q),
      .final_valid_i     (final_write_valid),
      .final_entry_i     (final_write_entry),
      .final_sum_i       (final_sum),
      .final_difference_i(final_difference),
      .a_entry_i         (a_entry),
      .a_ahead_entry_i   (a_ahead_entry),
      .n_entry_i         (n_entry),
      .b_entry_i         (b_entry),
      .final_n_entry_i   (final_n_entry),
      .a_data_o          (a_data),
      .a_ahead_data_o    (a_ahead_data),
      .n_data_o          (n_data),
      .b_data_o          (b_data),
      .final_n_o         (final_n),
      .pair_entry_i      (pair_entry),
      .a_pair_data_o     (a_pair_data),
      .b_pair_data_o     (b_pair_data)
  );

  // ===========================================================================
  // Context sequencers
  // ===========================================================================

  logic                      request            [2];
  logic                      lock               [2];
  logic                      late               [2];
  logic       [  DigitW-1:0] m_digits           [2] [K];
  issue_tag_t                tag                [2];
  logic       [  DigitW-1:0] digits             [2] [K];
  logic       [  BlockW-1:0] factor_x           [2];
  logic       [  BlockW-1:0] factor_y           [2];
  logic                      grant              [2];
  logic       [         6:0] row_cycle          [2];
  logic       [         6:0] ahead_cycle        [2];
  logic                      ahead              [2];
  logic       [  WordsW-1:0] words              [2];
  logic                      final_ctx          [2];
  logic       [         3:0] seq_state          [2];
  logic       [         3:0] seq_state_n        [2];
  logic                      context_done       [2];
  logic                      context_busy       [2];

  logic                      low_valid;
  logic                      low_context;
  logic       [  BlockW-1:0] low_sum_a;
  logic       [  BlockW-1:0] low_sum_b;
  logic                      low_sum_valid;
  logic                      low_sum_soon;
  logic                      block_result_soon;
  logic       [  BlockW-1:0] low_sum;
  logic                      block_result_valid;
  logic       [  BlockW-1:0] block_result;
  logic                      short_valid;
  logic                      short_context;
  logic       [  DigitW-1:0] short_value;
  logic                      final_valid;
  logic                      final_context;
  logic                      final_select;
  logic                      out_done           [2];

  logic       [  SumLat-1:0] low_context_q;
  logic       [BlockLat-1:0] block_context_q;
  logic                      block_context;

  for (genvar c = 0; c < 2; c++) begin : g_context
    logic load_valid[Ports];

    always_comb begin
      for (int unsigned p = 0; p < Ports; p++) begin
        load_valid[p] = load_valid_q[p] && load_context_q == c;
      end
    end

    pri_mont_half_seq #(
        .DigitW     (DigitW),
        .BlockDigits(K),
        .Lanes      (Lanes),
        .MaxDigits  (MaxDigits),
        .ContextId  (c[0])
    ) u_seq (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .wipe_i        (wiping),
        .start_i       (start_q && start_context_q == c),
        .start_op_i    (start_op_q),
        .start_words_i (start_words_q),
        .load_valid_i  (load_valid),
        .load_operand_i(load_operand_q),
        .load_index_i  (load_index_q),
        .load_data_i   (load_data_q),
        .request_o     (request[c]),
        .lock_o        (lock[c]),
        .late_o        (late[c]),
        .tag_o         (tag[c]),
        .digits_o      (digits[c]),
        .factor_x_o    (factor_x[c]),
        .factor_y_o    (factor_y[c]),
        .m_digits_o    (m_digits[c]),
        .cycle_o       (row_cycle[c]),
        .ahead_cycle_o (ahead_cycle[c]),
        .ahead_o       (ahead[c]),
        .grant_i       (grant[c]),
        .b_entry_o     (b_entry[c]),
        .b_data_i      (b_data[c]),
        .low_valid_i   (low_sum_valid && low_context_q[SumLat-1] == c),
        .low_soon_i    (low_sum_soon && low_context_q[SumLat-2] == c),
        .low_i         (low_sum),
        .block_valid_i (block_result_valid && block_context == c),
        .block_soon_i  (block_result_soon && block_context_q[BlockLat-2] == c),
        .block_i       (block_result),
        .short_valid_i (short_valid && short_context == c),
        .short_i       (short_value),
        .final_valid_i (final_valid && final_context == c),
        .out_done_i    (out_done[c]),
        .words_o       (words[c]),
        .final_o       (final_ctx[c]),
        .busy_o        (context_busy[c]),
        .done_o        (context_done[c]),
        .state_o       (seq_state[c]),
        .state_n_o     (seq_state_n[c])
    );
  end

  // ===========================================================================
  // Issue and lanes
  // ===========================================================================

  issue_tag_t                read_tag;
  issue_tag_t                arrive;
  logic       [2*DigitW-1:0] products            [        Lanes];
  logic                      block_valid;
  logic                      block_context_issue;
  logic                      block_newton_unused;
  logic                      block_addend;
  logic       [2*DigitW-1:0] block_products      [FirstProducts];
  logic       [2*DigitW-1:0] late_products       [        LateW];

  pri_mont_half_issue #(
      .DigitW     (DigitW),
      .BlockDigits(K),
      .Lanes      (Lanes),
      .MaxDigits  (MaxDigits)
  ) u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wipe_i          (wiping),
      .request_i       (request),
      .lock_i          (lock),
      .late_i          (late),
      .tag_i           (tag),
      .digits_i        (digits),
      .factor_x_i      (factor_x),
      .factor_y_i      (factor_y),
      .m_digits_i      (m_digits),
      .words_i         (words),
      .cycle_i         (row_cycle),
      .ahead_cycle_i   (ahead_cycle),
      .ahead_i         (ahead),
      .grant_o         (grant),
      .a_entry_o       (a_entry),
      .a_ahead_entry_o (a_ahead_entry),
      .n_entry_o       (n_entry),
      .a_data_i        (a_data),
      .a_ahead_data_i  (a_ahead_data),
      .n_data_i        (n_data),
      .read_tag_o      (read_tag),
      .arrive_o        (arrive),
      .products_o      (products),
      .block_valid_o   (block_valid),
      .block_context_o (block_context_issue),
      .block_newton_o  (block_newton_unused),
      .block_addend_o  (block_addend),
      .block_products_o(block_products),
      .late_products_o (late_products),
      .short_valid_o   (short_valid),
      .short_context_o (short_context),
      .short_o         (short_value)
  );

  // ===========================================================================
  // Column sums
  // ===========================================================================

  logic              next_valid;
  logic              next_context;
  logic [       6:0] next_index     [Groups];
  logic              retire_valid;
  logic              retire_context;
  logic              retire_keep    [Groups];
  logic [       6:0] retire_index   [Groups];
  logic [DigitW-1:0] retire_word    [Groups];
  logic [CarryW-1:0] retire_carry   [Groups];
  logic              retire_bump    [Groups];

  pri_mont_half_accum #(
      .DigitW     (DigitW),
      .BlockDigits(K),
      .Lanes      (Lanes),
      .MaxDigits  (MaxDigits),
      .SumEntries (SumEntries),
      .CarryW     (CarryW)
  ) u_accum (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wipe_i          (wiping),
      .words_i         (words),
      .read_tag_i      (read_tag),
      .arrive_i        (arrive),
      .products_i      (products),
      .low_valid_o     (low_valid),
      .low_context_o   (low_context),
      .low_sum_a_o     (low_sum_a),
      .low_sum_b_o     (low_sum_b),
      .next_valid_o    (next_valid),
      .next_context_o  (next_context),
      .next_index_o    (next_index),
      .retire_valid_o  (retire_valid),
      .retire_context_o(retire_context),
      .retire_keep_o   (retire_keep),
      .retire_index_o  (retire_index),
      .retire_word_o   (retire_word),
      .retire_carry_o  (retire_carry),
      .retire_bump_o   (retire_bump)
  );

  // ===========================================================================
  // Low sum and block products
  // ===========================================================================

  pri_mont_quotient #(
      .DigitW       (DigitW),
      .BlockDigits  (K),
      .FirstProducts(FirstProducts),
      .StageLevels  (4)
  ) u_quotient (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sum_valid_i   (low_valid && !wiping),
      .sum_a_i       (low_sum_a),
      .sum_b_i       (low_sum_b),
      .sum_valid_o   (low_sum_valid),
      .sum_soon_o    (low_sum_soon),
      .sum_o         (low_sum),
      .prod_valid_i  (block_valid && !wiping),
      .prod_i        (block_products),
      .late_i        (late_products),
      .addend_i      (block_addend ? BlockW'(2) : '0),
      .result_valid_o(block_result_valid),
      .result_soon_o (block_result_soon),
      .result_o      (block_result)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_context_q   <= '0;
      block_context_q <= '0;
    end else begin
      low_context_q   <= {low_context_q[SumLat-2:0], low_context};
      block_context_q <= {block_context_q[BlockLat-2:0], block_context_issue};
    end
  end

  assign block_context = block_context_q[BlockLat-1];

  // ===========================================================================
  // Resolve and subtract
  // ===========================================================================

  pri_mont_half_final #(
      .DigitW   (DigitW),
      .Groups   (Groups),
      .MaxDigits(MaxDigits),
      .CarryW   (CarryW)
  ) u_final (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wipe_i          (wiping),
      .words_i         (words),
      .next_valid_i    (next_valid),
      .next_context_i  (next_context),
      .next_index_i    (next_index),
      .n_entry_o       (final_n_entry),
      .n_data_i        (final_n),
      .retire_valid_i  (retire_valid),
      .retire_context_i(retire_context),
      .retire_keep_i   (retire_keep),
      .retire_index_i  (retire_index),
      .retire_word_i   (retire_word),
      .retire_carry_i  (retire_carry),
      .retire_bump_i   (retire_bump),
      .write_valid_o   (final_write_valid),
      .write_entry_o   (final_write_entry),
      .sum_o           (final_sum),
      .difference_o    (final_difference),
      .final_valid_o   (final_valid),
      .final_context_o (final_context),
      .final_select_o  (final_select)
  );

  // ===========================================================================
  // Result words
  // ===========================================================================

  logic            select_q          [2];
  logic            out_take;
  logic            out_last;
  logic            out_start;
  logic            out_start_context;
  logic [RowW-1:0] out_rows;

  typedef struct packed {
    logic            active;
    logic            context_id;
    logic [RowW-1:0] row;
  } out_state_t;

  out_state_t out_q, out_d;
  (* keep *)logic [6:0] out_n_q;
  logic       out_last_d;
  logic       out_last_q;
  logic [1:0] out_last_context_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '{default: '0};
    end else if (wiping) begin
      select_q <= '{default: '0};
    end else if (final_valid) begin
      select_q[final_context] <= final_select;
    end
  end

  always_comb begin
    out_start_context = !final_ctx[0];
    out_start         = !out_q.active && (final_ctx[0] || final_ctx[1]);
    out_rows          = RowW'((32'(words[out_q.context_id]) + Ports - 1) / Ports);
    out_take          = out_q.active && result_ready_i;
    out_last          = out_q.row == out_rows - 1'b1;
    pair_entry        = EntryW'((out_q.context_id ? Entries / 2 : 0) + 2 * 32'(out_q.row));
    out_d             = out_q;
    if (out_start) begin
      out_d      = '{active: 1'b1, context_id: out_start_context, row: '0};
      pair_entry = EntryW'(out_start_context ? Entries / 2 : 0);
    end else if (out_take) begin
      pair_entry = EntryW'(32'(pair_entry) + 2);
      if (out_last) begin
        out_d.active = 1'b0;
      end else begin
        out_d.row = out_q.row + 1'b1;
      end
    end
    if (wiping) out_d = '0;
  end

  // The last row of a result is flagged from a register, because the front
  // end's launch decision follows it in the same cycle. Each context has a
  // flag of its own as well, so that the front end takes it from a register
  // that drives nothing else in the half.
  assign out_last_d = out_d.active &&
      32'(out_d.row) == (32'(words[out_d.context_id]) + Ports - 1) / Ports - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q              <= '0;
      out_n_q            <= '1;
      out_last_q         <= 1'b0;
      out_last_context_q <= '0;
    end else begin
      out_q                 <= out_d;
      out_n_q               <= ~7'(out_d);
      out_last_q            <= out_last_d;
      out_last_context_q[0] <= out_last_d && !out_d.context_id;
      out_last_context_q[1] <= out_last_d && out_d.context_id;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      logic [DigitW-1:0] word;
      word = select_q[out_q.context_id] ? a_pair_data[p%Groups][p/Groups] :
          b_pair_data[p%Groups][p/Groups];
      result_data_o[p] = (Ports * 32'(out_q.row) + p < 32'(words[out_q.context_id])) ? word : '0;
    end
    out_done[0] = out_take && out_last && !out_q.context_id;
    out_done[1] = out_take && out_last && out_q.context_id;
  end

  assign result_valid_o   = out_q.active;
  assign result_context_o = out_q.context_id;
  assign result_index_o   = IndexW'(Ports * 32'(out_q.row));
  assign result_last_o    = out_last_q;
  assign last_context_o   = out_last_context_q;

  // ===========================================================================
  // Status and state copies
  // ===========================================================================

  logic wipe_flag_q;
  (* keep *)logic wipe_flag_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wipe_flag_q   <= 1'b0;
      wipe_flag_n_q <= 1'b1;
    end else begin
      wipe_flag_q   <= wiping;
      wipe_flag_n_q <= !wiping;
    end
  end

  assign done_o = {context_done[1], context_done[0]};
  assign busy_o = {
    context_busy[1] || (start_q && start_context_q),
    context_busy[0] || (start_q && !start_context_q)
  };
  assign idle_o = !wiping && !context_busy[0] && !context_busy[1];
  // A row count wider than the field is cut to its low bits
  assign state_o = {wipe_flag_q, 7'(out_q), seq_state[1], seq_state[0]};
  assign state_n_o = {wipe_flag_n_q, out_n_q, seq_state_n[1], seq_state_n[0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [4*DigitW+IndexW:0] result_payload;

  assign result_payload = {
    result_context_o,
    result_index_o,
    result_data_o[0],
    result_data_o[1],
    result_data_o[2],
    result_data_o[3]
  };

  // A wipe drops the words on offer
  logic result_check;
  assign result_check = rst_ni && !wiping;

  // Written with $past so that the formal front end reads them as well
  `PRI_ASSERT(HalfResultHold, !$past(result_valid_o && !result_ready_i) || result_valid_o, clk_i,
              result_check)
  `PRI_ASSERT(HalfResultStable, !$past(result_valid_o && !result_ready_i)
              || result_payload == $past(result_payload), clk_i, result_check)
  `PRI_ASSERT(HalfStateCopy, state_o == ~state_n_o)
  `PRI_ASSERT(HalfResultLast, result_last_o == (result_valid_o && out_last))
  `PRI_ASSERT(HalfResultLastContext,
              last_context_o == (result_last_o ? (result_context_o ? 2'b10 : 2'b01) : 2'b00))
  `PRI_ASSERT(HalfStartFree, !start_i || wiping || !busy_o[start_context_i])
  `PRI_ASSERT(HalfContextOneWords,
              !start_i || !start_context_i || 32'(start_words_i) <= MaxDigits / 4)
  `PRI_ASSERT(HalfNoLoadInWipe, !(wipe_count_q != '0 && !wipe_i && load_valid_i != '0))
  `PRI_ASSERT(HalfResultOnlyFinal, !result_valid_o || final_ctx[out_q.context_id])
  `PRI_ASSERT(HalfWipeBound, 32'(wipe_count_q) <= WipeCycles)

endmodule
