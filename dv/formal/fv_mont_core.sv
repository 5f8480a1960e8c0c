// =============================================================================
// fv_mont_core.sv : Montgomery half engine product proof harness
// =============================================================================

`include "pri_assert.svh"

module fv_mont_core
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW      = 4,
    parameter  int unsigned BlockDigits = 2,
    parameter  int unsigned Lanes       = 4,
    parameter  int unsigned MaxDigits   = 4,
    parameter  int unsigned Words       = 3,
    parameter  int unsigned DoneBound   = 120,
    localparam int unsigned ValueW      = DigitW * Words,
    localparam int unsigned WordsW      = $clog2(MaxDigits + 1),
    localparam int unsigned IndexW      = $clog2(MaxDigits)
) (
    input logic              clk_i,
    // The assertions also sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [ValueW-1:0] n_i,
    input logic [ValueW-1:0] a_i,
    input logic [ValueW-1:0] b_i
);

  localparam int unsigned Ports = 4;
  localparam int unsigned Rows = (Words + Ports - 1) / Ports;
  localparam int unsigned CountW = $clog2(DoneBound + 2);
  localparam int unsigned BlockW = DigitW * BlockDigits;
  localparam int unsigned Blocks = (Words + BlockDigits - 1) / BlockDigits;
  localparam int unsigned QuotientW = BlockW * Blocks;
  localparam int unsigned IdentityW = ValueW + QuotientW + 2;
  localparam int unsigned BeatW = $clog2(2 * Rows + 1);

  typedef enum logic [2:0] {
    HS_FILL,
    HS_NPRIME,
    HS_NPRIME_WAIT,
    HS_PRODUCT,
    HS_PRODUCT_WAIT,
    HS_FINISHED
  } phase_e;

  // ===========================================================================
  // Product identity
  // ===========================================================================

  // Schoolbook product over digits
  function automatic logic [IdentityW-1:0] digit_product(logic [QuotientW-1:0] x,
                                                         logic [QuotientW-1:0] y);
    logic [IdentityW-1:0] sum;
    logic [ 2*DigitW-1:0] partial;
    sum = '0;
    for (int unsigned i = 0; i < QuotientW / DigitW; i++) begin
      for (int unsigned j = 0; j < QuotientW / DigitW; j++) begin
        partial = (2 * DigitW)'(x[DigitW*i+:DigitW]) * (2 * DigitW)'(y[DigitW*j+:DigitW]);
        if ((i + j) * DigitW < IdentityW) begin
          sum = sum + (IdentityW'(partial) << (DigitW * (i + j)));
        end
      end
    end
    return sum;
  endfunction

  // ===========================================================================
  // Operands, fixed after the first cycle
  // ===========================================================================

  phase_e              phase_q;
  logic   [ValueW-1:0] n_value;
  logic   [ValueW-1:0] a_value;
  logic   [ValueW-1:0] b_value;
  logic   [CountW-1:0] cycles_q;
  logic   [ BeatW-1:0] beat_q;

  always_ff @(posedge clk_i) begin
    if (phase_q == HS_FILL) begin
      n_value <= n_i;
      a_value <= a_i;
      b_value <= b_i;
    end
  end

  function automatic logic [DigitW-1:0] digit_of(logic [ValueW-1:0] value, int unsigned index);
    return (index < Words) ? value[DigitW*index+:DigitW] : '0;
  endfunction

  // ===========================================================================
  // Half engine, context 0
  // ===========================================================================

  // Each command starts with its first row of words. N' takes the rows of N,
  // a product the rows of B and then of A.
  logic         [       3:0] load_valid;
  operand_sel_e              load_operand;
  logic         [IndexW-1:0] load_index   [Ports];
  logic         [DigitW-1:0] load_data    [Ports];
  logic                      start;
  core_op_e                  start_op;
  logic                      result_valid;
  logic                      result_context;
  logic         [IndexW-1:0] result_index;
  logic         [DigitW-1:0] result_data  [Ports];
  logic         [       1:0] done;
  // Context 0 only, and the state copies are checked inside the half
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [       1:0] busy;
  logic                      idle;
  logic         [      15:0] state_n;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [      15:0] state;

  always_comb begin
    int unsigned row;
    logic        loading;
    loading      = (phase_q == HS_NPRIME || phase_q == HS_PRODUCT);
    start        = loading && beat_q == '0;
    start_op     = (phase_q == HS_PRODUCT) ? CO_PRODUCT : CO_NPRIME;
    row          = 32'(beat_q) % Rows;
    load_operand = (phase_q == HS_NPRIME) ? OS_N : (32'(beat_q) < Rows) ? OS_B : OS_A;
    for (int unsigned p = 0; p < Ports; p++) begin
      int unsigned index;
      index         = Ports * row + p;
      load_valid[p] = loading && index < Words;
      load_index[p] = IndexW'(index);
      unique case (load_operand)
        OS_N:    load_data[p] = digit_of(n_value, index);
        OS_B:    load_data[p] = digit_of(b_value, index);
        default: load_data[p] = digit_of(a_value, index);
      endcase
    end
  end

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
      .load_context_i  (1'b0),
      .load_operand_i  (load_operand),
      .load_index_i    (load_index),
      .load_data_i     (load_data),
      .start_i         (start),
      .start_context_i (1'b0),
      .start_op_i      (start_op),
      .start_words_i   (WordsW'(Words)),
      .result_valid_o  (result_valid),
      .result_context_o(result_context),
      .result_index_o  (result_index),
      .result_data_o   (result_data),
      .result_ready_i  (1'b1),
      .done_o          (done),
      .busy_o          (busy),
      .idle_o          (idle),
      .state_o         (state),
      .state_n_o       (state_n)
  );

  // ===========================================================================
  // Sequence
  // ===========================================================================

  logic [DigitW-1:0] result_q[MaxDigits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= HS_FILL;
      beat_q   <= '0;
      cycles_q <= '0;
      result_q <= '{default: '0};
    end else begin
      if (cycles_q <= CountW'(DoneBound)) cycles_q <= cycles_q + 1'b1;
      if (result_valid && !result_context) begin
        for (int unsigned p = 0; p < Ports; p++) begin
          if (32'(result_index) + p < MaxDigits) result_q[32'(result_index)+p] <= result_data[p];
        end
      end
      unique case (phase_q)
        HS_FILL: phase_q <= HS_NPRIME;
        HS_NPRIME: begin
          beat_q <= beat_q + 1'b1;
          if (32'(beat_q) == Rows - 1) begin
            beat_q  <= '0;
            phase_q <= HS_NPRIME_WAIT;
          end
        end
        HS_NPRIME_WAIT: begin
          if (done[0]) phase_q <= HS_PRODUCT;
        end
        HS_PRODUCT: begin
          beat_q <= beat_q + 1'b1;
          if (32'(beat_q) == 2 * Rows - 1) begin
            beat_q  <= '0;
            phase_q <= HS_PRODUCT_WAIT;
          end
        end
        HS_PRODUCT_WAIT: begin
          if (done[0]) phase_q <= HS_FINISHED;
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Quotient witness
  // ===========================================================================

  // The block quotient is taken from context 0's sequencer in the first cycle
  // after the first M*N issue of each block. It serves only as a witness: any
  // quotient that satisfies the identity below proves the result, so a wrong
  // capture can fail the proof but never pass it.
  logic [QuotientW-1:0] quotient_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quotient_q <= '0;
    end else if (phase_q == HS_PRODUCT_WAIT && state[3:0] == HS_MN &&
                 u_half.g_context[0].u_seq.cycle_q == 7'd1) begin
      for (int unsigned k = 0; k < Blocks; k++) begin
        if (32'(u_half.g_context[0].u_seq.block_q) == k) begin
          quotient_q[BlockW*k+:BlockW] <= u_half.g_context[0].u_seq.m_q;
        end
      end
    end
  end

  // ===========================================================================
  // Assumptions
  // ===========================================================================

  logic operands_ok;

  assign operands_ok = n_value[0] &&
      ((2 * ValueW)'(a_value) * (2 * ValueW)'(b_value) < ((2 * ValueW)'(n_value) << ValueW));

`ifdef FORMAL
  // The solver starts from this declared value, so reset is held in step 0
  /* verilator lint_off PROCASSINIT */
  logic initial_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) initial_q <= 1'b0;

  always_comb begin
    if (initial_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  MontOperands :
  assume property (@(posedge clk_i) !rst_ni || phase_q == HS_FILL || operands_ok);
`else
  `PRI_ASSUME(MontOperands, phase_q != HS_FILL |-> operands_ok)
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // result * R equals A*B + M*N, or A*B + M*N - N*R after the final
  // subtraction, and result < N. Together they give result = A*B*R^-1 mod N.
  logic [   ValueW-1:0] result_value;
  logic [IdentityW-1:0] result_scaled;
  logic [IdentityW-1:0] modulus_scaled;
  logic [IdentityW-1:0] reduced_sum;
  logic                 product_done;
  logic                 result_ok;
  logic                 below_modulus;

  always_comb begin
    for (int unsigned k = 0; k < Words; k++) result_value[DigitW*k+:DigitW] = result_q[k];
  end

  assign result_scaled = IdentityW'(result_value) << ValueW;
  assign modulus_scaled = IdentityW'(n_value) << ValueW;
  assign reduced_sum = digit_product(
      QuotientW'(a_value), QuotientW'(b_value)
  ) + digit_product(
      quotient_q, QuotientW'(n_value)
  );
  assign product_done = done[0] && phase_q == HS_PRODUCT_WAIT;
  assign result_ok = result_scaled == reduced_sum || result_scaled + modulus_scaled == reduced_sum;
  assign below_modulus = result_value < n_value;

`ifdef FORMAL
  MontResult :
  assert property (@(posedge clk_i) !rst_ni || !product_done || result_ok);
  MontBelowModulus :
  assert property (@(posedge clk_i) !rst_ni || !product_done || below_modulus);
  MontFinishes :
  assert property (@(posedge clk_i) !rst_ni || phase_q == HS_FINISHED ||
                   cycles_q < CountW'(DoneBound));
  MontDoneCover :
  cover property (@(posedge clk_i) rst_ni && product_done);
`else
  `PRI_ASSERT(MontResult, product_done |-> result_ok)
  `PRI_ASSERT(MontBelowModulus, product_done |-> below_modulus)
  `PRI_ASSERT(MontFinishes, phase_q != HS_FINISHED |-> cycles_q < CountW'(DoneBound))
  `PRI_COVER(MontDoneCover, product_done)
`endif

endmodule
