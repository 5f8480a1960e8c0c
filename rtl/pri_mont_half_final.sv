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
    input  logic              retire_bump_i   [Groups],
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
  // T and D with the carry in fit in two bits above a word
  localparam int unsigned SumW = DigitW + 2;

  // x + y, x + y + 1 and x + y + 2 from one Kogge-Stone prefix over bits 1
  // and up, so that no add of the final step is left to a ripple chain. Bit
  // 0 of y must be zero, which leaves room for the two carry-ins.
  function automatic logic [3*SumW-1:0] add_three(logic [SumW-1:0] x, logic [SumW-1:0] y);
    logic [SumW-1:0] propagate;
    logic [SumW-1:0] group_prop;
    logic [SumW-1:0] group_gen;
    logic [SumW-1:0] sum0;
    logic [SumW-1:0] sum1;
    logic [SumW-1:0] sum2;
    propagate     = x ^ y;
    group_prop    = propagate;
    group_gen     = x & y;
    group_prop[0] = 1'b1;
    group_gen[0]  = 1'b0;
    for (int unsigned span = 1; span < SumW; span = span * 2) begin
      for (int unsigned i = SumW - 1; i >= span; i--) begin
        group_gen[i]  = group_gen[i] | (group_prop[i] & group_gen[i-span]);
        group_prop[i] = group_prop[i] & group_prop[i-span];
      end
    end
    sum0[0] = x[0];
    sum1[0] = ~x[0];
    sum2[0] = x[0];
    for (int unsigned i = 1; i < SumW; i++) begin
      sum0[i] = propagate[i] ^ group_gen[i-1];
      sum1[i] = propagate[i] ^ (group_gen[i-1] | (group_prop[i-1] & x[0]));
      sum2[i] = propagate[i] ^ (group_gen[i-1] | group_prop[i-1]);
    end
    return {sum2, sum1, sum0};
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
  logic [       6:0] index_q     [Groups];
  logic              valid_q;
  logic              context_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      context_q <= 1'b0;
      keep_q    <= '{default: '0};
      top_q     <= '{default: '0};
      index_q   <= '{default: '0};
    end else begin
      valid_q   <= !wipe_i && retire_valid_i;
      context_q <= retire_context_i;
      for (int unsigned j = 0; j < Groups; j++) begin
        keep_q[j]  <= !wipe_i && retire_valid_i && retire_keep_i[j] &&
            32'(retire_index_i[j]) <= 32'(words_i[retire_context_i]);
        top_q[j] <= 32'(retire_index_i[j]) == 32'(words_i[retire_context_i]);
        index_q[j] <= retire_index_i[j];
      end
    end
  end

  // The one that a dropped column adds to the first kept column comes late
  // in the cycle, through the retire chain. The sums take the carry without
  // it, and it selects between two of their outcomes at the end.
  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      sum_q        <= '{default: '0};
      sum_carry_q  <= '{default: '0};
      diff_q       <= '{default: '0};
      diff_carry_q <= '{default: '0};
    end else begin
      for (int unsigned j = 0; j < Groups; j++) begin
        logic [SumW-1:0] word;
        logic [SumW-1:0] negated;
        word    = SumW'(retire_word_i[j]);
        negated = {2'b00, ~modulus[j]};
        for (int unsigned c = 0; c < 2; c++) begin
          logic [  SumW-1:0] carry;
          logic [3*SumW-1:0] sums;
          logic [3*SumW-1:0] diffs;
          logic [  SumW-1:0] sum;
          carry = SumW'(retire_carry_i[j]) + SumW'(c);
          sums = add_three(word ^ carry, (word & carry) << 1);
          diffs = add_three(word ^ negated ^ carry,
                            ((word & negated) | (word & carry) | (negated & carry)) << 1);
          sum = sums[SumW*(retire_bump_i[j]?1 : 0)+:SumW];
          sum_q[j][c]       <= sum[DigitW-1:0];
          sum_carry_q[j][c] <= sum[DigitW];
          for (int unsigned b = 0; b < 2; b++) begin
            logic [SumW-1:0] diff;
            diff = diffs[SumW*(b+(retire_bump_i[j]?1 : 0))+:SumW];
            diff_q[j][c][b]       <= diff[DigitW-1:0];
            // The borrow of D counts from T, so a carry out of T is taken off
            diff_carry_q[j][c][b] <= (diff[DigitW+1:DigitW] - 2'(sum[DigitW])) != 2'b00;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Select with the registered carry and borrow of each context
  // ===========================================================================

  logic              carry_q         [     2];
  logic              no_borrow_q     [     2];
  logic              final_valid_q;
  logic              final_context_q;
  logic              final_select_q;

  // Each group's entry and the word it takes are registered with the
  // retiring columns, so that the file's write decode starts from registers.
  logic              write_valid_q   [Groups];
  logic [EntryW-1:0] write_entry_q   [Groups];
  logic [Groups-1:0] write_from_q    [Groups];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= '{default: '0};
      write_entry_q <= '{default: '0};
      write_from_q  <= '{default: '0};
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        write_valid_q[g] <= 1'b0;
        write_entry_q[g] <= '0;
        write_from_q[g]  <= '0;
        for (int unsigned j = 0; j < Groups; j++) begin
          if (32'(retire_index_i[j]) % Groups == g) begin
            write_valid_q[g]   <= !wipe_i && retire_valid_i && retire_keep_i[j] &&
                32'(retire_index_i[j]) < 32'(words_i[retire_context_i]);
            write_entry_q[g] <= entry_of(retire_context_i, retire_index_i[j]);
            write_from_q[g][j] <= 1'b1;
          end
        end
      end
    end
  end

  // Carry and no-borrow into the pair, taken a cycle ahead from the state of
  // the retiring context, so that no context select is left on the chain
  logic carry_in_q;
  logic no_borrow_in_q;
  logic word_carry     [Groups];
  logic word_no_borrow [Groups];
  logic carry_out;
  logic no_borrow_out;
  logic top_now;

  always_comb begin
    logic carry;
    logic no_borrow;
    logic next_carry;
    carry      = carry_in_q;
    no_borrow  = no_borrow_in_q;
    next_carry = 1'b0;
    top_now    = 1'b0;
    for (int unsigned j = 0; j < Groups; j++) begin
      if (index_q[j] == '0) begin
        carry     = 1'b0;
        no_borrow = 1'b1;
      end
      word_carry[j]     = carry;
      word_no_borrow[j] = no_borrow;
      if (keep_q[j]) begin
        next_carry = sum_carry_q[j][carry];
        no_borrow  = diff_carry_q[j][carry][no_borrow];
        carry      = next_carry;
        if (top_q[j]) top_now = 1'b1;
      end
    end
    carry_out     = carry;
    no_borrow_out = no_borrow;
  end

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      write_valid_o[g] = write_valid_q[g];
      write_entry_o[g] = write_entry_q[g];
      sum_o[g]         = '0;
      difference_o[g]  = '0;
      for (int unsigned j = 0; j < Groups; j++) begin
        if (write_from_q[g][j]) begin
          sum_o[g]        = sum_o[g] | sum_q[j][word_carry[j]];
          difference_o[g] = difference_o[g] | diff_q[j][word_carry[j]][word_no_borrow[j]];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_q         <= '{default: '0};
      no_borrow_q     <= '{default: '0};
      carry_in_q      <= 1'b0;
      no_borrow_in_q  <= 1'b0;
      final_valid_q   <= 1'b0;
      final_context_q <= 1'b0;
      final_select_q  <= 1'b0;
    end else if (wipe_i) begin
      carry_q         <= '{default: '0};
      no_borrow_q     <= '{default: '0};
      carry_in_q      <= 1'b0;
      no_borrow_in_q  <= 1'b0;
      final_valid_q   <= 1'b0;
      final_context_q <= 1'b0;
      final_select_q  <= 1'b0;
    end else begin
      final_valid_q <= valid_q && top_now;
      if (valid_q && top_now) begin
        final_context_q <= context_q;
        final_select_q  <= no_borrow_out;
      end
      if (valid_q) begin
        carry_q[context_q]     <= carry_out;
        no_borrow_q[context_q] <= no_borrow_out;
      end

      // The pair that retires next goes around the state written now
      if (valid_q && context_q == retire_context_i) begin
        carry_in_q     <= carry_out;
        no_borrow_in_q <= no_borrow_out;
      end else begin
        carry_in_q     <= carry_q[retire_context_i];
        no_borrow_in_q <= no_borrow_q[retire_context_i];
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
