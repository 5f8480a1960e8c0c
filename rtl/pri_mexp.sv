// =============================================================================
// pri_mexp.sv : exponentiation and raw modular operation sequencer
// =============================================================================

module pri_mexp
  import pri_pkg::*;
  import pri_mexp_pkg::*;
(
    input  logic                clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                start_i,
    input  job_t                job_i,
    output compute_done_t       done_o,
    input  logic                halt_i,
    output logic                idle_o,
    output logic                mont_cmd_valid_o,
    input  logic                mont_cmd_ready_i,
    output mont_cmd_t           mont_cmd_o,
    input  logic          [3:0] mont_done_i,
    input  logic          [3:0] mont_place_busy_i,
    output logic                malu_cmd_valid_o,
    input  logic                malu_cmd_ready_i,
    output malu_cmd_t           malu_cmd_o,
    input  malu_done_t          malu_done_i,
    output logic                scan_valid_o,
    input  logic                scan_ready_i,
    output scan_req_t           scan_req_o,
    input  logic                token_valid_i,
    output logic                token_ready_o,
    input  scan_token_t         token_i,
    output logic                blind_valid_o,
    input  logic                blind_ready_i,
    output blind_req_t          blind_req_o,
    input  blind_done_t         blind_done_i,
    input  logic                svc_valid_i,
    output logic                svc_ready_o,
    input  svc_req_t            svc_req_i,
    output svc_done_t           svc_done_o,
    output state_chk_t          state_chk_o,
    output state_chk_t          priv_state_chk_o,
    output state_chk_t          ladder_state_chk_o
);

  `include "pri_assert.svh"

  localparam int unsigned StateW = StateChkW;

  // RSA_CRT and DH run in pri_mexp_priv and its ladder
  logic private_job;
  logic public_start;

  assign private_job  = job_i.opcode inside {OP_RSA_CRT, OP_DH};
  assign public_start = start_i && !private_job;

  chain_seq_t                 seq_q;
  compute_done_t              private_done;
  logic                       private_idle;
  logic                       ladder_idle;

  // ===========================================================================
  // Public sequencer and inversion service
  // ===========================================================================

  compute_done_t              public_done;
  logic                       public_idle;
  logic                       pub_mont_valid;
  mont_cmd_t                  pub_mont_cmd;
  logic                       pub_malu_valid;
  malu_cmd_t                  pub_malu_cmd;
  logic          [StateW-1:0] public_state;
  logic          [StateW-1:0] public_state_n;

  pri_mexp_seq u_seq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (public_start),
      .job_i            (job_i),
      .done_o           (public_done),
      .halt_i           (halt_i),
      .idle_o           (public_idle),
      .others_idle_i    (private_idle && ladder_idle),
      .svc_valid_i      (svc_valid_i),
      .svc_ready_o      (svc_ready_o),
      .svc_req_i        (svc_req_i),
      .svc_done_o       (svc_done_o),
      .mont_cmd_valid_o (pub_mont_valid),
      .mont_cmd_ready_i (mont_cmd_ready_i),
      .mont_cmd_o       (pub_mont_cmd),
      .mont_done_i      (mont_done_i),
      .mont_place_busy_i(mont_place_busy_i[MontSlot]),
      .mont_seq_i       (seq_q),
      .malu_cmd_valid_o (pub_malu_valid),
      .malu_cmd_ready_i (malu_cmd_ready_i),
      .malu_cmd_o       (pub_malu_cmd),
      .malu_done_i      (malu_done_i),
      .scan_valid_o     (scan_valid_o),
      .scan_ready_i     (scan_ready_i),
      .scan_req_o       (scan_req_o),
      .token_valid_i    (token_valid_i),
      .token_ready_o    (token_ready_o),
      .token_i          (token_i),
      .state_o          (public_state),
      .state_n_o        (public_state_n)
  );

  // ===========================================================================
  // Private-key programs and the ladder
  // ===========================================================================

  logic                     private_mont_valid;
  logic                     private_mont_claim;
  mont_cmd_t                private_mont_cmd;
  logic                     private_malu_valid;
  logic                     private_malu_claim;
  malu_cmd_t                private_malu_cmd;
  logic                     private_blind_valid;
  blind_req_t               private_blind_req;
  logic                     ladder_start;
  logic        [       1:0] ladder_enable;
  ladder_cfg_t [       1:0] ladder_cfg;
  logic                     ladder_done;
  logic                     ladder_mont_valid;
  logic                     ladder_mont_claim;
  logic                     ladder_read_claim;
  mont_cmd_t                ladder_mont_cmd;
  logic                     ladder_read_valid;
  blind_req_t               ladder_read_req;
  logic        [StateW-1:0] private_state;
  logic        [StateW-1:0] private_state_n;
  logic        [StateW-1:0] ladder_state;
  logic        [StateW-1:0] ladder_state_n;

  pri_mexp_priv u_priv (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start_i && private_job),
      .job_i            (job_i),
      .done_o           (private_done),
      .halt_i           (halt_i),
      .idle_o           (private_idle),
      .mont_cmd_valid_o (private_mont_valid),
      .mont_cmd_claim_o (private_mont_claim),
      .mont_cmd_ready_i (mont_cmd_ready_i),
      .mont_cmd_o       (private_mont_cmd),
      .mont_done_i      (mont_done_i),
      .mont_place_busy_i(mont_place_busy_i[0]),
      .mont_seq_i       (seq_q),
      .malu_cmd_valid_o (private_malu_valid),
      .malu_cmd_claim_o (private_malu_claim),
      .malu_cmd_ready_i (malu_cmd_ready_i),
      .malu_cmd_o       (private_malu_cmd),
      .malu_done_i      (malu_done_i),
      .blind_valid_o    (private_blind_valid),
      .blind_ready_i    (blind_ready_i),
      .blind_req_o      (private_blind_req),
      .blind_done_i     (blind_done_i),
      .ladder_start_o   (ladder_start),
      .ladder_enable_o  (ladder_enable),
      .ladder_cfg_o     (ladder_cfg),
      .ladder_done_i    (ladder_done),
      .state_o          (private_state),
      .state_n_o        (private_state_n)
  );

  pri_mexp_ladder u_ladder (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (ladder_start),
      .enable_i         (ladder_enable),
      .cfg_i            (ladder_cfg),
      .done_o           (ladder_done),
      .halt_i           (halt_i),
      .idle_o           (ladder_idle),
      .mont_cmd_valid_o (ladder_mont_valid),
      .mont_cmd_claim_o (ladder_mont_claim),
      .mont_cmd_ready_i (mont_cmd_ready_i),
      .mont_cmd_o       (ladder_mont_cmd),
      .mont_done_i      (mont_done_i),
      .mont_place_busy_i(mont_place_busy_i),
      .mont_seq_i       (seq_q),
      .read_valid_o     (ladder_read_valid),
      .read_claim_o     (ladder_read_claim),
      .read_ready_i     (blind_ready_i),
      .read_req_o       (ladder_read_req),
      .read_done_i      (blind_done_i),
      .state_o          (ladder_state),
      .state_n_o        (ladder_state_n)
  );

  // Issuers take turns, so their commands merge by valid. The fields are
  // selected by the issuers' valids before halt, so that halt reaches only
  // the valid bits. Every product gets the next number of the owner's
  // sequence, which the ladder keeps to name it.
  always_comb begin
    mont_cmd_valid_o = pub_mont_valid || private_mont_valid || ladder_mont_valid;
    mont_cmd_o       = pub_mont_cmd;
    if (private_mont_claim) mont_cmd_o = private_mont_cmd;
    if (ladder_mont_claim) mont_cmd_o = ladder_mont_cmd;
    mont_cmd_o.seq   = seq_q;

    malu_cmd_valid_o = pub_malu_valid || private_malu_valid;
    malu_cmd_o       = private_malu_claim ? private_malu_cmd : pub_malu_cmd;

    blind_valid_o    = private_blind_valid || ladder_read_valid;
    blind_req_o      = ladder_read_claim ? ladder_read_req : private_blind_req;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (start_i || halt_i) begin
      seq_q <= '0;
    end else if (mont_cmd_valid_o && mont_cmd_ready_i && (mont_cmd_o.op inside {MC_MUL, MC_PAIR})) begin
      seq_q <= seq_q + chain_seq_t'(1);
    end
  end

  assign done_o = private_done.valid ? private_done : public_done;
  assign idle_o = public_idle && private_idle && ladder_idle;

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  // Each sequencer's copy leaves as a pair of its own
  always_comb begin
    state_chk_o.value          = public_state;
    state_chk_o.value_n        = public_state_n;
    priv_state_chk_o.value     = private_state;
    priv_state_chk_o.value_n   = private_state_n;
    ladder_state_chk_o.value   = ladder_state;
    ladder_state_chk_o.value_n = ladder_state_n;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(start_when_idle, start_i |-> idle_o)
  `PRI_ASSERT(job_width_range,
              start_i |-> (job_i.width >= 3'(WidthMin)) && (job_i.width <= 3'(WidthMax)))
  `PRI_ASSERT(one_mont_issuer, $onehot0({pub_mont_valid, private_mont_valid, ladder_mont_valid}))
  `PRI_ASSERT(one_malu_issuer, $onehot0({pub_malu_valid, private_malu_valid}))
  `PRI_ASSERT(one_reader, $onehot0({private_blind_valid, ladder_read_valid}))

  // Done pulses that pri_mexp issued. During a curve job slots 1 to 3 belong
  // to the point sequencer, so only slot 0 is tracked. Slot 0 holds at
  // most a running and a waiting command, and the ALU finishes commands in
  // issue order.
`ifndef PRI_NO_ASSERT
  logic [1:0] slot_zero_count_q;
  logic [2:0] alu_pending_q;
  logic       names_slot_zero;
  logic       mont_take;
  logic       malu_take;

  assign mont_take = mont_cmd_valid_o && mont_cmd_ready_i;
  assign malu_take = malu_cmd_valid_o && malu_cmd_ready_i;
  assign names_slot_zero = ((mont_cmd_o.op == MC_PAIR) || mont_cmd_o.both_halves) ?
      !mont_cmd_o.slot[0] : (mont_cmd_o.slot == 2'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_zero_count_q <= '0;
      alu_pending_q     <= '0;
    end else if (halt_i) begin
      slot_zero_count_q <= '0;
      alu_pending_q     <= '0;
    end else begin
      slot_zero_count_q <= slot_zero_count_q + 2'(mont_take && names_slot_zero) -
          2'(mont_done_i[0]);
      alu_pending_q <= alu_pending_q + 3'(malu_take) - 3'(malu_done_i.valid);
    end
  end

  `PRI_ASSERT(slot_zero_done_issued, mont_done_i[0] |-> (slot_zero_count_q != '0))
  `PRI_ASSERT(alu_done_issued, malu_done_i.valid |-> (alu_pending_q != '0))
  `PRI_ASSERT(alu_pending_fits, malu_take |-> (alu_pending_q != '1))
`endif

endmodule
