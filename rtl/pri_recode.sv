// =============================================================================
// pri_recode.sv : entropy pool, window fill and exponent scanner
// =============================================================================

`include "pri_assert.svh"

module pri_recode
  import pri_pkg::*;
  import pri_recode_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic engine_ready_i,

    // Entropy port
    input  logic                  ent_valid_i,
    output logic                  ent_ready_o,
    input  logic [     WordW-1:0] ent_data_i,
    input  logic                  ent_health_fail_i,
    output logic [PoolLevelW-1:0] pool_level_o,

    // Random-word fill, load side
    input  logic            fill_valid_i,
    output logic            fill_ready_o,
    input  fill_req_t       fill_i,
    output unit_done_t      fill_done_o,
    input  logic            fill_cancel_i,
    output opmem_port_req_t fill_opmem_req_o,
    input  opmem_port_gnt_t fill_opmem_gnt_i,
    input  opmem_port_rsp_t fill_opmem_rsp_i,

    // Exponent scan, compute side
    input  logic            scan_valid_i,
    output logic            scan_ready_o,
    input  scan_req_t       scan_req_i,
    output logic            token_valid_o,
    input  logic            token_ready_i,
    output scan_token_t     token_o,
    output opmem_port_req_t scan_opmem_req_o,
    input  opmem_port_gnt_t scan_opmem_gnt_i,
    input  opmem_port_rsp_t scan_opmem_rsp_i,

    // Blinding and exponent reads, compute side, sharing the scan port
    input  logic        blind_valid_i,
    output logic        blind_ready_o,
    input  blind_req_t  blind_req_i,
    output blind_done_t blind_done_o,

    input  logic       halt_i,
    output logic       idle_o,
    output state_chk_t state_chk_o
);

  localparam int unsigned StateW = FillStateW + ScanStateW + BlindStateW;

  // ===========================================================================
  // Pool
  // ===========================================================================

  logic  head_valid;
  word_t head_data;
  logic  head_fail;
  logic  pop;

  pri_recode_pool u_pool (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .engine_ready_i   (engine_ready_i),
      .ent_valid_i      (ent_valid_i),
      .ent_ready_o      (ent_ready_o),
      .ent_data_i       (ent_data_i),
      .ent_health_fail_i(ent_health_fail_i),
      .level_o          (pool_level_o),
      .head_valid_o     (head_valid),
      .head_data_o      (head_data),
      .head_fail_o      (head_fail),
      .pop_i            (pop)
  );

  // ===========================================================================
  // Fill
  // ===========================================================================

  logic [FillStateW-1:0] fill_state_q;
  logic [FillStateW-1:0] fill_state_d;

  pri_recode_fill u_fill (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fill_valid_i (fill_valid_i),
      .fill_ready_o (fill_ready_o),
      .fill_i       (fill_i),
      .fill_done_o  (fill_done_o),
      .fill_cancel_i(fill_cancel_i),
      .head_valid_i (head_valid),
      .head_data_i  (head_data),
      .head_fail_i  (head_fail),
      .pop_o        (pop),
      .opmem_req_o  (fill_opmem_req_o),
      .opmem_gnt_i  (fill_opmem_gnt_i),
      .state_q_o    (fill_state_q),
      .state_d_o    (fill_state_d)
  );

  // Fill writes only, so its read responses carry nothing
  /* verilator lint_off UNUSEDSIGNAL */
  opmem_port_rsp_t fill_rsp_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign fill_rsp_unused = fill_opmem_rsp_i;

  // ===========================================================================
  // Scanner
  // ===========================================================================

  logic            [ScanStateW-1:0] scan_state_q;
  logic            [ScanStateW-1:0] scan_state_d;

  opmem_port_req_t                  scan_req;
  logic            [  NumBanks-1:0] scan_claim;
  logic                             scan_idle;

  pri_recode_scan u_scan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .scan_valid_i (scan_valid_i),
      .scan_ready_o (scan_ready_o),
      .scan_req_i   (scan_req_i),
      .token_valid_o(token_valid_o),
      .token_ready_i(token_ready_i),
      .token_o      (token_o),
      .opmem_req_o  (scan_req),
      .opmem_claim_o(scan_claim),
      .opmem_gnt_i  (scan_opmem_gnt_i),
      .opmem_rsp_i  (scan_opmem_rsp_i),
      .halt_i       (halt_i),
      .idle_o       (scan_idle),
      .state_q_o    (scan_state_q),
      .state_d_o    (scan_state_d)
  );

  // ===========================================================================
  // Blinding
  // ===========================================================================

  logic            [BlindStateW-1:0] blind_state_q;
  logic            [BlindStateW-1:0] blind_state_d;
  opmem_port_req_t                   blind_req;
  logic                              blind_idle;

  pri_recode_blind u_blind (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .blind_valid_i(blind_valid_i),
      .blind_ready_o(blind_ready_o),
      .blind_req_i  (blind_req_i),
      .blind_done_o (blind_done_o),
      .opmem_req_o  (blind_req),
      .opmem_gnt_i  (scan_opmem_gnt_i),
      .opmem_rsp_i  (scan_opmem_rsp_i),
      .halt_i       (halt_i),
      .idle_o       (blind_idle),
      .state_q_o    (blind_state_q),
      .state_d_o    (blind_state_d)
  );

  // The sequencer runs the scanner and the blinding one at a time, so their
  // requests merge onto one port. The fields follow the scanner's claim of a
  // bank, taken before halt, so that halt reaches only the valid bits.
  always_comb begin
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      scan_opmem_req_o[bank]       = scan_claim[bank] ? scan_req[bank] : blind_req[bank];
      scan_opmem_req_o[bank].valid = scan_req[bank].valid || blind_req[bank].valid;
    end
  end

  assign idle_o = scan_idle && blind_idle;

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  // The copy is written from the same next-state values as the state
  // registers, inverted, and must survive synthesis as a separate register.
  (* keep *) logic [StateW-1:0] state_copy_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_copy_n_q <= '1;
    end else begin
      state_copy_n_q <= ~{blind_state_d, scan_state_d, fill_state_d};
    end
  end

  // Unused high bits read 0 in the value and 1 in the copy
  assign state_chk_o.value   = StateChkW'({blind_state_q, scan_state_q, fill_state_q});
  assign state_chk_o.value_n = ~StateChkW'(~state_copy_n_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(state_copy_matches, state_chk_o.value == ~state_chk_o.value_n)
  `PRI_ASSERT_KNOWN(ent_ready_known, ent_ready_o)
  `PRI_ASSERT_KNOWN(fill_done_known, fill_done_o.valid)
  `PRI_ASSERT_KNOWN(token_valid_known, token_valid_o)
  `PRI_ASSERT_KNOWN(token_known, token_valid_o ? token_o : '0)
  `PRI_ASSERT_KNOWN(idle_known, idle_o)
  `PRI_ASSERT(
      scan_blind_exclusive,
      !(|{scan_req[0].valid, scan_req[1].valid, scan_req[2].valid, scan_req[3].valid} && |{blind_req[0].valid, blind_req[1].valid, blind_req[2].valid, blind_req[3].valid}))
  // The merged fields follow the claim even in a halted cycle, when the
  // scanner's valid is low, so the blinding unit must not request then
  `PRI_ASSERT(
      claim_blind_exclusive,
      !(|scan_claim && |{blind_req[0].valid, blind_req[1].valid, blind_req[2].valid, blind_req[3].valid}))
  `PRI_ASSERT(ent_ready_low_in_reset, !engine_ready_i |=> !ent_ready_o)

endmodule
