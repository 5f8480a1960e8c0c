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
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      wipe_i,
    input  logic       [  WordsW-1:0] words_i         [          2],
    // lane results and their tags
    input  issue_tag_t                read_tag_i,
    input  issue_tag_t                arrive_i,
    input  logic       [2*DigitW-1:0] products_i      [      Lanes],
    // low columns of an A pass, redundant
    output logic                      low_valid_o,
    output logic                      low_context_o,
    output logic       [  DigitW-1:0] low_word_o      [BlockDigits],
    output logic       [  CarryW-1:0] low_carry_o     [BlockDigits],
    // columns of the last M*N pass, after the shift, and their indices a cycle ahead
    output logic                      next_valid_o,
    output logic                      next_context_o,
    output logic       [         6:0] next_index_o    [     Groups],
    output logic                      retire_valid_o,
    output logic                      retire_context_o,
    output logic                      retire_keep_o   [     Groups],
    output logic       [         6:0] retire_index_o  [     Groups],
    output logic       [  DigitW-1:0] retire_word_o   [     Groups],
    output logic       [  CarryW-1:0] retire_carry_o  [     Groups]
);

  localparam int unsigned K = BlockDigits;
  localparam int unsigned Terms = 2 * K + 2;
  localparam int unsigned VecW = DigitW + CarryW;
  localparam int unsigned EntryW = $clog2(SumEntries);
  localparam int unsigned ColumnLat = column_latency(Terms, 3);
  localparam int unsigned History = (K + Groups - 1) / Groups;
  localparam int unsigned SumBase1 = SumEntries / 2;
  localparam issue_tag_t IdleTag = '0;
  localparam int unsigned DigitIdxW = (K > 1) ? $clog2(K) : 1;

  typedef logic [2*DigitW-1:0] row_t[Lanes];

  // Row offset and group of the word that lane t adds to column j
  function automatic int unsigned back_of(int signed offset);
    return (offset >= 0) ? 0 : (-offset + Groups - 1) / Groups;
  endfunction

  function automatic int unsigned group_of(int signed offset);
    return 32'(offset + int'(back_of(offset) * Groups));
  endfunction

  // ===========================================================================
  // Running sum files, one entry holds a word and its carry in
  // ===========================================================================

  logic              sum_write_valid[Groups][1];
  logic [EntryW-1:0] sum_write_entry[Groups][1];
  logic [  VecW-1:0] sum_write_data [Groups][1];
  logic [EntryW-1:0] sum_read_entry [Groups][1];
  logic [  VecW-1:0] sum_read_data  [Groups][1];

  for (genvar g = 0; g < Groups; g++) begin : g_sum
    logic [EntryW-1:0] pair_entry_unused;
    logic [  VecW-1:0] pair_data_unused  [2];

    assign pair_entry_unused = '0;

    pri_mont_half_file #(
        .Width     (VecW),
        .Entries   (SumEntries),
        .WritePorts(1),
        .ReadPorts (1)
    ) u_file (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .wipe_i       (wipe_i),
        .write_valid_i(sum_write_valid[g]),
        .write_entry_i(sum_write_entry[g]),
        .write_data_i (sum_write_data[g]),
        .read_entry_i (sum_read_entry[g]),
        .read_data_o  (sum_read_data[g]),
        .pair_entry_i (pair_entry_unused),
        .pair_data_o  (pair_data_unused)
    );
  end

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

  row_t            history_q[     2][History];
  logic [VecW-1:0] terms    [Groups][  Terms];

  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      history_q <= '{default: '0};
    end else if (pass_valid) begin
      history_q[arrive_i.context_id][0] <= products_i;
      for (int unsigned h = 1; h < History; h++) begin
        history_q[arrive_i.context_id][h] <= history_q[arrive_i.context_id][h-1];
      end
    end
  end

  always_comb begin
    logic [WordsW-1:0] words;
    logic              old_valid;
    words = words_i[arrive_i.context_id];
    for (int unsigned j = 0; j < Groups; j++) begin
      logic [7:0] index;
      index       = 8'(Groups * 32'(arrive_i.cycle) + j);
      // After an M*N pass nothing above word s is set, and older entries there are stale.
      old_valid   = (arrive_i.kind == IK_MN) || (!arrive_i.first && 32'(index) <= 32'(words));
      terms[j][0] = old_valid ? VecW'(sum_read_data[j][0][DigitW-1:0]) : '0;
      terms[j][1] = old_valid ? VecW'(sum_read_data[j][0][VecW-1:DigitW]) : '0;
      for (int unsigned t = 0; t < K; t++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          int signed                  offset;
          int unsigned                back;
          logic        [2*DigitW-1:0] product;
          offset  = int'(j) - int'(t) - int'(half);
          back    = back_of(offset);
          product = '0;
          if (back == 0) begin
            product = products_i[group_of(offset)*K+t];
          end else if (32'(arrive_i.cycle) >= back) begin
            product = history_q[arrive_i.context_id][back-1][group_of(offset)*K+t];
          end
          terms[j][2+2*t+half] = VecW'(product[half*DigitW+:DigitW]);
        end
      end
      if (!pass_valid) begin
        terms[j] = '{default: '0};
      end
    end
  end

  logic [DigitW-1:0] column_word [Groups];
  logic [CarryW-1:0] column_carry[Groups];

  for (genvar j = 0; j < Groups; j++) begin : g_column
    pri_mont_column #(
        .Terms      (Terms),
        .DigitW     (DigitW),
        .CarryW     (CarryW),
        .StageLevels(3)
    ) u_column (
        .clk_i  (clk_i),
        .terms_i(terms[j]),
        .word_o (column_word[j]),
        .carry_o(column_carry[j])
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

  assign retire = column_tag_q[ColumnLat-1];

  // ===========================================================================
  // Retire: shift, carry chain, dropped columns
  // ===========================================================================

  // Columns dropped by an M*N pass sum to 0 or to exactly the weight of the
  // block, so the new column 0 takes one more carry when any of their words or
  // carries is nonzero.
  logic [CarryW-1:0] pending_q     [     2];
  logic              nonzero_q     [     2];
  logic [CarryW-1:0] keep_carry    [Groups];
  logic              keep          [Groups];
  logic [       7:0] keep_index    [Groups];
  logic [CarryW-1:0] chain_carry;
  logic              chain_nonzero;

  always_comb begin
    logic [CarryW-1:0] carry_in;
    logic              nonzero_in;
    carry_in   = (retire.cycle == '0) ? '0 : pending_q[retire.context_id];
    nonzero_in = (retire.cycle == '0) ? 1'b0 : nonzero_q[retire.context_id];
    for (int unsigned j = 0; j < Groups; j++) begin
      int signed index;
      index         = int'(Groups * 32'(retire.cycle) + j) - int'(retire.shift);
      keep_index[j] = 8'(index);
      keep[j]       = retire.valid && index >= 0;
      keep_carry[j] = carry_in;
      if (index == 0) begin
        keep_carry[j] = carry_in + CarryW'(nonzero_in);
      end
      if (index < 0) begin
        nonzero_in = nonzero_in | (|column_word[j]) | (|carry_in);
      end
      carry_in = column_carry[j];
    end
    chain_carry   = carry_in;
    chain_nonzero = nonzero_in;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '{default: '0};
      nonzero_q <= '{default: '0};
    end else if (wipe_i) begin
      pending_q <= '{default: '0};
      nonzero_q <= '{default: '0};
    end else if (retire.valid) begin
      pending_q[retire.context_id] <= chain_carry;
      nonzero_q[retire.context_id] <= chain_nonzero;
    end
  end

  // Sum writes, crossed over when the shift is odd
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      sum_write_valid[g][0] = 1'b0;
      sum_write_entry[g][0] = '0;
      sum_write_data[g][0]  = '0;
    end
    for (int unsigned j = 0; j < Groups; j++) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        if (keep[j] && 32'(keep_index[j]) % Groups == g) begin
          sum_write_valid[g][0] = 1'b1;
          sum_write_entry[g][0] = sum_entry(retire.context_id, 32'(keep_index[j]) / Groups);
          sum_write_data[g][0]  = {keep_carry[j], column_word[j]};
        end
      end
    end
  end

  // ===========================================================================
  // Low columns of an A pass
  // ===========================================================================

  logic [DigitW-1:0] low_word_q [2][K];
  logic [CarryW-1:0] low_carry_q[2][K];
  logic              low_last;

  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      low_word_q  <= '{default: '0};
      low_carry_q <= '{default: '0};
    end else if (retire.valid && retire.kind == IK_A) begin
      for (int unsigned j = 0; j < Groups; j++) begin
        if (32'(keep_index[j]) < K) begin
          low_word_q[retire.context_id][keep_index[j][DigitIdxW-1:0]]  <= column_word[j];
          low_carry_q[retire.context_id][keep_index[j][DigitIdxW-1:0]] <= keep_carry[j];
        end
      end
    end
  end

  assign low_last = retire.valid && retire.kind == IK_A && 32'(retire.cycle) == (K - 1) / Groups;

  // The quotient sum takes each carry below the word it belongs to
  always_comb begin
    logic [DigitW-1:0] word [K];
    logic [CarryW-1:0] carry[K];
    word  = low_word_q[retire.context_id];
    carry = low_carry_q[retire.context_id];
    for (int unsigned j = 0; j < Groups; j++) begin
      if (32'(keep_index[j]) < K) begin
        word[keep_index[j][DigitIdxW-1:0]]  = column_word[j];
        carry[keep_index[j][DigitIdxW-1:0]] = keep_carry[j];
      end
    end
    for (int unsigned k = 0; k < K; k++) begin
      low_word_o[k]  = word[k];
      low_carry_o[k] = (k + 1 < K) ? carry[k+1] : '0;
    end
  end

  assign low_valid_o = low_last;

  // ===========================================================================
  // Columns of the last M*N pass
  // ===========================================================================

  issue_tag_t next;
  assign next = column_tag_q[ColumnLat-2];

  logic unused_tags;
  assign unused_tags = ^{read_tag_i, retire.first, retire.newton, retire.addend, retire.last, next.first,
                         next.newton, next.addend};
  assign low_context_o = retire.context_id;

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
      retire_carry_o[j] = keep_carry[j];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(AccumPassOnly, !retire.valid || retire.kind == IK_A || retire.kind == IK_MN)
  `PRI_ASSERT(AccumShiftOnReduce, !retire.valid || retire.kind == IK_MN || retire.shift == '0)

endmodule
