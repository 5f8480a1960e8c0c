// =============================================================================
// fv_mont_core.sv : Montgomery core product proof harness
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
    parameter  int unsigned DoneBound   = 90,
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

  localparam int unsigned Banks = 4;
  localparam int unsigned ReadLat = 2;
  localparam int unsigned Operands = 3;
  localparam int unsigned CountW = $clog2(DoneBound + 2);
  localparam int unsigned BlockW = DigitW * BlockDigits;
  localparam int unsigned Blocks = (Words + BlockDigits - 1) / BlockDigits;
  localparam int unsigned QuotientW = BlockW * Blocks;
  localparam int unsigned IdentityW = ValueW + QuotientW + 2;

  typedef enum logic [2:0] {
    HS_FILL,
    HS_LOAD_N,
    HS_NPRIME,
    HS_LOAD_AB,
    HS_PRODUCT,
    HS_FINISHED
  } phase_e;

  typedef enum logic [1:0] {
    MO_N = 2'd0,
    MO_A = 2'd1,
    MO_B = 2'd2
  } operand_e;

  typedef struct packed {
    logic              valid;
    operand_sel_e      sel;
    logic [IndexW-1:0] index;
    logic [DigitW-1:0] data;
  } read_tag_t;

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
  // Operand memory model
  // ===========================================================================

  phase_e                                  phase_q;
  logic      [  DigitW-1:0]                memory_q  [Operands][MaxDigits];
  logic      [Operands-1:0][MaxDigits-1:0] pending_q;
  read_tag_t                               read_tag_q[   Banks][  ReadLat];
  logic      [  CountW-1:0]                cycles_q;
  logic                                    started_q;

  logic      [  ValueW-1:0]                n_value;
  logic      [  ValueW-1:0]                a_value;
  logic      [  ValueW-1:0]                b_value;

  always_comb begin
    for (int unsigned k = 0; k < Words; k++) begin
      n_value[DigitW*k+:DigitW] = memory_q[MO_N][k];
      a_value[DigitW*k+:DigitW] = memory_q[MO_A][k];
      b_value[DigitW*k+:DigitW] = memory_q[MO_B][k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_q == HS_FILL) begin
      memory_q <= '{default: '0};
      for (int unsigned k = 0; k < Words; k++) begin
        memory_q[MO_N][k] <= n_i[DigitW*k+:DigitW];
        memory_q[MO_A][k] <= a_i[DigitW*k+:DigitW];
        memory_q[MO_B][k] <= b_i[DigitW*k+:DigitW];
      end
    end
  end

  // ===========================================================================
  // Bank reads
  // ===========================================================================

  // Bank b serves digits b, b+4, ... and reads its lowest pending digit each
  // cycle, N before A before B.
  logic      [Operands-1:0][MaxDigits-1:0] issue_mask;
  read_tag_t                               issue      [Banks];
  logic      [   Banks-1:0]                offered;

  always_comb begin
    issue_mask = '0;
    for (int unsigned b = 0; b < Banks; b++) issue[b] = '0;
    offered = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned o = 0; o < Operands; o++) begin
        for (int unsigned k = b; k < MaxDigits; k += Banks) begin
          if (pending_q[o][k] && !offered[b]) begin
            offered[b]       = 1'b1;
            issue_mask[o][k] = 1'b1;
            issue[b].valid   = 1'b1;
            issue[b].sel     = (o == 32'(MO_N)) ? OS_N : (o == 32'(MO_A)) ? OS_A : OS_B;
            issue[b].index   = IndexW'(k);
            issue[b].data    = memory_q[o][k];
          end
        end
      end
    end
  end

  logic reads_idle;

  always_comb begin
    reads_idle = (pending_q == '0);
    for (int unsigned b = 0; b < Banks; b++) begin
      for (int unsigned s = 0; s < ReadLat; s++) begin
        reads_idle = reads_idle && !read_tag_q[b][s].valid;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < Banks; b++) begin
        for (int unsigned s = 0; s < ReadLat; s++) read_tag_q[b][s] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < Banks; b++) begin
        read_tag_q[b][0] <= issue[b];
        for (int unsigned s = 1; s < ReadLat; s++) begin
          read_tag_q[b][s] <= read_tag_q[b][s-1];
        end
      end
    end
  end

  // ===========================================================================
  // Core
  // ===========================================================================

  logic                      write_valid  [    Banks];
  operand_sel_e              write_sel    [    Banks];
  logic         [IndexW-1:0] write_index  [    Banks];
  logic         [DigitW-1:0] write_data   [    Banks];
  logic                      core_start;
  core_op_e                  core_op;
  logic                      core_busy;
  logic                      core_done;
  // Single products only, and the state copy is checked inside the core
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      core_second;
  logic         [       4:0] core_state_n;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [DigitW-1:0] result       [MaxDigits];
  logic         [       4:0] core_state;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      write_valid[b] = read_tag_q[b][ReadLat-1].valid;
      write_sel[b]   = read_tag_q[b][ReadLat-1].sel;
      write_index[b] = read_tag_q[b][ReadLat-1].index;
      write_data[b]  = read_tag_q[b][ReadLat-1].data;
    end
  end

  // Start in the cycle after the last operand write reaches the core port
  assign core_start = reads_idle && !started_q && !core_busy &&
      (phase_q == HS_NPRIME || phase_q == HS_PRODUCT);
  assign core_op = (phase_q == HS_PRODUCT) ? CO_PRODUCT : CO_NPRIME;

  pri_mont_core #(
      .DigitW     (DigitW),
      .BlockDigits(BlockDigits),
      .Lanes      (Lanes),
      .MaxDigits  (MaxDigits),
      .Slots      (2),
      .WritePorts (Banks)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (1'b0),
      .start_i      (core_start),
      .op_i         (core_op),
      .words_i      (WordsW'(Words)),
      .slot_i       (1'b0),
      .dual_i       (1'b0),
      .slot_dual_i  (1'b0),
      .base_i       ('0),
      .pair_i       (1'b0),
      .write_valid_i(write_valid),
      .write_sel_i  (write_sel),
      .write_index_i(write_index),
      .write_data_i (write_data),
      .write_dual_i (1'b0),
      .busy_o       (core_busy),
      .done_o       (core_done),
      .done_second_o(core_second),
      .result_o     (result),
      .state_o      (core_state),
      .state_n_o    (core_state_n)
  );

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= HS_FILL;
      pending_q <= '0;
      started_q <= 1'b0;
      cycles_q  <= '0;
    end else begin
      pending_q <= pending_q & ~issue_mask;
      if (cycles_q <= CountW'(DoneBound)) cycles_q <= cycles_q + 1'b1;
      if (core_start) started_q <= 1'b1;

      unique case (phase_q)
        HS_FILL: begin
          phase_q <= HS_LOAD_N;
          for (int unsigned k = 0; k < Words; k++) pending_q[MO_N][k] <= 1'b1;
        end
        HS_LOAD_N: begin
          if (reads_idle) phase_q <= HS_NPRIME;
        end
        HS_NPRIME: begin
          if (core_done) begin
            phase_q   <= HS_LOAD_AB;
            started_q <= 1'b0;
            for (int unsigned k = 0; k < Words; k++) begin
              pending_q[MO_A][k] <= 1'b1;
              pending_q[MO_B][k] <= 1'b1;
            end
          end
        end
        HS_LOAD_AB: begin
          if (reads_idle) phase_q <= HS_PRODUCT;
        end
        HS_PRODUCT: begin
          if (core_done) phase_q <= HS_FINISHED;
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Quotient witness
  // ===========================================================================

  // The block quotient is taken from the core as it enters each reduce pass.
  // It serves only as a witness: any quotient that satisfies the identity
  // below proves the result, so a wrong capture can fail the proof but never
  // pass it.
  // Encoding of the core's reduce pass state (CS_MN)
  localparam logic [4:0] StateReduce = 5'd10;

  logic [QuotientW-1:0] quotient_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quotient_q <= '0;
    end else if (phase_q == HS_PRODUCT && core_state == StateReduce && u_core.group_q == '0) begin
      for (int unsigned k = 0; k < Blocks; k++) begin
        if (32'(u_core.block_q) == k) quotient_q[BlockW*k+:BlockW] <= u_core.m_q[0];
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
  logic                 high_zero;

  always_comb begin
    high_zero = 1'b1;
    for (int unsigned k = 0; k < Words; k++) result_value[DigitW*k+:DigitW] = result[k];
    for (int unsigned k = Words; k < MaxDigits; k++) high_zero = high_zero && (result[k] == '0);
  end

  assign result_scaled = IdentityW'(result_value) << ValueW;
  assign modulus_scaled = IdentityW'(n_value) << ValueW;
  assign reduced_sum = digit_product(
      QuotientW'(a_value), QuotientW'(b_value)
  ) + digit_product(
      quotient_q, QuotientW'(n_value)
  );
  assign product_done = core_done && phase_q == HS_PRODUCT;
  assign result_ok      = high_zero && (result_scaled == reduced_sum ||
                                        result_scaled + modulus_scaled == reduced_sum);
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
