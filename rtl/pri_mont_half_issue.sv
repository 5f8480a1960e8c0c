// =============================================================================
// pri_mont_half_issue.sv : issue arbiter, lane operands and lane array
// =============================================================================

`include "pri_assert.svh"

module pri_mont_half_issue
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW        = 64,
    parameter  int unsigned BlockDigits   = 4,
    parameter  int unsigned Lanes         = 8,
    parameter  int unsigned MaxDigits     = 64,
    localparam int unsigned Groups        = Lanes / BlockDigits,
    localparam int unsigned Entries       = MaxDigits / Groups,
    localparam int unsigned EntryW        = $clog2(Entries),
    localparam int unsigned WordsW        = $clog2(MaxDigits + 1),
    localparam int unsigned BlockW        = DigitW * BlockDigits,
    localparam int unsigned Products      = BlockDigits * (BlockDigits + 1) / 2,
    localparam int unsigned FirstProducts = (Products < Lanes) ? Products : Lanes,
    localparam int unsigned LateW         = (Products > Lanes) ? Products - Lanes : 1
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      wipe_i,
    // requests of the two contexts
    input  logic                      request_i       [            2],
    input  logic                      lock_i          [            2],
    input  logic                      late_i          [            2],
    input  issue_tag_t                tag_i           [            2],
    input  logic       [  DigitW-1:0] digits_i        [            2][BlockDigits],
    input  logic       [  BlockW-1:0] factor_x_i      [            2],
    input  logic       [  BlockW-1:0] factor_y_i      [            2],
    input  logic       [  DigitW-1:0] m_digits_i      [            2][BlockDigits],
    input  logic       [  WordsW-1:0] words_i         [            2],
    input  logic       [         6:0] cycle_i         [            2],
    input  logic       [         6:0] ahead_cycle_i   [            2],
    input  logic                      ahead_i         [            2],
    output logic                      grant_o         [            2],
    // operand files, read data one cycle after the entry
    output logic       [  EntryW-1:0] a_entry_o       [            2],
    output logic       [  EntryW-1:0] a_ahead_entry_o [            2],
    output logic       [  EntryW-1:0] n_entry_o       [            2],
    input  logic       [  DigitW-1:0] a_data_i        [            2][     Groups],
    input  logic       [  DigitW-1:0] a_ahead_data_i  [            2][     Groups],
    input  logic       [  DigitW-1:0] n_data_i        [            2][     Groups],
    // lane results
    output issue_tag_t                read_tag_o,
    output issue_tag_t                arrive_o,
    output logic       [2*DigitW-1:0] products_o      [        Lanes],
    // block products for the quotient sum
    output logic                      block_valid_o,
    output logic                      block_context_o,
    output logic                      block_newton_o,
    output logic                      block_addend_o,
    output logic       [2*DigitW-1:0] block_products_o[FirstProducts],
    output logic       [2*DigitW-1:0] late_products_o [        LateW],
    // single-digit Newton steps
    output logic                      short_valid_o,
    output logic                      short_context_o,
    output logic       [  DigitW-1:0] short_o
);

  localparam int unsigned K = BlockDigits;
  localparam int unsigned IssueLat = 2 + MulStages;
  localparam issue_tag_t IdleTag = '0;
  // The A cycles of the next block that issue during an M*N pass read only
  // the first rows of their context
  localparam int unsigned AheadRows = (K - 1) / Groups + 1;

  function automatic logic [EntryW-1:0] issue_entry(logic context_id, logic [6:0] cycle);
    return EntryW'((context_id ? Entries / 2 : 0) + 32'(cycle));
  endfunction

  // ===========================================================================
  // Arbiter
  // ===========================================================================

  // A context that issued the first of its two Q cycles keeps the lanes for
  // the second, so the ten partial products reach the quotient sum together.
  // A first Q cycle or a Newton step goes ahead of a pass cycle, because it
  // lies on its context's quotient loop and the pass cycle does not.
  logic last_q;
  logic chosen;
  logic any_request;
  logic urgent      [2];

  always_comb begin
    any_request = !wipe_i && (request_i[0] || request_i[1]);
    for (int unsigned c = 0; c < 2; c++) begin
      urgent[c] = request_i[c] && (tag_i[c].kind == IK_Q1 || tag_i[c].kind == IK_SHORT);
    end
    if (lock_i[0]) begin
      chosen = 1'b0;
    end else if (lock_i[1]) begin
      chosen = 1'b1;
    end else if (urgent[0] != urgent[1]) begin
      chosen = urgent[1];
    end else if (request_i[0] && request_i[1]) begin
      chosen = ~last_q;
    end else begin
      chosen = request_i[1];
    end
    grant_o[0] = any_request && !chosen;
    grant_o[1] = any_request && chosen;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= 1'b0;
    end else if (wipe_i) begin
      last_q <= 1'b0;
    end else if (any_request) begin
      last_q <= chosen;
    end
  end

  issue_tag_t issue;

  always_comb begin
    issue            = tag_i[chosen];
    issue.valid      = any_request;
    issue.context_id = chosen;
    if (!any_request) begin
      issue = '0;
    end
  end

  // ===========================================================================
  // Lane operands of each context, registered before the choice
  // ===========================================================================

  // Each context forms its own lane operands and reads its own rows, and the
  // arbiter's choice picks between the registers in the next cycle. This keeps
  // the choice, which waits on both contexts' counts, off the wide selects.
  logic [DigitW-1:0] lane_x_d    [2][ Lanes];
  logic [DigitW-1:0] lane_y_d    [2][ Lanes];
  logic              word_valid_d[2][Groups];

  for (genvar c = 0; c < 2; c++) begin : g_operands
    always_comb begin
      logic        [DigitW-1:0] x_digits[K];
      logic        [DigitW-1:0] y_digits[K];
      int unsigned              first;
      a_entry_o[c]       = issue_entry(1'(c), cycle_i[c]);
      a_ahead_entry_o[c] = issue_entry(1'(c), 7'(32'(ahead_cycle_i[c]) % AheadRows));
      n_entry_o[c]       = a_entry_o[c];
      lane_x_d[c]        = '{default: '0};
      lane_y_d[c]        = '{default: '0};
      for (int unsigned k = 0; k < K; k++) begin
        x_digits[k] = factor_x_i[c][DigitW*k+:DigitW];
        y_digits[k] = factor_y_i[c][DigitW*k+:DigitW];
      end
      for (int unsigned g = 0; g < Groups; g++) begin
        word_valid_d[c][g] = Groups * 32'(tag_i[c].cycle) + g < 32'(words_i[c]);
      end
      first = (tag_i[c].kind == IK_Q2) ? Lanes : 0;
      unique case (tag_i[c].kind)
        IK_A, IK_MN: begin
          for (int unsigned l = 0; l < Lanes; l++) begin
            lane_y_d[c][l] = digits_i[c][l%K];
          end
        end
        IK_Q1, IK_Q2: begin
          for (int unsigned l = 0; l < Lanes; l++) begin
            if (first + l < Products) begin
              lane_x_d[c][l] = x_digits[pair_a(K, first+l)];
              lane_y_d[c][l] = y_digits[pair_b(K, first+l)];
            end
          end
        end
        IK_SHORT: begin
          lane_x_d[c][0] = x_digits[0];
          lane_y_d[c][0] = y_digits[0];
        end
        default: ;
      endcase
    end
  end

  issue_tag_t              tag_q         [IssueLat];
  logic       [DigitW-1:0] lane_x_q      [       2] [ Lanes];
  logic       [DigitW-1:0] lane_y_q      [       2] [ Lanes];
  logic                    word_valid_q  [       2] [Groups];
  logic                    late_q;

  // Copies of the choice, one for each lane and one for each group's reads,
  // and of the chosen context's ahead flag for each group, so that no one
  // register drives every select. The keep attribute stops synthesis from
  // joining them.
  (* keep *)logic       [ Lanes-1:0] lane_choice_q;
  (* keep *)logic       [Groups-1:0] read_choice_q;
  (* keep *)logic       [Groups-1:0] ahead_read_q;

  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      lane_x_q     <= '{default: '0};
      lane_y_q     <= '{default: '0};
      word_valid_q <= '{default: '0};
      late_q       <= 1'b0;
    end else begin
      lane_x_q     <= lane_x_d;
      lane_y_q     <= lane_y_d;
      word_valid_q <= word_valid_d;
      late_q       <= any_request && late_i[chosen];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_choice_q <= '0;
      read_choice_q <= '0;
      ahead_read_q  <= '0;
    end else begin
      lane_choice_q <= {Lanes{chosen}};
      read_choice_q <= {Groups{chosen}};
      ahead_read_q  <= {Groups{ahead_i[chosen]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '{default: IdleTag};
    end else begin
      tag_q[0] <= wipe_i ? '0 : issue;
      for (int unsigned i = 1; i < IssueLat; i++) begin
        tag_q[i] <= wipe_i ? '0 : tag_q[i-1];
      end
    end
  end

  // Product gates of the quotient sum, decoded from the tag a cycle before it
  // arrives. One copy per product digit keeps the tag off the wide gate nets,
  // and the keep attribute stops synthesis from joining the copies.
  localparam int unsigned FirstGates = 2 * FirstProducts;
  localparam int unsigned LateGates = 2 * LateW;

  logic first_gate_d;
  logic late_gate_d;

  assign first_gate_d = !wipe_i && read_tag_o.valid && read_tag_o.kind == IK_Q1;
  assign late_gate_d  = !wipe_i && read_tag_o.valid && read_tag_o.kind == IK_Q2 && Products > Lanes;

  (* keep *)logic [FirstGates-1:0] first_gate_q;
  (* keep *)logic [ LateGates-1:0] late_gate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_gate_q <= '0;
      late_gate_q  <= '0;
    end else begin
      first_gate_q <= {FirstGates{first_gate_d}};
      late_gate_q  <= {LateGates{late_gate_d}};
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic [DigitW-1:0] lane_x[Lanes];
  logic [DigitW-1:0] lane_y[Lanes];

  // A row granted a cycle ahead of its late factor (the low sum of a first Q
  // cycle, or M of a first M*N row) takes the factor as it arrives
  always_comb begin
    logic [DigitW-1:0] late_x    [     K];
    logic [DigitW-1:0] a_word    [Groups];
    logic [DigitW-1:0] n_word    [Groups];
    logic              word_valid[Groups];
    for (int unsigned k = 0; k < K; k++) begin
      late_x[k] = factor_x_i[tag_q[0].context_id][DigitW*k+:DigitW];
    end
    for (int unsigned g = 0; g < Groups; g++) begin
      a_word[g] = ahead_read_q[g] ? a_ahead_data_i[read_choice_q[g]][g] :
          a_data_i[read_choice_q[g]][g];
      n_word[g] = n_data_i[read_choice_q[g]][g];
      word_valid[g] = word_valid_q[read_choice_q[g]][g];
    end
    for (int unsigned l = 0; l < Lanes; l++) begin
      lane_x[l] = lane_x_q[lane_choice_q[l]][l];
      lane_y[l] = lane_y_q[lane_choice_q[l]][l];
      if (late_q && tag_q[0].kind == IK_Q1 && l < Products) begin
        lane_x[l] = late_x[pair_a(K, l)];
      end
      if (late_q && tag_q[0].kind == IK_MN) begin
        lane_y[l] = m_digits_i[tag_q[0].context_id][l%K];
      end
      if (tag_q[0].kind == IK_A || tag_q[0].kind == IK_MN) begin
        lane_x[l] = '0;
        if (word_valid[l/K]) begin
          lane_x[l] = (tag_q[0].kind == IK_A) ? a_word[l/K] : n_word[l/K];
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
        .p_o  (products_o[l])
    );
  end

  assign read_tag_o = tag_q[IssueLat-2];
  assign arrive_o   = tag_q[IssueLat-1];

  // ===========================================================================
  // Block products and short steps
  // ===========================================================================

  // The quotient sum starts on the products of the first Q cycle, and those
  // of the second join its second stage in the cycle after.
  always_comb begin
    block_valid_o = arrive_o.valid && arrive_o.kind == IK_Q1;
    for (int unsigned l = 0; l < FirstProducts; l++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        block_products_o[l][DigitW*h+:DigitW] = first_gate_q[2*l+h] ?
            products_o[l][DigitW*h+:DigitW] : '0;
      end
    end
    for (int unsigned l = 0; l < LateW; l++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        late_products_o[l][DigitW*h+:DigitW] = late_gate_q[2*l+h] ?
            products_o[l%Lanes][DigitW*h+:DigitW] : '0;
      end
    end
  end

  assign block_context_o = arrive_o.context_id;
  assign block_newton_o  = arrive_o.newton;
  assign block_addend_o  = arrive_o.addend;

  logic              short_valid_q;
  logic              short_context_q;
  logic [DigitW-1:0] short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_valid_q   <= 1'b0;
      short_context_q <= 1'b0;
    end else begin
      short_valid_q   <= !wipe_i && arrive_o.valid && arrive_o.kind == IK_SHORT;
      short_context_q <= arrive_o.context_id;
    end
  end

  // The addend picks after the add, to keep the tag off the carry chain
  logic [DigitW-1:0] short_sum;

  assign short_sum = products_o[0][DigitW-1:0] + DigitW'(2);

  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      short_q <= '0;
    end else if (arrive_o.valid && arrive_o.kind == IK_SHORT) begin
      short_q <= arrive_o.addend ? short_sum : products_o[0][DigitW-1:0];
    end
  end

  assign short_valid_o   = short_valid_q;
  assign short_context_o = short_context_q;
  assign short_o         = short_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(IssueGrantOne, !(grant_o[0] && grant_o[1]))
  `PRI_ASSERT(IssueGrantRequested, (!grant_o[0] || request_i[0]) && (!grant_o[1] || request_i[1]))
  `PRI_ASSERT(IssueLockOne, !(lock_i[0] && lock_i[1]))
  `PRI_ASSERT(IssueAheadRow, !ahead_i[0] || 32'(ahead_cycle_i[0]) < AheadRows)
  `PRI_ASSERT(IssueAheadRowOther, !ahead_i[1] || 32'(ahead_cycle_i[1]) < AheadRows)
  `PRI_ASSERT(IssueLockRequests, (!lock_i[0] || request_i[0]) && (!lock_i[1] || request_i[1]))
  `PRI_ASSERT(IssueFirstGates, first_gate_q == {FirstGates{block_valid_o}})
  `PRI_ASSERT(
      IssueLateGates,
      late_gate_q == {LateGates{Products > Lanes && arrive_o.valid && arrive_o.kind == IK_Q2}})
  `PRI_ASSERT(IssueSecondQ,
              !(arrive_o.valid && arrive_o.kind == IK_Q2) || (arrive_o.context_id == $past
              (arrive_o.context_id) && $past(arrive_o.kind) == IK_Q1))

endmodule
