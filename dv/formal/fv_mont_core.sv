// =============================================================================
// fv_mont_core.sv : Montgomery half engine proof harness
// =============================================================================

`include "pri_assert.svh"

module fv_mont_core
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW        = 4,
    parameter  int unsigned BlockDigits   = 2,
    parameter  int unsigned Lanes         = 4,
    parameter  int unsigned MaxDigits     = 16,
    parameter  int unsigned Words         = 3,
    // 0: one product, 1: two chained products, 2: N' of a MOD_LOAD
    parameter  int unsigned Mode          = 0,
    // Context 1 takes operations at free times when set
    parameter  bit          Other         = 1'b1,
    // Results are checked when set, the progress bound alone otherwise
    parameter  bit          CheckResult   = 1'b1,
    parameter  int unsigned DoneBound     = 60,
    // Lane products and those of the reference are read from one free
    // table when set
    parameter  bit          TableProducts = 1'b0,
    localparam int unsigned ValueW        = DigitW * Words,
    localparam int unsigned WordsW        = $clog2(MaxDigits + 1),
    localparam int unsigned IndexW        = $clog2(MaxDigits)
) (
    input logic              clk_i,
    // The assertions also sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [ValueW-1:0] n_i,
    input logic [ValueW-1:0] a_i,
    input logic [ValueW-1:0] b_i,
    // digit products of the table proofs, read by the formal build alone
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [(2*DigitW<<(2*DigitW))-1:0] table_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // context 1
    input logic              other_start_i,
    input logic              other_nprime_i,
    input logic              other_long_i,
    input logic [DigitW-1:0] other_data_i [4]
);

  localparam int unsigned Ports = 4;
  localparam int unsigned Rows = (Words + Ports - 1) / Ports;
  localparam int unsigned CountW = $clog2(2 * DoneBound + 2);
  localparam int unsigned BlockW = DigitW * BlockDigits;
  localparam int unsigned Blocks = (Words + BlockDigits - 1) / BlockDigits;
  // A running sum below 2N plus A times a block of B plus M times N
  localparam int unsigned RefW = ValueW + BlockW + 3;
  localparam int unsigned BeatW = 4;
  localparam int unsigned OtherShort = 3;
  localparam int unsigned OtherLong = MaxDigits / 4;

  typedef enum logic [2:0] {
    PH_FILL,
    PH_MODULUS,
    PH_LOAD,
    PH_WAIT,
    PH_GAP,
    PH_FINISHED
  } phase_e;

  function automatic logic [DigitW-1:0] digit_of(logic [ValueW-1:0] value, int unsigned index);
    return (index < Words) ? value[DigitW*index+:DigitW] : '0;
  endfunction

  // ===========================================================================
  // Operands, fixed after the first cycle
  // ===========================================================================

  phase_e              phase_q;
  logic                second_q;
  logic   [ValueW-1:0] n_value;
  logic   [ValueW-1:0] a_value;
  logic   [ValueW-1:0] b_value;
  logic   [ValueW-1:0] first_value;
  logic   [ValueW-1:0] a_operand;
  logic   [CountW-1:0] cycles_q;
  logic   [ BeatW-1:0] beat_q;

  assign a_operand = second_q ? first_value : a_value;

  always_ff @(posedge clk_i) begin
    if (phase_q == PH_FILL) begin
      n_value <= n_i;
      a_value <= a_i;
      b_value <= b_i;
    end
  end

  // ===========================================================================
  // Load port: context 0 first, context 1 in the cycles it leaves
  // ===========================================================================

  logic         [       3:0] load_valid;
  logic                      load_context;
  operand_sel_e              load_operand;
  logic         [IndexW-1:0] load_index        [Ports];
  logic         [DigitW-1:0] load_data         [Ports];
  logic                      start;
  logic                      start_context;
  core_op_e                  start_op;
  logic         [WordsW-1:0] start_words;

  logic                      own_load;
  logic                      own_start;
  logic                      other_load;
  logic                      other_start;
  logic                      other_loading_q;
  logic                      other_nprime_q;
  logic         [WordsW-1:0] other_words_q;
  logic         [ BeatW-1:0] other_beat_q;
  logic         [ BeatW-1:0] other_beats;

  logic                      result_valid;
  logic                      result_context;
  logic         [IndexW-1:0] result_index;
  logic         [DigitW-1:0] result_data       [Ports];
  // The harness counts rows on its own
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      result_last;
  logic         [       1:0] last_context;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [       1:0] done;
  logic         [       1:0] busy;
  // The state copies and idle are checked inside the half
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      idle;
  logic         [      15:0] state;
  logic         [      15:0] state_n;
  /* verilator lint_on UNUSEDSIGNAL */

  // A product finds N in its files, written without a start, and N' in its
  // register (assumption MontNPrimeLoaded)
  assign own_load = phase_q == PH_LOAD || phase_q == PH_MODULUS;
  assign own_start = phase_q == PH_LOAD && beat_q == '0;
  // Context 1 starts only when its context is free and the port is free in
  // that cycle. A later beat of its words waits while context 0 loads.
  assign other_start = Other && other_start_i && !other_loading_q && !busy[1] && !own_load;
  assign other_load = other_start || (other_loading_q && !own_load);

  always_comb begin
    logic [WordsW-1:0] other_words;
    logic              other_nprime;
    other_words  = other_start ? WordsW'(other_long_i ? OtherLong : OtherShort) : other_words_q;
    other_nprime = other_start ? other_nprime_i : other_nprime_q;
    other_beats  = BeatW'((other_nprime ? 1 : 2) * ((32'(other_words) + Ports - 1) / Ports));
  end

  always_comb begin
    int unsigned row;
    start         = own_start || other_start;
    start_context = !own_start;
    start_op      = own_start ? ((Mode == 2) ? CO_NPRIME : CO_PRODUCT) :
        (other_nprime_i ? CO_NPRIME : CO_PRODUCT);
    start_words   = own_start ? WordsW'(Words) : WordsW'(other_long_i ? OtherLong : OtherShort);
    load_context  = !own_load;
    if (own_load) begin
      row          = 32'(beat_q) % Rows;
      load_operand = (Mode == 2 || phase_q == PH_MODULUS) ? OS_N :
          (32'(beat_q) < Rows) ? OS_B : OS_A;
      for (int unsigned p = 0; p < Ports; p++) begin
        int unsigned index;
        index         = Ports * row + p;
        load_valid[p] = index < Words;
        load_index[p] = IndexW'(index);
        unique case (load_operand)
          OS_N:    load_data[p] = digit_of(n_value, index);
          OS_B:    load_data[p] = digit_of(b_value, index);
          default: load_data[p] = digit_of(a_operand, index);
        endcase
      end
    end else begin
      logic [WordsW-1:0] other_words;
      logic [ BeatW-1:0] beat;
      logic              nprime;
      int unsigned       other_rows;
      other_words  = other_start ? start_words : other_words_q;
      nprime       = other_start ? other_nprime_i : other_nprime_q;
      beat         = other_start ? '0 : other_beat_q;
      other_rows   = (32'(other_words) + Ports - 1) / Ports;
      row          = 32'(beat) % other_rows;
      load_operand = nprime ? OS_N : (32'(beat) < other_rows) ? OS_B : OS_A;
      for (int unsigned p = 0; p < Ports; p++) begin
        int unsigned index;
        index         = Ports * row + p;
        load_valid[p] = other_load && index < 32'(other_words);
        load_index[p] = IndexW'(index);
        load_data[p]  = other_data_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_loading_q <= 1'b0;
      other_nprime_q  <= 1'b0;
      other_words_q   <= '0;
      other_beat_q    <= '0;
    end else begin
      if (other_start) begin
        other_nprime_q <= other_nprime_i;
        other_words_q  <= start_words;
      end
      if (other_load) begin
        if (32'(other_start ? '0 : other_beat_q) + 1 == 32'(other_beats)) begin
          other_loading_q <= 1'b0;
          other_beat_q    <= '0;
        end else begin
          other_loading_q <= 1'b1;
          other_beat_q    <= (other_start ? '0 : other_beat_q) + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Half engine
  // ===========================================================================

  pri_mont_half #(
      .DigitW     (DigitW),
      .BlockDigits(BlockDigits),
      .Lanes      (Lanes),
      .MaxDigits  (MaxDigits)
  ) u_half (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wipe_i          (1'b0),
      .load_valid_i    (load_valid),
      .load_context_i  (load_context),
      .load_operand_i  (load_operand),
      .load_index_i    (load_index),
      .load_data_i     (load_data),
      .start_i         (start),
      .start_context_i (start_context),
      .start_op_i      (start_op),
      .start_words_i   (start_words),
      .result_valid_o  (result_valid),
      .result_context_o(result_context),
      .result_index_o  (result_index),
      .result_data_o   (result_data),
      .result_ready_i  (1'b1),
      .result_last_o   (result_last),
      .last_context_o  (last_context),
      .done_o          (done),
      .busy_o          (busy),
      .idle_o          (idle),
      .state_o         (state),
      .state_n_o       (state_n)
  );

  // ===========================================================================
  // Sequence of context 0
  // ===========================================================================

  logic [DigitW-1:0] result_q[MaxDigits];
  logic              last_product;

  assign last_product = Mode != 1 || second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= PH_FILL;
      second_q <= 1'b0;
      beat_q   <= '0;
      cycles_q <= '0;
      result_q <= '{default: '0};
    end else begin
      if (cycles_q <= CountW'(2 * DoneBound)) cycles_q <= cycles_q + 1'b1;
      if (result_valid && !result_context) begin
        for (int unsigned p = 0; p < Ports; p++) begin
          if (32'(result_index) + p < MaxDigits) result_q[32'(result_index)+p] <= result_data[p];
        end
      end
      unique case (phase_q)
        PH_FILL: phase_q <= (Mode == 2) ? PH_LOAD : PH_MODULUS;
        PH_MODULUS: begin
          beat_q <= beat_q + 1'b1;
          if (32'(beat_q) == Rows - 1) begin
            beat_q  <= '0;
            phase_q <= PH_LOAD;
          end
        end
        PH_LOAD: begin
          beat_q <= beat_q + 1'b1;
          if (32'(beat_q) == ((Mode == 2) ? Rows : 2 * Rows) - 1) begin
            beat_q  <= '0;
            phase_q <= PH_WAIT;
          end
        end
        PH_WAIT: begin
          if (done[0]) phase_q <= last_product ? PH_FINISHED : PH_GAP;
        end
        // The chained product starts in the cycle after the done pulse,
        // the first in which the context is free again
        PH_GAP: begin
          second_q <= 1'b1;
          phase_q  <= PH_LOAD;
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_q == PH_GAP) begin
      for (int unsigned k = 0; k < Words; k++) first_value[DigitW*k+:DigitW] <= result_q[k];
    end
  end

  // ===========================================================================
  // Reference product
  // ===========================================================================

  // The reference is computed once, in the cycle after the operands are
  // fixed, and held. The reference proof shows that it is exact, that
  // T*R = A*B + M*N and that T < 2N, for every operand set that the
  // assumptions below admit.
  logic [BlockW-1:0] nprime;
  logic [BlockW-1:0] reference_low      [Blocks];
  logic [BlockW-1:0] reference_m        [Blocks];
  logic [  RefW-1:0] reference_t;
  logic [ValueW-1:0] reference_result;
  logic              reference_capture;
  logic [BlockW-1:0] reference_low_q    [Blocks];
  logic [BlockW-1:0] reference_m_q      [Blocks];
  logic [ValueW-1:0] reference_result_q;
  logic [  RefW-1:0] reference_t_q;
  logic [2*ValueW+1:0] reference_ab;
  logic                reference_exact;
  // M*N is checked by the reference proof alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*ValueW+1:0] reference_mn;
  /* verilator lint_on UNUSEDSIGNAL */

  assign nprime = u_half.g_context[0].u_seq.nprime_q;

  // ===========================================================================
  // Product table
  // ===========================================================================

  localparam int unsigned TableW = (2 * DigitW) << (2 * DigitW);

  logic [TableW-1:0] product_table;

  assign reference_capture = phase_q == PH_MODULUS;

  fv_mont_reference #(
      .DigitW       (DigitW),
      .BlockDigits  (BlockDigits),
      .Words        (Words),
      .TableProducts(TableProducts)
  ) u_reference (
      .n_i     (reference_capture ? n_value : '0),
      .a_i     (reference_capture ? a_operand : '0),
      .b_i     (reference_capture ? b_value : '0),
      .nprime_i(reference_capture ? nprime : '0),
      .table_i (product_table),
      .low_o   (reference_low),
      .m_o     (reference_m),
      .t_o     (reference_t),
      .result_o(reference_result),
      .ab_o    (reference_ab),
      .mn_o    (reference_mn),
      .exact_o (reference_exact)
  );

  always_ff @(posedge clk_i) begin
    if (reference_capture) begin
      reference_low_q    <= reference_low;
      reference_m_q      <= reference_m;
      reference_result_q <= reference_result;
      reference_t_q      <= reference_t;
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================

  logic              operands_ok;
  logic [BlockW-1:0] nprime_check;
  logic              nprime_ok;

  // A*B < R*N, with A*B formed digit by digit as the reference proof forms it
  assign operands_ok = n_value[0] &&
      (!reference_capture || reference_ab < ((2 * ValueW + 2)'(n_value) << ValueW));
  assign nprime_check = nprime * BlockW'(n_value);
  assign nprime_ok = nprime_check == '1;

`ifdef FORMAL
  // The solver starts from this declared value, so reset is held in step 0
  /* verilator lint_off PROCASSINIT */
  logic initial_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) initial_q <= 1'b0;

  if (TableProducts) begin : g_table
    // The proof script cuts the multiply of every lane, so the first stage
    // of its product takes a free value, which is tied here to the table.
    // The table is fixed with the operands.
    logic [TableW-1:0] table_q;
    logic [DigitW-1:0] x_past[Lanes];
    logic [DigitW-1:0] y_past[Lanes];
    logic [2*DigitW-1:0] first_stage[Lanes];
    logic [2*DigitW-1:0] expected[Lanes];
    logic [(1<<(2*DigitW))-1:0] entry_ok;

    assign product_table = table_q;

    always_ff @(posedge clk_i) begin
      if (phase_q == PH_FILL) table_q <= table_i;
    end

    // The column carries are sized for digit products, which are never above
    // (2^DigitW - 1)^2, and a lane with a zero factor must add nothing
    logic [2*DigitW-1:0] entries[1<<(2*DigitW)];

    for (genvar x = 0; x < 2 ** DigitW; x++) begin : g_x
      for (genvar y = 0; y < 2 ** DigitW; y++) begin : g_y
        localparam int unsigned Index = x * 2 ** DigitW + y;
        assign entries[Index] = table_q[2*DigitW*Index+:2*DigitW];
        assign entry_ok[Index] = 32'(entries[Index]) <= (2 ** DigitW - 1) ** 2 &&
            (x != 0 && y != 0 || entries[Index] == '0);
      end
    end

    MontTableRange :
    assume property (@(posedge clk_i) initial_q || phase_q == PH_FILL || &entry_ok);

    for (genvar l = 0; l < Lanes; l++) begin : g_lane
      always_ff @(posedge clk_i) begin
        x_past[l] <= u_half.u_issue.g_lane[l].u_lane.x_q;
        y_past[l] <= u_half.u_issue.g_lane[l].u_lane.y_q;
      end
      assign first_stage[l] = u_half.u_issue.g_lane[l].u_lane.g_small.stage_q[0];
      assign expected[l] = entries[{x_past[l], y_past[l]}];
      MontLaneTable :
      assume property (@(posedge clk_i) initial_q || phase_q == PH_FILL ||
                       first_stage[l] == expected[l]);
    end
  end else begin : g_no_table
    assign product_table = '0;
  end

  always_comb begin
    if (initial_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  MontOperands :
  assume property (@(posedge clk_i) !rst_ni || phase_q == PH_FILL || operands_ok);
  // A product runs on the N' that the N' proof shows a MOD_LOAD leaves
  MontNPrimeLoaded :
  assume property (@(posedge clk_i) Mode == 2 || phase_q == PH_FILL || nprime_ok);
  // Shown by the reference proof for these operands and N'
  MontReferenceBound :
  assume property (@(posedge clk_i) !reference_capture || reference_t < (RefW'(n_value) << 1));
  MontReferenceExact :
  assume property (@(posedge clk_i) !reference_capture || reference_exact);
`else
  assign product_table = '0;

  `PRI_ASSUME(MontOperands, phase_q != PH_FILL |-> operands_ok)
  `PRI_ASSUME(MontNPrimeLoaded, Mode == 2 || phase_q == PH_FILL || nprime_ok)
  `PRI_ASSUME(MontReferenceBound, reference_capture |-> reference_t < (RefW'(n_value) << 1))
  `PRI_ASSUME(MontReferenceExact, reference_capture |-> reference_exact)
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // The half is checked against the reference: every block quotient in its
  // M*N pass, and the selected result when the product is done
  logic [ValueW-1:0] result_value;
  logic              low_check;
  logic              low_ok;
  logic [BlockW-1:0] low_mask;
  logic              quotient_check;
  logic              quotient_ok;
  logic              sum_check;
  logic              sum_ok;
  logic              select_check;
  logic              select_ok;
  logic              product_done;
  logic              nprime_done;
  logic              finished;

  always_comb begin
    for (int unsigned k = 0; k < Words; k++) result_value[DigitW*k+:DigitW] = result_q[k];
  end

  // The low sums of a product's blocks arrive in block order
  logic [$clog2(Blocks+1)-1:0] low_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_count_q <= '0;
    end else if (phase_q == PH_GAP) begin
      low_count_q <= '0;
    end else if (u_half.g_context[0].u_seq.low_valid_i && 32'(low_count_q) < Blocks) begin
      low_count_q <= low_count_q + 1'b1;
    end
  end

  // Expected low sum and quotient of the block in hand
  logic [BlockW-1:0] low_expected;
  logic [BlockW-1:0] m_expected;

  always_comb begin
    for (int unsigned k = 0; k < BlockDigits; k++) begin
      low_mask[DigitW*k+:DigitW] = (32'(low_count_q) * BlockDigits + k < Words) ? '1 : '0;
    end
    low_expected = '0;
    m_expected   = '0;
    for (int unsigned k = 0; k < Blocks; k++) begin
      if (32'(low_count_q) == k) low_expected = reference_low_q[k];
      if (32'(u_half.g_context[0].u_seq.block_q) == k) m_expected = reference_m_q[k];
    end
  end

  assign low_check = CheckResult && Mode != 2 && (phase_q == PH_WAIT || phase_q == PH_LOAD) &&
      u_half.g_context[0].u_seq.low_valid_i;
  assign low_ok = 32'(low_count_q) < Blocks &&
      (u_half.g_context[0].u_seq.low_i & low_mask) == low_expected;
  assign quotient_check = CheckResult && Mode != 2 && phase_q == PH_WAIT &&
      u_half.g_context[0].u_seq.state_q == HS_MN;
  assign quotient_ok = 32'(u_half.g_context[0].u_seq.block_q) < Blocks &&
      u_half.g_context[0].u_seq.m_now == m_expected;
  // Words of T as the final step writes them into the B file, and the
  // choice between T and T - N
  localparam int unsigned Groups = Lanes / BlockDigits;

  always_comb begin
    sum_check = 1'b0;
    sum_ok    = 1'b1;
    for (int unsigned g = 0; g < Groups; g++) begin
      int unsigned index;
      index = Groups * 32'(u_half.final_write_entry[g]) + g;
      if (u_half.final_write_valid[g] && !u_half.u_final.context_q && index < Words) begin
        sum_check = 1'b1;
        sum_ok = sum_ok && u_half.final_sum[g] == reference_t_q[DigitW*index+:DigitW];
      end
    end
    sum_check = sum_check && CheckResult && Mode != 2 && phase_q == PH_WAIT;
  end

  assign select_check = CheckResult && Mode != 2 && phase_q == PH_WAIT && u_half.final_valid &&
      !u_half.final_context;
  assign select_ok = u_half.final_select == (reference_t_q >= RefW'(n_value));
  assign product_done = CheckResult && Mode != 2 && done[0] && phase_q == PH_WAIT;
  assign nprime_done = CheckResult && Mode == 2 && done[0] && phase_q == PH_WAIT;

  assign finished = phase_q == PH_FINISHED || cycles_q < CountW'((Mode == 1 ? 2 : 1) * DoneBound);

`ifdef FORMAL
  MontLowSum :
  assert property (@(posedge clk_i) !rst_ni || !low_check || low_ok);
  MontQuotient :
  assert property (@(posedge clk_i) !rst_ni || !quotient_check || quotient_ok);
  MontFinalSum :
  assert property (@(posedge clk_i) !rst_ni || !sum_check || sum_ok);
  MontFinalSelect :
  assert property (@(posedge clk_i) !rst_ni || !select_check || select_ok);
  MontResult :
  assert property (@(posedge clk_i) !rst_ni || !product_done || result_value == reference_result_q);
  MontBelowModulus :
  assert property (@(posedge clk_i) !rst_ni || !product_done || result_value < n_value);
  MontNPrime :
  assert property (@(posedge clk_i) !rst_ni || !nprime_done || nprime_ok);
  MontFinishes :
  assert property (@(posedge clk_i) !rst_ni || finished);

  MontDoneCover :
  cover property (@(posedge clk_i) rst_ni && phase_q == PH_WAIT && done[0] && last_product);
`else
  `PRI_ASSERT(MontLowSum, low_check |-> low_ok)
  `PRI_ASSERT(MontQuotient, quotient_check |-> quotient_ok)
  `PRI_ASSERT(MontFinalSum, sum_check |-> sum_ok)
  `PRI_ASSERT(MontFinalSelect, select_check |-> select_ok)
  `PRI_ASSERT(MontResult, product_done |-> result_value == reference_result_q)
  `PRI_ASSERT(MontBelowModulus, product_done |-> result_value < n_value)
  `PRI_ASSERT(MontNPrime, nprime_done |-> nprime_ok)
  `PRI_ASSERT(MontFinishes, finished)
  `PRI_COVER(MontDoneCover, phase_q == PH_WAIT && done[0] && last_product)
`endif

endmodule
