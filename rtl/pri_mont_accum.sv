// =============================================================================
// pri_mont_accum.sv : redundant running sums and column groups
// =============================================================================

module pri_mont_accum #(
    parameter  int unsigned DigitW      = 64,
    parameter  int unsigned BlockDigits = 4,
    parameter  int unsigned Lanes       = 16,
    parameter  int unsigned MaxDigits   = 64,
    parameter  int unsigned SumWords    = 76,
    parameter  int unsigned GroupW      = 5,
    parameter  int unsigned CarryW      = 4,
    localparam int unsigned Groups      = Lanes / BlockDigits,
    localparam int unsigned KShift      = $clog2(BlockDigits)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                wipe_i,
    input  logic                clear_sum_i,
    // products of one group of a pass
    input  logic                valid_i,
    input  logic                second_i,
    input  logic                reduce_i,
    input  logic [  GroupW-1:0] group_i,
    input  logic [2*DigitW-1:0] products_i     [      Lanes],
    input  logic [    KShift:0] shift_i,
    // retired columns
    output logic [  DigitW-1:0] column_word_o  [     Groups],
    output logic [  CarryW-1:0] column_carry_o [     Groups],
    output logic                retire_valid_o,
    output logic                retire_second_o,
    output logic                retire_reduce_o,
    output logic [  GroupW-1:0] retire_group_o,
    output logic                busy_o,
    // running sum of one product for the final step
    input  logic                select_second_i,
    output logic [  DigitW-1:0] sum_word_o     [MaxDigits+1],
    output logic [  CarryW-1:0] sum_carry_o    [MaxDigits+1]
);

  localparam int unsigned K = BlockDigits;
  localparam int unsigned GroupShift = $clog2(Groups);
  localparam int unsigned ColumnW = $clog2(SumWords + 2);
  localparam int unsigned ColumnLat = 2;
  localparam int unsigned ColumnTerms = 2 * K + 2;

  typedef struct packed {
    logic              valid;
    logic              second;
    logic              reduce;
    logic [GroupW-1:0] group;
  } pass_tag_t;

  // ===========================================================================
  // Column terms
  // ===========================================================================

  logic [     2*DigitW-1:0] prev_q      [ Lanes];
  logic [       DigitW-1:0] sum_word_q  [     2] [   SumWords];
  logic [       CarryW-1:0] sum_carry_q [     2] [ SumWords+1];
  logic [DigitW+CarryW-1:0] column_terms[Groups] [ColumnTerms];

  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      prev_q <= '{default: '0};
    end else if (valid_i) begin
      prev_q <= products_i;
    end
  end

  always_comb begin
    logic first;
    first = (group_i == '0);
    for (int unsigned g = 0; g < Groups; g++) begin
      logic [ColumnW-1:0] index;
      index              = (ColumnW'(group_i) << GroupShift) + ColumnW'(g);
      column_terms[g][0] = '0;
      column_terms[g][1] = '0;
      if (index < ColumnW'(SumWords)) begin
        column_terms[g][0] = (DigitW + CarryW)'(sum_word_q[second_i][index]);
        column_terms[g][1] = (DigitW + CarryW)'(sum_carry_q[second_i][index]);
      end
      // Products of the group before come from prev_q
      for (int unsigned t = 0; t < K; t++) begin
        if (g >= t) begin
          column_terms[g][2+2*t] = (DigitW + CarryW)'(products_i[(g-t)*K+t][DigitW-1:0]);
        end else begin
          column_terms[g][2+2*t] = first ? '0 :
              (DigitW + CarryW)'(prev_q[(g+Groups-t)*K+t][DigitW-1:0]);
        end
        if (g >= t + 1) begin
          column_terms[g][3+2*t] = (DigitW + CarryW)'(products_i[(g-t-1)*K+t][2*DigitW-1:DigitW]);
        end else begin
          column_terms[g][3+2*t] = first ? '0 :
              (DigitW + CarryW)'(prev_q[(g+Groups-t-1)*K+t][2*DigitW-1:DigitW]);
        end
      end
      if (!valid_i) begin
        column_terms[g] = '{default: '0};
      end
    end
  end

  for (genvar g = 0; g < Groups; g++) begin : g_column
    pri_mont_column #(
        .Terms (ColumnTerms),
        .DigitW(DigitW),
        .CarryW(CarryW)
    ) u_column (
        .clk_i  (clk_i),
        .terms_i(column_terms[g]),
        .word_o (column_word_o[g]),
        .carry_o(column_carry_o[g])
    );
  end

  pass_tag_t column_tag_q[ColumnLat];
  pass_tag_t retire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      column_tag_q <= '{default: '0};
    end else begin
      column_tag_q[0] <= '0;
      if (!wipe_i && valid_i) begin
        column_tag_q[0] <= '{valid: 1'b1, second: second_i, reduce: reduce_i, group: group_i};
      end
      for (int unsigned i = 1; i < ColumnLat; i++) begin
        column_tag_q[i] <= wipe_i ? '0 : column_tag_q[i-1];
      end
    end
  end

  assign retire = column_tag_q[ColumnLat-1];

  // ===========================================================================
  // Running sums
  // ===========================================================================

  // Low columns of a reduce pass sum to 0 or 2^(64k) exactly, so their carry
  // into the kept part is one when any of their words or carries is nonzero.
  logic [CarryW-1:0] low_carry;

  always_comb begin
    logic nonzero;
    nonzero   = 1'b0;
    low_carry = '0;
    for (int unsigned k = 0; k < K; k++) begin
      if (k < 32'(shift_i)) begin
        nonzero = nonzero | (|column_word_o[k]);
      end
      if (k + 1 < 32'(shift_i)) begin
        nonzero = nonzero | (|column_carry_o[k]);
      end
      if (k + 1 == 32'(shift_i)) begin
        low_carry = column_carry_o[k];
      end
    end
    low_carry = low_carry + CarryW'(nonzero);
  end

  always_ff @(posedge clk_i) begin
    if (clear_sum_i) begin
      sum_word_q  <= '{default: '0};
      sum_carry_q <= '{default: '0};
    end else if (retire.valid) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        logic [ColumnW-1:0] index;
        index = (ColumnW'(retire.group) << GroupShift) + ColumnW'(g);
        if (index < ColumnW'(SumWords) && !retire.reduce) begin
          sum_word_q[retire.second][index]    <= column_word_o[g];
          sum_carry_q[retire.second][index+1] <= column_carry_o[g];
        end else if (index < ColumnW'(SumWords) && index >= ColumnW'(shift_i)) begin
          sum_word_q[retire.second][index-ColumnW'(shift_i)]    <= column_word_o[g];
          sum_carry_q[retire.second][index+1-ColumnW'(shift_i)] <= column_carry_o[g];
        end
      end
      if (retire.group == '0) begin
        sum_carry_q[retire.second][0] <= retire.reduce ? low_carry : '0;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k <= MaxDigits; k++) begin
      sum_word_o[k]  = sum_word_q[select_second_i][k];
      sum_carry_o[k] = sum_carry_q[select_second_i][k];
    end
  end

  assign retire_valid_o  = retire.valid;
  assign retire_second_o = retire.second;
  assign retire_reduce_o = retire.reduce;
  assign retire_group_o  = retire.group;

  always_comb begin
    busy_o = 1'b0;
    for (int unsigned i = 0; i < ColumnLat; i++) begin
      busy_o = busy_o | column_tag_q[i].valid;
    end
  end

endmodule
