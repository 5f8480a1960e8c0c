// =============================================================================
// pri_mont_half_accum.sv : column sums and running sums of two contexts
// =============================================================================

`include "pri_assert.svh"

module pri_mont_half_accum
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW      = 64,
    parameter  int unsigned BlockDigits = 4,
    parameter  int unsigned Lanes       = 8,
    parameter  int unsigned MaxDigits   = 64,
    parameter  int unsigned SumEntries  = 36,
    parameter  int unsigned CarryW      = 4,
    localparam int unsigned Groups      = Lanes / BlockDigits,
    localparam int unsigned WordsW      = $clog2(MaxDigits + 1)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                wipe_i,
    input  logic       [            WordsW-1:0] words_i         [     2],
    // lane results and their tags
    input  issue_tag_t                          read_tag_i,
    input  issue_tag_t                          arrive_i,
    input  logic       [          2*DigitW-1:0] products_i      [ Lanes],
    // low columns of an A pass, redundant
    output logic                                low_valid_o,
    output logic                                low_context_o,
    output logic       [BlockDigits*DigitW-1:0] low_sum_a_o,
    output logic       [BlockDigits*DigitW-1:0] low_sum_b_o,
    // columns of the last M*N pass, after the shift, and their indices a cycle ahead
    output logic                                next_valid_o,
    output logic                                next_context_o,
    output logic       [                   6:0] next_index_o    [Groups],
    output logic                                retire_valid_o,
    output logic                                retire_context_o,
    output logic                                retire_keep_o   [Groups],
    output logic       [                   6:0] retire_index_o  [Groups],
    output logic       [            DigitW-1:0] retire_word_o   [Groups],
    output logic       [            CarryW-1:0] retire_carry_o  [Groups],
    output logic                                retire_bump_o   [Groups]
);

  localparam int unsigned K = BlockDigits;
  localparam int unsigned Terms = 2 * K + 2;
  localparam int unsigned VecW = DigitW + CarryW;
  localparam int unsigned EntryW = $clog2(SumEntries);
  localparam int unsigned ColumnLat = column_latency(Terms, 3);
  localparam int unsigned History = (K + Groups - 1) / Groups;
  localparam int unsigned SumBase1 = SumEntries / 2;
  localparam issue_tag_t IdleTag = '0;
  localparam int unsigned CycleW = $bits(IdleTag.cycle);
  // Port 0 serves the issued rows, port 1 + c the tail rows of context c
  localparam int unsigned SumPorts = 3;

  typedef logic [Lanes-1:0][2*DigitW-1:0] row_t;
  typedef logic [Terms-1:0][VecW-1:0] column_terms_t;

  // Row offset and group of the word that lane t adds to column j
  function automatic int unsigned back_of(int signed offset);
    return (offset >= 0) ? 0 : (-offset + Groups - 1) / Groups;
  endfunction

  function automatic int unsigned group_of(int signed offset);
    return 32'(offset + int'(back_of(offset) * Groups));
  endfunction

  // The functions below read only some fields of a tag
  /* verilator lint_off UNUSEDSIGNAL */
  // The A pass of the next block may issue between the M*N cycles of a
  // context, so each pass keeps its own product rows and carry
  function automatic logic pass_of(issue_tag_t row);
    return row.kind == IK_MN;
  endfunction

  function automatic logic [CycleW-1:0] operand_cycles(logic [WordsW-1:0] size);
    return CycleW'((32'(size) + Groups - 1) / Groups);
  endfunction

  function automatic logic [CycleW-1:0] pass_cycles(logic [WordsW-1:0] size);
    return CycleW'((32'(size) + K + Groups) / Groups);
  endfunction

  // Last operand cycle of a pass whose top columns retire on the tail adders
  function automatic logic tail_follows(issue_tag_t row, logic [WordsW-1:0] size);
    return row.valid && (row.kind == IK_A || (row.kind == IK_MN && !row.last)) &&
        row.cycle == operand_cycles(size) - 1'b1;
  endfunction

  // Whether the old word and carry of column j of a row count. After an M*N
  // pass nothing above word s is set, and older entries there are stale.
  function automatic logic old_in(issue_tag_t row, logic [WordsW-1:0] size, int unsigned j);
    logic [7:0] index;
    index = 8'(Groups * 32'(row.cycle) + j);
    return (row.kind == IK_MN) || (!row.first && 32'(index) <= 32'(size));
  endfunction

  // Old word and carry of column j of a row, then the product halves of the
  // row and of the rows before it that fall on the column
  function automatic column_terms_t row_terms(issue_tag_t row, logic old_valid, int unsigned j,
                                              logic [VecW-1:0] old, row_t current,
                                              row_t [History-1:0] past);
    column_terms_t terms;
    terms[0] = old_valid ? VecW'(old[DigitW-1:0]) : '0;
    terms[1] = old_valid ? VecW'(old[VecW-1:DigitW]) : '0;
    for (int unsigned t = 0; t < K; t++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        int signed                  offset;
        int unsigned                back;
        logic        [2*DigitW-1:0] product;
        offset  = int'(j) - int'(t) - int'(half);
        back    = back_of(offset);
        product = '0;
        if (back == 0) begin
          product = current[group_of(offset)*K+t];
        end else if (32'(row.cycle) >= back) begin
          product = past[back-1][group_of(offset)*K+t];
        end
        terms[2+2*t+half] = VecW'(product[half*DigitW+:DigitW]);
      end
    end
    return terms;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Running sum files, one entry holds a word and its carry in
  // ===========================================================================

  logic              sum_write_valid[Groups][SumPorts];
  logic [EntryW-1:0] sum_write_entry[Groups][SumPorts];
  logic [  VecW-1:0] sum_write_data [Groups][SumPorts];
  logic [EntryW-1:0] sum_read_entry [Groups][SumPorts];
  logic [  VecW-1:0] sum_old        [Groups][SumPorts];

  pri_mont_half_sums #(
      .Width  (VecW),
      .Groups (Groups),
      .Entries(SumEntries),
      .Ports  (SumPorts)
  ) u_sums (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wipe_i       (wipe_i),
      .write_valid_i(sum_write_valid),
      .write_entry_i(sum_write_entry),
      .write_data_i (sum_write_data),
      .read_entry_i (sum_read_entry),
      .old_o        (sum_old)
  );

  function automatic logic [EntryW-1:0] sum_entry(logic context_id, int unsigned offset);
    return EntryW'((context_id ? SumBase1 : 0) + offset);
  endfunction

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      sum_read_entry[g][0] = sum_entry(read_tag_i.context_id, 32'(read_tag_i.cycle));
    end
  end

  // ===========================================================================
  // Column terms
  // ===========================================================================

  logic pass_valid;
  assign pass_valid = arrive_i.valid && (arrive_i.kind == IK_A || arrive_i.kind == IK_MN);

  row_t               products;
  row_t [History-1:0] history_q[     2][    2];
  logic [   VecW-1:0] terms    [Groups][Terms];

  always_comb begin
    for (int unsigned l = 0; l < Lanes; l++) products[l] = products_i[l];
  end

  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      history_q <= '{default: '0};
    end else if (pass_valid) begin
      history_q[arrive_i.context_id][pass_of(arrive_i)][0] <= products;
      for (int unsigned h = 1; h < History; h++) begin
        history_q[arrive_i.context_id][pass_of(arrive_i)][h] <=
            history_q[arrive_i.context_id][pass_of(arrive_i)][h-1];
      end
    end
  end

  // Old words of the next row to arrive, decided as its tag is read, so the
  // size compare stays off the column trees
  logic old_in_q[Groups];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_in_q <= '{default: 1'b0};
    end else begin
      for (int unsigned j = 0; j < Groups; j++) begin
        old_in_q[j] <= old_in(read_tag_i, words_i[read_tag_i.context_id], j);
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < Groups; j++) begin
      column_terms_t column;
      column = row_terms(
        arrive_i,
        old_in_q[j],
        j,
        sum_old[j][0],
        products,
        history_q[arrive_i.context_id][pass_of(
          arrive_i)]
      );
      for (int unsigned i = 0; i < Terms; i++) terms[j][i] = pass_valid ? column[i] : '0;
    end
  end

  logic [Groups-1:0][DigitW-1:0] column_word;
  logic [Groups-1:0][CarryW-1:0] column_carry;
  logic [  VecW-1:0]             vector_sum   [Groups];
  logic [  VecW-1:0]             vector_carry [Groups];

  for (genvar j = 0; j < Groups; j++) begin : g_column
    pri_mont_column #(
        .Terms      (Terms),
        .DigitW     (DigitW),
        .CarryW     (CarryW),
        .StageLevels(3)
    ) u_column (
        .clk_i         (clk_i),
        .terms_i       (terms[j]),
        .word_o        (column_word[j]),
        .carry_o       (column_carry[j]),
        .vector_sum_o  (vector_sum[j]),
        .vector_carry_o(vector_carry[j])
    );
  end

  issue_tag_t column_tag_q[ColumnLat];
  issue_tag_t retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_tag_q <= '{default: IdleTag};
    end else begin
      column_tag_q[0] <= (wipe_i || !pass_valid) ? '0 : arrive_i;
      for (int unsigned i = 1; i < ColumnLat; i++) begin
        column_tag_q[i] <= wipe_i ? '0 : column_tag_q[i-1];
      end
    end
  end

  issue_tag_t next;

  assign retire = column_tag_q[ColumnLat-1];
  assign next   = column_tag_q[ColumnLat-2];

  // ===========================================================================
  // Retire: shift, carry chain, dropped columns
  // ===========================================================================

  logic [CarryW-1:0] pending_q        [     2] [2];
  logic              nonzero_q        [     2] [2];
  logic [CarryW-1:0] keep_carry_unused[Groups];
  logic [CarryW-1:0] keep_base        [Groups];
  logic              keep_bump        [Groups];
  logic              keep             [Groups];
  logic [       7:0] keep_index       [Groups];
  logic [CarryW-1:0] row_carry;
  logic              row_nonzero;
  logic [CarryW-1:0] carry_next_q;
  logic              nonzero_next_q;
  logic              sum_valid_0      [Groups];
  logic [EntryW-1:0] sum_entry_0      [Groups];
  logic [  VecW-1:0] sum_data_0       [Groups];

  pri_mont_half_retire #(
      .DigitW    (DigitW),
      .CarryW    (CarryW),
      .Groups    (Groups),
      .SumEntries(SumEntries)
  ) u_retire (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wipe_i        (wipe_i),
      .next_i        (column_tag_q[ColumnLat-2]),
      .retire_i      (retire),
      .carry_i       (carry_next_q),
      .nonzero_i     (nonzero_next_q),
      .column_word_i (column_word),
      .column_carry_i(column_carry),
      .keep_o        (keep),
      .index_o       (keep_index),
      .carry_o       (keep_carry_unused),
      .carry_base_o  (keep_base),
      .carry_bump_o  (keep_bump),
      .row_carry_o   (row_carry),
      .row_nonzero_o (row_nonzero),
      .write_valid_o (sum_valid_0),
      .write_entry_o (sum_entry_0),
      .write_data_o  (sum_data_0)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '{default: '0};
      nonzero_q <= '{default: '0};
    end else if (wipe_i) begin
      pending_q <= '{default: '0};
      nonzero_q <= '{default: '0};
    end else if (retire.valid) begin
      pending_q[retire.context_id][pass_of(retire)] <= row_carry;
      nonzero_q[retire.context_id][pass_of(retire)] <= row_nonzero;
    end
  end

  // The carry into the next retiring row is chosen a cycle ahead, to keep
  // the context select off the carry chain. The row retiring now goes around
  // the pending registers that it writes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_next_q   <= '0;
      nonzero_next_q <= 1'b0;
    end else if (wipe_i || next.cycle == '0) begin
      carry_next_q   <= '0;
      nonzero_next_q <= 1'b0;
    end else if (retire.valid && retire.context_id == next.context_id && pass_of(
            retire
        ) == pass_of(
            next
        )) begin
      carry_next_q   <= row_carry;
      nonzero_next_q <= row_nonzero;
    end else begin
      carry_next_q   <= pending_q[next.context_id][pass_of(next)];
      nonzero_next_q <= nonzero_q[next.context_id][pass_of(next)];
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      sum_write_valid[g][0] = sum_valid_0[g];
      sum_write_entry[g][0] = sum_entry_0[g];
      sum_write_data[g][0]  = sum_data_0[g];
    end
  end

  // ===========================================================================
  // Tail rows
  // ===========================================================================

  // The top columns of a pass carry no lane operands. Each context retires
  // them on its own column adders, in the cycles after its last operand
  // cycle as if they had been issued, while the lanes serve other work. The
  // tail keeps the last rows of products and the carry of the pass.
  issue_tag_t tail_retire[2];

  for (genvar c = 0; c < 2; c++) begin : g_tail
    issue_tag_t                           read_q;
    logic       [ CycleW-1:0]             left_q;
    issue_tag_t                           arrive_q;
    row_t       [History-1:0]             past_q;
    logic       [   VecW-1:0]             tail_terms              [   Groups] [Terms];
    logic       [ Groups-1:0][DigitW-1:0] word;
    logic       [ Groups-1:0][CarryW-1:0] carry;
    issue_tag_t                           tag_q                   [ColumnLat];
    logic                                 lead;
    logic       [ CarryW-1:0]             pending_tail_q;
    logic                                 nonzero_tail_q;
    logic                                 tail_keep_unused        [   Groups];
    logic       [        7:0]             tail_index              [   Groups];
    logic       [ CarryW-1:0]             tail_carry_unused       [   Groups];
    logic       [ CarryW-1:0]             tail_base_unused        [   Groups];
    logic                                 tail_bump_unused        [   Groups];
    logic       [ CarryW-1:0]             row_carry_tail;
    logic                                 row_nonzero_tail;
    logic                                 tail_valid              [   Groups];
    logic       [ EntryW-1:0]             tail_entry              [   Groups];
    logic       [   VecW-1:0]             tail_data               [   Groups];
    logic                                 start;
    logic                                 capture;
    logic       [   VecW-1:0]             tail_vector_sum_unused  [   Groups];
    logic       [   VecW-1:0]             tail_vector_carry_unused[   Groups];

    assign start   = read_tag_i.context_id == c && tail_follows(read_tag_i, words_i[c]);
    assign capture = pass_valid && arrive_i.context_id == c && tail_follows(arrive_i, words_i[c]);

    // Row read one cycle ahead of its terms, like an issued row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q   <= IdleTag;
        left_q   <= '0;
        arrive_q <= IdleTag;
      end else if (wipe_i) begin
        read_q   <= IdleTag;
        left_q   <= '0;
        arrive_q <= IdleTag;
      end else begin
        arrive_q <= read_q;
        if (start) begin
          read_q       <= read_tag_i;
          read_q.cycle <= read_tag_i.cycle + 1'b1;
          left_q       <= pass_cycles(words_i[c]) - operand_cycles(words_i[c]) - 1'b1;
        end else if (read_q.valid) begin
          if (left_q == '0) begin
            read_q <= IdleTag;
          end else begin
            read_q.cycle <= read_q.cycle + 1'b1;
            left_q       <= left_q - 1'b1;
          end
        end
      end
    end

    always_comb begin
      for (int unsigned g = 0; g < Groups; g++) begin
        sum_read_entry[g][1+c] = sum_entry(c[0], 32'(read_q.cycle));
      end
    end

    // Old words of the next tail row, decided a cycle ahead like an issued row
    logic tail_old_q[Groups];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tail_old_q <= '{default: 1'b0};
      end else begin
        for (int unsigned j = 0; j < Groups; j++) tail_old_q[j] <= old_in(read_q, words_i[c], j);
      end
    end

    // Products of the last operand cycle and the one before, then zero rows
    always_ff @(posedge clk_i) begin
      if (wipe_i) begin
        past_q <= '0;
      end else if (capture) begin
        past_q[0] <= products;
        for (int unsigned h = 1; h < History; h++) begin
          past_q[h] <= history_q[c][pass_of(arrive_i)][h-1];
        end
      end else if (arrive_q.valid) begin
        past_q[0] <= '0;
        for (int unsigned h = 1; h < History; h++) past_q[h] <= past_q[h-1];
      end
    end

    always_comb begin
      for (int unsigned j = 0; j < Groups; j++) begin
        column_terms_t column;
        column = row_terms(arrive_q, tail_old_q[j], j, sum_old[j][1+c], '0, past_q);
        for (int unsigned i = 0; i < Terms; i++) tail_terms[j][i] = arrive_q.valid ? column[i] : '0;
      end
    end

    for (genvar j = 0; j < Groups; j++) begin : g_column
      pri_mont_column #(
          .Terms      (Terms),
          .DigitW     (DigitW),
          .CarryW     (CarryW),
          .StageLevels(3)
      ) u_column (
          .clk_i         (clk_i),
          .terms_i       (tail_terms[j]),
          .word_o        (word[j]),
          .carry_o       (carry[j]),
          .vector_sum_o  (tail_vector_sum_unused[j]),
          .vector_carry_o(tail_vector_carry_unused[j])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_q <= '{default: IdleTag};
      end else begin
        tag_q[0] <= wipe_i ? IdleTag : arrive_q;
        for (int unsigned i = 1; i < ColumnLat; i++) begin
          tag_q[i] <= wipe_i ? IdleTag : tag_q[i-1];
        end
      end
    end

    // The first tail row takes the carry of the last operand row, retired in
    // the cycle before
    assign tail_retire[c] = tag_q[ColumnLat-1];
    assign lead           = tail_retire[c].cycle == operand_cycles(words_i[c]);

    pri_mont_half_retire #(
        .DigitW    (DigitW),
        .CarryW    (CarryW),
        .Groups    (Groups),
        .SumEntries(SumEntries)
    ) u_retire (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .wipe_i        (wipe_i),
        .next_i        (tag_q[ColumnLat-2]),
        .retire_i      (tail_retire[c]),
        .carry_i       (lead ? pending_q[c][pass_of(tail_retire[c])] : pending_tail_q),
        .nonzero_i     (lead ? nonzero_q[c][pass_of(tail_retire[c])] : nonzero_tail_q),
        .column_word_i (word),
        .column_carry_i(carry),
        .keep_o        (tail_keep_unused),
        .index_o       (tail_index),
        .carry_o       (tail_carry_unused),
        .carry_base_o  (tail_base_unused),
        .carry_bump_o  (tail_bump_unused),
        .row_carry_o   (row_carry_tail),
        .row_nonzero_o (row_nonzero_tail),
        .write_valid_o (tail_valid),
        .write_entry_o (tail_entry),
        .write_data_o  (tail_data)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_tail_q <= '0;
        nonzero_tail_q <= 1'b0;
      end else if (wipe_i) begin
        pending_tail_q <= '0;
        nonzero_tail_q <= 1'b0;
      end else if (tail_retire[c].valid) begin
        pending_tail_q <= row_carry_tail;
        nonzero_tail_q <= row_nonzero_tail;
      end
    end

    always_comb begin
      for (int unsigned g = 0; g < Groups; g++) begin
        sum_write_valid[g][1+c] = tail_valid[g];
        sum_write_entry[g][1+c] = tail_entry[g];
        sum_write_data[g][1+c]  = tail_data[g];
      end
    end

    `PRI_ASSERT(AccumTailIdle, !start || !read_q.valid)
    for (genvar j = 0; j < Groups; j++) begin : g_tail_old
      `PRI_ASSERT(AccumTailOldAhead, !arrive_q.valid || tail_old_q[j] == old_in(
                  arrive_q, words_i[c], j))
    end
    `PRI_ASSERT(AccumTailAbove,
                !tail_retire[c].valid || tail_retire[c].kind == IK_MN || 32'(tail_index[0]) >= K)
  end

  // ===========================================================================
  // Low columns of an A pass
  // ===========================================================================

  // The low sum takes the two tree vectors of each low column, a cycle before
  // the column word resolves, so the quotient loop does not wait for the
  // column adders. The carry out of a column is then part of the block sum,
  // and the low columns of an A pass take no carry from below.
  localparam int unsigned LowRows = (K + Groups - 1) / Groups;
  localparam int unsigned VectorLat = ColumnLat - 2;
  localparam int unsigned BlockW = K * DigitW;

  issue_tag_t vector_tag;
  logic       low_row;
  logic       low_last;

  if (VectorLat == 0) begin : g_vector_now
    assign vector_tag = pass_valid ? arrive_i : IdleTag;
  end else begin : g_vector_later
    assign vector_tag = column_tag_q[VectorLat-1];
  end

  assign low_row  = vector_tag.valid && vector_tag.kind == IK_A && 32'(vector_tag.cycle) < LowRows;
  assign low_last = low_row && 32'(vector_tag.cycle) == LowRows - 1;

  logic [VecW-1:0] low_sum_q  [2][K];
  logic [VecW-1:0] low_carry_q[2][K];

  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      low_sum_q   <= '{default: '0};
      low_carry_q <= '{default: '0};
    end else if (low_row && !low_last) begin
      for (int unsigned j = 0; j < Groups; j++) begin
        if (Groups * 32'(vector_tag.cycle) + j < K) begin
          low_sum_q[vector_tag.context_id][Groups*32'(vector_tag.cycle)+j]   <= vector_sum[j];
          low_carry_q[vector_tag.context_id][Groups*32'(vector_tag.cycle)+j] <= vector_carry[j];
        end
      end
    end
  end

  // Four aligned vectors, the low words and the top bits of each column
  // moved to the column above, reduced to two by two carry-save levels
  always_comb begin
    logic [  VecW-1:0] low_column_sum  [K];
    logic [  VecW-1:0] low_column_carry[K];
    logic [BlockW-1:0] words_sum;
    logic [BlockW-1:0] words_carry;
    logic [BlockW-1:0] tops_sum;
    logic [BlockW-1:0] tops_carry;
    logic [BlockW-1:0] first_sum;
    logic [BlockW-1:0] first_carry;
    low_column_sum   = low_sum_q[vector_tag.context_id];
    low_column_carry = low_carry_q[vector_tag.context_id];
    for (int unsigned j = 0; j < Groups; j++) begin
      if (Groups * (LowRows - 1) + j < K) begin
        low_column_sum[Groups*(LowRows-1)+j]   = vector_sum[j];
        low_column_carry[Groups*(LowRows-1)+j] = vector_carry[j];
      end
    end
    words_sum   = '0;
    words_carry = '0;
    tops_sum    = '0;
    tops_carry  = '0;
    for (int unsigned k = 0; k < K; k++) begin
      words_sum[DigitW*k+:DigitW]   = low_column_sum[k][DigitW-1:0];
      words_carry[DigitW*k+:DigitW] = low_column_carry[k][DigitW-1:0];
      if (k + 1 < K) begin
        tops_sum[DigitW*(k+1)+:CarryW]   = low_column_sum[k][VecW-1:DigitW];
        tops_carry[DigitW*(k+1)+:CarryW] = low_column_carry[k][VecW-1:DigitW];
      end
    end
    first_sum = words_sum ^ words_carry ^ tops_sum;
    first_carry = ((words_sum & words_carry) | (words_sum & tops_sum) |
                   (words_carry & tops_sum)) << 1;
    low_sum_a_o = first_sum ^ first_carry ^ tops_carry;
    low_sum_b_o = ((first_sum & first_carry) | (first_sum & tops_carry) |
                   (first_carry & tops_carry)) << 1;
  end

  assign low_valid_o   = low_last;
  assign low_context_o = vector_tag.context_id;

  // ===========================================================================
  // Columns of the last M*N pass
  // ===========================================================================


  logic unused_tags;
  assign unused_tags = ^{retire.first, retire.newton, retire.addend, retire.last, next.first,
                         next.newton, next.addend, vector_tag.first, vector_tag.last,
                         vector_tag.shift, vector_tag.newton, vector_tag.addend};

  always_comb begin
    next_valid_o   = next.valid && next.kind == IK_MN && next.last;
    next_context_o = next.context_id;
    for (int unsigned j = 0; j < Groups; j++) begin
      next_index_o[j] = 7'(Groups * 32'(next.cycle) + j - 32'(next.shift));
    end
  end

  always_comb begin
    retire_valid_o   = retire.valid && retire.kind == IK_MN && retire.last;
    retire_context_o = retire.context_id;
    for (int unsigned j = 0; j < Groups; j++) begin
      retire_keep_o[j]  = keep[j];
      retire_index_o[j] = keep_index[j][6:0];
      retire_word_o[j]  = column_word[j];
      retire_carry_o[j] = keep_base[j];
      retire_bump_o[j]  = keep_bump[j];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Pending carry as the retiring row would read it
  logic [CarryW-1:0] carry_read;
  logic              nonzero_read;

  assign carry_read = (retire.cycle == '0) ? '0 : pending_q[retire.context_id][pass_of(retire)];
  assign nonzero_read = (retire.cycle == '0) ? 1'b0 : nonzero_q[retire.context_id][pass_of(retire)];

  // The low sum of a context is taken from its low rows in order
  logic [LowRows-1:0] low_seen_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_seen_q <= '{default: '0};
    end else if (wipe_i) begin
      low_seen_q <= '{default: '0};
    end else if (low_row) begin
      low_seen_q[vector_tag.context_id] <= low_last ? '0 :
          (low_seen_q[vector_tag.context_id] | (LowRows'(1) << vector_tag.cycle));
    end
  end

  `PRI_ASSERT(
      AccumLowRowsInOrder,
      !low_row || low_seen_q[vector_tag.context_id] == (LowRows'(1) << vector_tag.cycle) - 1'b1)
  `PRI_ASSERT(AccumCarryAhead, carry_next_q == carry_read && nonzero_next_q == nonzero_read)
  for (genvar j = 0; j < Groups; j++) begin : g_old
    `PRI_ASSERT(AccumOldAhead, !pass_valid || old_in_q[j] == old_in(
                arrive_i, words_i[arrive_i.context_id], j))
  end
  `PRI_ASSERT(AccumPassOnly, !retire.valid || retire.kind == IK_A || retire.kind == IK_MN)
  `PRI_ASSERT(AccumShiftOnReduce, !retire.valid || retire.kind == IK_MN || retire.shift == '0)

endmodule
