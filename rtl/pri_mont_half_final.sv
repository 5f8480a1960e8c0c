// =============================================================================
// pri_mont_half_final.sv : resolve, subtract N and select, word pairs
// =============================================================================

`include "pri_assert.svh"

module pri_mont_half_final
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW    = 64,
    parameter  int unsigned Groups    = 2,
    parameter  int unsigned MaxDigits = 64,
    parameter  int unsigned CarryW    = 4,
    localparam int unsigned Entries   = MaxDigits / Groups,
    localparam int unsigned EntryW    = $clog2(Entries),
    localparam int unsigned WordsW    = $clog2(MaxDigits + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wipe_i,
    input  logic [WordsW-1:0] words_i         [     2],
    // columns of the last M*N pass, the entries of N one cycle ahead
    input  logic              next_valid_i,
    input  logic              next_context_i,
    input  logic [       6:0] next_index_i    [Groups],
    output logic [EntryW-1:0] n_entry_o       [Groups],
    input  logic [DigitW-1:0] n_data_i        [Groups],
    input  logic              retire_valid_i,
    input  logic              retire_context_i,
    input  logic              retire_keep_i   [Groups],
    input  logic [       6:0] retire_index_i  [Groups],
    input  logic [DigitW-1:0] retire_word_i   [Groups],
    input  logic [CarryW-1:0] retire_carry_i  [Groups],
    // T and D words by group, written into the B and A files
    output logic              write_valid_o   [Groups],
    output logic [EntryW-1:0] write_entry_o   [Groups],
    output logic [DigitW-1:0] sum_o           [Groups],
    output logic [DigitW-1:0] difference_o    [Groups],
    // top word resolved, D selected when T is at least N
    output logic              final_valid_o,
    output logic              final_context_o,
    output logic              final_select_o
);

  localparam int unsigned EntryBase1 = Entries / 2;
  localparam int unsigned GroupW = (Groups > 1) ? $clog2(Groups) : 1;
  // The carry in and the outcome bits add to less than 2^(CarryW+2), so they
  // reach at most one bit above the low LowW bits of a word
  localparam int unsigned LowW = CarryW + 1;
  localparam int unsigned ChunkW = (DigitW % 16 == 0) ? 16 : DigitW;
  localparam int unsigned Chunks = DigitW / ChunkW;

  // a + b + low in chunks: every chunk is added with a carry in of zero, one
  // and two beside the others, and the carries select from chunk to chunk,
  // so no carry chain is longer than a chunk
  function automatic logic [DigitW+1:0] chunked_sum(logic [DigitW-1:0] a, logic [DigitW-1:0] b,
                                                    logic [LowW:0] low);
    logic [DigitW+1:0] sum;
    logic [       1:0] carry;
    sum   = '0;
    carry = '0;
    for (int unsigned c = 0; c < Chunks; c++) begin
      logic [ChunkW+1:0] part[3];
      for (int unsigned k = 0; k < 3; k++) begin
        part[k] = {2'b0, a[ChunkW*c+:ChunkW]} + {2'b0, b[ChunkW*c+:ChunkW]} + (ChunkW + 2)'(k) +
            ((c == 0) ? (ChunkW + 2)'(low) : '0);
      end
      sum[ChunkW*c+:ChunkW] = part[(carry>2'd2)?2'd2 : carry][ChunkW-1:0];
      carry                 = part[(carry>2'd2)?2'd2 : carry][ChunkW+1:ChunkW];
    end
    sum[DigitW+:2] = carry;
    return sum;
  endfunction

  function automatic logic [EntryW-1:0] entry_of(logic context_id, logic [6:0] index);
    return EntryW'((context_id ? EntryBase1 : 0) + 32'(index) / Groups);
  endfunction

  // ===========================================================================
  // N words, registered with the retire stream
  // ===========================================================================

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      n_entry_o[g] = '0;
      for (int unsigned j = 0; j < Groups; j++) begin
        if (next_valid_i && 32'(next_index_i[j]) % Groups == g) begin
          n_entry_o[g] = entry_of(next_context_i, next_index_i[j]);
        end
      end
    end
  end

  // Words at and above the size take no N. The compare and the group of N
  // are taken from the index a cycle ahead, to keep them off the adds below.
  logic              beyond_q[Groups];
  logic [GroupW-1:0] group_q [Groups];
  logic [DigitW-1:0] modulus [Groups];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beyond_q <= '{default: '0};
      group_q  <= '{default: '0};
    end else begin
      for (int unsigned j = 0; j < Groups; j++) begin
        beyond_q[j] <= 32'(next_index_i[j]) >= 32'(words_i[next_context_i]);
        group_q[j]  <= GroupW'(32'(next_index_i[j]) % Groups);
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < Groups; j++) begin
      modulus[j] = '0;
      for (int unsigned g = 0; g < Groups; g++) begin
        if (32'(group_q[j]) == g) modulus[j] = n_data_i[g];
      end
      if (beyond_q[j]) modulus[j] = '0;
    end
  end

  // ===========================================================================
  // Every outcome of the incoming carry c and no-borrow b, per word
  // ===========================================================================

  // T_c = w + carry + c and D_cb = T_c - N - 1 + b. The D sums start from the
  // word itself, so each word needs one adder per outcome and no chain.
  logic [DigitW-1:0] sum_q       [Groups] [2];
  logic              sum_carry_q [Groups] [2];
  logic [DigitW-1:0] diff_q      [Groups] [2] [2];
  logic              diff_carry_q[Groups] [2] [2];
  logic              keep_q      [Groups];
  logic              top_q       [Groups];
  logic              store_q     [Groups];
  logic [       6:0] index_q     [Groups];
  logic              valid_q;
  logic              context_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      context_q <= 1'b0;
      keep_q    <= '{default: '0};
      top_q     <= '{default: '0};
      store_q   <= '{default: '0};
      index_q   <= '{default: '0};
    end else begin
      valid_q   <= !wipe_i && retire_valid_i;
      context_q <= retire_context_i;
      for (int unsigned j = 0; j < Groups; j++) begin
        keep_q[j]  <= !wipe_i && retire_valid_i && retire_keep_i[j] &&
            32'(retire_index_i[j]) <= 32'(words_i[retire_context_i]);
        top_q[j] <= 32'(retire_index_i[j]) == 32'(words_i[retire_context_i]);
        store_q[j] <= 32'(retire_index_i[j]) < 32'(words_i[retire_context_i]);
        index_q[j] <= retire_index_i[j];
      end
    end
  end

  if (DigitW > LowW + 1) begin : g_split
    // The full-width sums take no late input. The carry in, which comes
    // through the retire chain late in the cycle, meets the low bits alone
    // and selects the upper bits of a sum with or without one added there.
    always_ff @(posedge clk_i) begin
      if (wipe_i) begin
        sum_q        <= '{default: '0};
        sum_carry_q  <= '{default: '0};
        diff_q       <= '{default: '0};
        diff_carry_q <= '{default: '0};
      end else begin
        for (int unsigned j = 0; j < Groups; j++) begin
          logic [     DigitW+1:0] word_n;
          logic [DigitW+1-LowW:0] upper_n_up;
          logic [  DigitW-LowW:0] upper_up;
          word_n = chunked_sum(retire_word_i[j], ~modulus[j], '0);
          upper_n_up = (DigitW + 2 - LowW)
              '(chunked_sum(retire_word_i[j], ~modulus[j], (LowW + 1)'(1) << LowW) >> LowW);
          upper_up = {1'b0, retire_word_i[j][DigitW-1:LowW]} + 1'b1;
          for (int unsigned c = 0; c < 2; c++) begin
            logic [  LowW:0] low;
            logic [DigitW:0] sum;
            low = {1'b0, retire_word_i[j][LowW-1:0]} + (LowW + 1)'(retire_carry_i[j]) +
                (LowW + 1)'(c);
            sum = {low[LowW] ? upper_up : {1'b0, retire_word_i[j][DigitW-1:LowW]}, low[LowW-1:0]};
            sum_q[j][c]       <= sum[DigitW-1:0];
            sum_carry_q[j][c] <= sum[DigitW];
            for (int unsigned b = 0; b < 2; b++) begin
              logic [    LowW:0] low_diff;
              logic [DigitW+1:0] diff;
              low_diff = {1'b0, word_n[LowW-1:0]} + (LowW + 1)'(retire_carry_i[j]) +
                  (LowW + 1)'(c + b);
              diff = {low_diff[LowW] ? upper_n_up : word_n[DigitW+1:LowW], low_diff[LowW-1:0]};
              diff_q[j][c][b]       <= diff[DigitW-1:0];
              // The borrow of D counts from T, so a carry out of T is taken off
              diff_carry_q[j][c][b] <= (diff[DigitW+1:DigitW] - 2'(sum[DigitW])) != 2'b00;
            end
          end
        end
      end
    end
  end else begin : g_direct
    always_ff @(posedge clk_i) begin
      if (wipe_i) begin
        sum_q        <= '{default: '0};
        sum_carry_q  <= '{default: '0};
        diff_q       <= '{default: '0};
        diff_carry_q <= '{default: '0};
      end else begin
        for (int unsigned j = 0; j < Groups; j++) begin
          for (int unsigned c = 0; c < 2; c++) begin
            logic [DigitW:0] sum;
            sum = {1'b0, retire_word_i[j]} + (DigitW + 1)'(retire_carry_i[j]) + (DigitW + 1)'(c);
            sum_q[j][c]       <= sum[DigitW-1:0];
            sum_carry_q[j][c] <= sum[DigitW];
            for (int unsigned b = 0; b < 2; b++) begin
              logic [DigitW+1:0] diff;
              diff = {2'b0, retire_word_i[j]} + {2'b0, ~modulus[j]} +
                  (DigitW + 2)'(retire_carry_i[j]) + (DigitW + 2)'(c + b);
              diff_q[j][c][b]       <= diff[DigitW-1:0];
              // The borrow of D counts from T, so a carry out of T is taken off
              diff_carry_q[j][c][b] <= (diff[DigitW+1:DigitW] - 2'(sum[DigitW])) != 2'b00;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Select with the registered carry and borrow of each context
  // ===========================================================================

  logic carry_q         [2];
  logic no_borrow_q     [2];
  logic final_valid_q;
  logic final_context_q;
  logic final_select_q;

  // Writes go to the group of each word's index, crossed over when the shift is odd
  always_comb begin
    logic carry;
    logic no_borrow;
    logic next_carry;
    carry      = carry_q[context_q];
    no_borrow  = no_borrow_q[context_q];
    next_carry = 1'b0;
    for (int unsigned g = 0; g < Groups; g++) begin
      write_valid_o[g] = 1'b0;
      write_entry_o[g] = '0;
      sum_o[g]         = '0;
      difference_o[g]  = '0;
    end
    for (int unsigned j = 0; j < Groups; j++) begin
      if (index_q[j] == '0) begin
        carry     = 1'b0;
        no_borrow = 1'b1;
      end
      for (int unsigned g = 0; g < Groups; g++) begin
        if (32'(index_q[j]) % Groups == g) begin
          write_valid_o[g] = keep_q[j] && store_q[j];
          write_entry_o[g] = entry_of(context_q, index_q[j]);
          sum_o[g]         = sum_q[j][carry];
          difference_o[g]  = diff_q[j][carry][no_borrow];
        end
      end
      if (keep_q[j]) begin
        next_carry = sum_carry_q[j][carry];
        no_borrow  = diff_carry_q[j][carry][no_borrow];
        carry      = next_carry;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q         <= '{default: '0};
      no_borrow_q     <= '{default: '0};
      final_valid_q   <= 1'b0;
      final_context_q <= 1'b0;
      final_select_q  <= 1'b0;
    end else if (wipe_i) begin
      carry_q         <= '{default: '0};
      no_borrow_q     <= '{default: '0};
      final_valid_q   <= 1'b0;
      final_context_q <= 1'b0;
      final_select_q  <= 1'b0;
    end else begin
      final_valid_q <= 1'b0;
      if (valid_q) begin
        logic carry;
        logic no_borrow;
        carry     = carry_q[context_q];
        no_borrow = no_borrow_q[context_q];
        for (int unsigned j = 0; j < Groups; j++) begin
          if (index_q[j] == '0) begin
            carry     = 1'b0;
            no_borrow = 1'b1;
          end
          if (keep_q[j]) begin
            logic next_carry;
            next_carry = sum_carry_q[j][carry];
            no_borrow  = diff_carry_q[j][carry][no_borrow];
            carry      = next_carry;
            if (top_q[j]) begin
              final_valid_q   <= 1'b1;
              final_context_q <= context_q;
              final_select_q  <= no_borrow;
            end
          end
        end
        carry_q[context_q]     <= carry;
        no_borrow_q[context_q] <= no_borrow;
      end
    end
  end

  assign final_valid_o   = final_valid_q;
  assign final_context_o = final_context_q;
  assign final_select_o  = final_select_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar j = 0; j < Groups; j++) begin : g_beyond
    logic beyond;
    assign beyond = 32'(retire_index_i[j]) >= 32'(words_i[retire_context_i]);
    `PRI_ASSERT(FinalBeyondAhead, !retire_valid_i || beyond_q[j] == beyond)
    `PRI_ASSERT(FinalGroupAhead,
                !retire_valid_i || 32'(group_q[j]) == 32'(retire_index_i[j]) % Groups)
  end

  for (genvar j = 1; j < Groups; j++) begin : g_order
    `PRI_ASSERT(FinalWordOrder,
                !(valid_q && keep_q[j-1] && keep_q[j]) || index_q[j] == index_q[j-1] + 1'b1)
  end

endmodule
