// =============================================================================
// tb_compute.sv : compute cluster around pri_mexp for the C++ testbench
// =============================================================================

module tb_compute
  import pri_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job
    input  logic                  start_i,
    input  logic [           7:0] job_opcode_i,
    input  logic [ SizeBitsW-1:0] job_size_bits_i,
    input  logic [WordCountW-1:0] job_words_i,
    input  logic [           2:0] job_width_i,
    input  logic                  job_window_i,
    input  logic [FieldBitsW-1:0] job_in0_bits_i,
    input  logic [FieldBitsW-1:0] job_in1_bits_i,
    input  logic [FieldBitsW-1:0] job_in2_bits_i,
    input  logic                  compute_active_i,
    input  logic                  halt_i,
    output logic                  done_valid_o,
    output logic [           7:0] done_status_o,
    output logic                  done_range_checked_o,
    output logic                  done_range_ok_o,
    output logic                  done_verify_checked_o,
    output logic                  done_verify_ok_o,
    output logic [           3:0] idle_o,
    output logic                  sweep_done_o,
    output logic                  fault_o,
    output logic                  state_ok_o,

    // Inversion service and a second array issuer on slots 1 to 3
    input  logic            svc_valid_i,
    output logic            svc_ready_o,
    input  svc_req_t        svc_req_i,
    output logic            svc_done_valid_o,
    output logic      [7:0] svc_done_status_o,
    input  logic      [3:0] owner_map_i,
    input  logic            other_cmd_valid_i,
    output logic            other_cmd_ready_o,
    input  mont_cmd_t       other_cmd_i,
    output logic      [3:0] mont_done_o,
    output logic     [15:0] svc_products_o,
    output logic     [15:0] svc_unchained_o,

    // Load-side port of the testbench
    input  logic [NumBanks-1:0]                 dma_valid_i,
    input  logic [NumBanks-1:0]                 dma_write_i,
    input  logic [NumBanks-1:0][OpmemAddrW-1:0] dma_addr_i,
    input  logic [NumBanks-1:0][     WordW-1:0] dma_wdata_i,
    output logic [NumBanks-1:0]                 dma_gnt_o,
    output logic [NumBanks-1:0]                 dma_rvalid_o,
    output logic [NumBanks-1:0][     WordW-1:0] dma_rdata_o
);

  // ===========================================================================
  // Nets
  // ===========================================================================

  logic            [              3:0] mont_place_busy;

  job_t                                job;
  compute_done_t                       done;
  logic                                mont_cmd_valid;
  logic                                mont_cmd_ready;
  mont_cmd_t                           mont_cmd;
  logic            [              3:0] mont_done;
  fault_t                              mont_fault;
  logic                                malu_cmd_valid;
  logic                                malu_cmd_ready;
  malu_cmd_t                           malu_cmd;
  malu_done_t                          malu_done;
  logic                                scan_valid;
  logic                                scan_ready;
  scan_req_t                           scan_req;
  logic                                token_valid;
  logic                                token_ready;
  scan_token_t                         token;
  logic                                blind_valid;
  logic                                blind_ready;
  blind_req_t                          blind_req;
  blind_done_t                         blind_done;
  opmem_port_req_t [NumRequesters-1:0] opmem_req;
  opmem_port_req_t [NumRequesters-1:0] opmem_req_all;
  opmem_port_req_t                     mont_req;
  opmem_port_req_t                     malu_req;
  opmem_port_req_t                     scan_req_port;
  opmem_port_req_t                     fill_req_port;
  opmem_port_gnt_t [NumRequesters-1:0] opmem_gnt;
  opmem_port_rsp_t [NumRequesters-1:0] opmem_rsp;
  opmem_fault_t                        opmem_fault;
  state_chk_t      [              6:0] state_chk;
  logic                                fill_ready;
  unit_done_t                          fill_done;
  logic                                ent_ready;
  logic            [   PoolLevelW-1:0] pool_level;
  logic                                zeroize_done;
  logic                                mexp_cmd_valid;
  logic                                mexp_cmd_ready;
  mont_cmd_t                           mexp_cmd;
  svc_done_t                           svc_done;

  always_comb begin
    job           = '0;
    job.opcode    = opcode_e'(job_opcode_i);
    job.size_bits = job_size_bits_i;
    job.words     = job_words_i;
    job.width     = job_width_i;
    job.window    = job_window_i;
    job.in0_bits  = job_in0_bits_i;
    job.in1_bits  = job_in1_bits_i;
    job.in2_bits  = job_in2_bits_i;
  end

  always_comb begin
    opmem_req          = '0;
    opmem_req[RQ_MONT] = '0;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      opmem_req[RQ_DMA][lane].valid = dma_valid_i[lane];
      opmem_req[RQ_DMA][lane].write = dma_write_i[lane];
      opmem_req[RQ_DMA][lane].addr  = dma_addr_i[lane];
      opmem_req[RQ_DMA][lane].wdata = dma_wdata_i[lane];
      dma_rvalid_o[lane]            = opmem_rsp[RQ_DMA][lane].rvalid;
      dma_rdata_o[lane]             = opmem_rsp[RQ_DMA][lane].rdata;
    end
  end

  assign dma_gnt_o             = opmem_gnt[RQ_DMA];
  assign done_valid_o          = done.valid;
  assign done_status_o         = done.status;
  assign done_range_checked_o  = done.range_checked;
  assign done_range_ok_o       = done.range_ok;
  assign done_verify_checked_o = done.verify_checked;
  assign done_verify_ok_o      = done.verify_ok;
  assign fault_o               = mont_fault.valid || opmem_fault.parity || opmem_fault.window_addr;

  always_comb begin
    state_ok_o = 1'b1;
    for (int unsigned unit = 0; unit < 7; unit++) begin
      if (state_chk[unit].value != ~state_chk[unit].value_n) begin
        state_ok_o = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Units
  // ===========================================================================

  pri_opmem u_opmem (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (opmem_req_all),
      .gnt_o           (opmem_gnt),
      .rsp_o           (opmem_rsp),
      .compute_active_i(compute_active_i),
      .compute_window_i(job_window_i),
      .zeroize_valid_i (1'b0),
      .zeroize_window_i(1'b0),
      .zeroize_done_o  (zeroize_done),
      .sweep_done_o    (sweep_done_o),
      .fault_o         (opmem_fault)
  );

  always_comb begin
    opmem_req_all            = opmem_req;
    opmem_req_all[RQ_MONT]   = mont_req;
    opmem_req_all[RQ_MALU]   = malu_req;
    opmem_req_all[RQ_RECODE] = scan_req_port;
    opmem_req_all[RQ_FILL]   = fill_req_port;
  end

  pri_mexp u_mexp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (start_i),
      .job_i             (job),
      .done_o            (done),
      .halt_i            (halt_i),
      .idle_o            (idle_o[0]),
      .mont_cmd_valid_o  (mexp_cmd_valid),
      .mont_cmd_ready_i  (mexp_cmd_ready),
      .mont_cmd_o        (mexp_cmd),
      .mont_done_i       (mont_done),
      .mont_place_busy_i (mont_place_busy),
      .malu_cmd_valid_o  (malu_cmd_valid),
      .malu_cmd_ready_i  (malu_cmd_ready),
      .malu_cmd_o        (malu_cmd),
      .malu_done_i       (malu_done),
      .scan_valid_o      (scan_valid),
      .scan_ready_i      (scan_ready),
      .scan_req_o        (scan_req),
      .token_valid_i     (token_valid),
      .token_ready_o     (token_ready),
      .token_i           (token),
      .blind_valid_o     (blind_valid),
      .blind_ready_i     (blind_ready),
      .blind_req_o       (blind_req),
      .blind_done_i      (blind_done),
      .svc_valid_i       (svc_valid_i),
      .svc_ready_o       (svc_ready_o),
      .svc_req_i         (svc_req_i),
      .svc_done_o        (svc_done),
      .state_chk_o       (state_chk[0]),
      .priv_state_chk_o  (state_chk[4]),
      .ladder_state_chk_o(state_chk[5])
  );

  pri_mont u_mont (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (mont_cmd_valid),
      .cmd_ready_o      (mont_cmd_ready),
      .cmd_i            (mont_cmd),
      .done_o           (mont_done),
      .place_busy_o     (mont_place_busy),
      .owner_map_i      (owner_map_i),
      .halt_i           (halt_i),
      .idle_o           (idle_o[1]),
      .opmem_req_o      (mont_req),
      .opmem_gnt_i      (opmem_gnt[RQ_MONT]),
      .opmem_rsp_i      (opmem_rsp[RQ_MONT]),
      .fault_o          (mont_fault),
      .state_chk_o      (state_chk[1]),
      .front_state_chk_o(state_chk[6])
  );

  pri_malu u_malu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_valid_i(malu_cmd_valid),
      .cmd_ready_o(malu_cmd_ready),
      .cmd_i      (malu_cmd),
      .done_o     (malu_done),
      .halt_i     (halt_i),
      .idle_o     (idle_o[2]),
      .opmem_req_o(malu_req),
      .opmem_gnt_i(opmem_gnt[RQ_MALU]),
      .opmem_rsp_i(opmem_rsp[RQ_MALU]),
      .state_chk_o(state_chk[2])
  );

  pri_recode u_recode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .engine_ready_i   (sweep_done_o),
      .ent_valid_i      (1'b0),
      .ent_ready_o      (ent_ready),
      .ent_data_i       ('0),
      .ent_health_fail_i(1'b0),
      .pool_level_o     (pool_level),
      .fill_valid_i     (1'b0),
      .fill_ready_o     (fill_ready),
      .fill_i           ('0),
      .fill_done_o      (fill_done),
      .fill_cancel_i    (1'b0),
      .fill_opmem_req_o (fill_req_port),
      .fill_opmem_gnt_i (opmem_gnt[RQ_FILL]),
      .fill_opmem_rsp_i (opmem_rsp[RQ_FILL]),
      .scan_valid_i     (scan_valid),
      .scan_ready_o     (scan_ready),
      .scan_req_i       (scan_req),
      .token_valid_o    (token_valid),
      .token_ready_i    (token_ready),
      .token_o          (token),
      .scan_opmem_req_o (scan_req_port),
      .scan_opmem_gnt_i (opmem_gnt[RQ_RECODE]),
      .scan_opmem_rsp_i (opmem_rsp[RQ_RECODE]),
      .blind_valid_i    (blind_valid),
      .blind_ready_o    (blind_ready),
      .blind_req_i      (blind_req),
      .blind_done_o     (blind_done),
      .halt_i           (halt_i),
      .idle_o           (idle_o[3]),
      .state_chk_o      (state_chk[3])
  );

  // Array command merge of the top level, pri_mexp as issuer 0 and the
  // second issuer as issuer 1. Every job of this testbench belongs to
  // pri_mexp, so the grant goes to issuer 0 at its start.
  pri_cmd_arb #(
      .Width($bits(mont_cmd_t))
  ) u_mont_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      ({other_cmd_valid_i, mexp_cmd_valid}),
      .ready_o      ({other_cmd_ready_o, mexp_cmd_ready}),
      .cmd_i        ({other_cmd_i, mexp_cmd}),
      .flush_i      (halt_i),
      .start_i      (start_i),
      .start_grant_i(1'b0),
      .valid_o      (mont_cmd_valid),
      .ready_i      (mont_cmd_ready),
      .cmd_o        (mont_cmd),
      /* verilator lint_off PINCONNECTEMPTY */
      .owner_o      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign mont_done_o       = mont_done;

  assign svc_done_valid_o  = svc_done.valid;
  assign svc_done_status_o = svc_done.status;

  // Products of pri_mexp since the last service request, and those of them
  // with no chained source
  logic mexp_product;

  assign mexp_product = mexp_cmd_valid && mexp_cmd_ready && (mexp_cmd.op == MC_MUL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      svc_products_o  <= '0;
      svc_unchained_o <= '0;
    end else if (svc_valid_i && svc_ready_o) begin
      svc_products_o  <= '0;
      svc_unchained_o <= '0;
    end else if (mexp_product) begin
      svc_products_o  <= svc_products_o + 16'd1;
      svc_unchained_o <= svc_unchained_o + 16'(!mexp_cmd.src_a.chain && !mexp_cmd.src_b.chain);
    end
  end

  // ===========================================================================
  // Command trace, with +trace
  // ===========================================================================

  logic trace;
  initial trace = $test$plusargs("trace");

  always_ff @(posedge clk_i) begin
    if (trace && rst_ni) begin
      if (mont_cmd_valid && mont_cmd_ready) begin
        $display("%t mont op %0d slot %0d id %0d words %0d a %h b %h c %h dest %h %h seq %0d chain %b%b%b",
                 $time, mont_cmd.op, mont_cmd.slot, mont_cmd.mod_id, mont_cmd.words,
                 mont_cmd.src_a.addr, mont_cmd.src_b.addr, mont_cmd.src_c.addr, mont_cmd.dest_a,
                 mont_cmd.dest_b, mont_cmd.seq, mont_cmd.src_a.chain, mont_cmd.src_b.chain,
                 mont_cmd.src_c.chain);
      end
      if (malu_cmd_valid && malu_cmd_ready) begin
        $display("%t malu op %0d words %0d a %h b %h c %h dest %h imm %0d:%h", $time, malu_cmd.op,
                 malu_cmd.words, malu_cmd.src_a, malu_cmd.src_b, malu_cmd.src_c, malu_cmd.dest,
                 malu_cmd.imm_index, malu_cmd.imm_value);
      end
      if (malu_done.valid) begin
        $display("%t malu done zero %b odd %b less %b equal %b", $time, malu_done.zero,
                 malu_done.odd, malu_done.less, malu_done.equal);
      end
      if (blind_valid && blind_ready) begin
        $display("%t blind op %0d words %0d exp %h mod %h rand %h dest %h", $time, blind_req.op,
                 blind_req.words, blind_req.exponent, blind_req.modulus, blind_req.random,
                 blind_req.dest);
      end
      if (blind_done.valid) $display("%t blind done %h", $time, blind_done.data);
      if (mont_done != '0) $display("%t mont done %b", $time, mont_done);
    end
  end

  // First lane issue of each product, with +trace
  for (genvar h = 0; h < 2; h++) begin : g_issue_trace
    for (genvar c = 0; c < 2; c++) begin : g_context
      logic first_issue;
      assign first_issue = u_mont.g_half[h].u_half.g_context[c].u_seq.a_grant &&
          u_mont.g_half[h].u_half.g_context[c].u_seq.block_q == '0 &&
          u_mont.g_half[h].u_half.g_context[c].u_seq.cycle_q == '0;

      always_ff @(posedge clk_i) begin
        if (trace && rst_ni && first_issue) begin
          $display("%t mont issue half %0d context %0d", $time, h, c);
        end
      end
    end
  end

  // ===========================================================================
  // Stages of RSA_CRT, with +stages
  // ===========================================================================

  // Program counters where each stage of the RSA_CRT program begins, in the
  // order of the stage names below
  localparam int NumStages = 9;
  localparam int StageStart[NumStages] = '{0, 15, 22, 30, 60, 62, 66, 80, 85};
  localparam string StageName[NumStages] = '{
      "checks",
      "r2_n",
      "y",
      "entries",
      "loads",
      "ladder",
      "garner",
      "verify",
      "range_end"
  };

  logic stages;
  int   stage_cycles[NumStages];
  int   stage_now;
  initial stages = $test$plusargs("stages");

  always_comb begin
    stage_now = 0;
    for (int k = 0; k < NumStages; k++) begin
      if (int'(u_mexp.u_priv.pc_q) >= StageStart[k]) stage_now = k;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int k = 0; k < NumStages; k++) stage_cycles[k] <= 0;
    end else if (!u_mexp.u_priv.idle_o) begin
      stage_cycles[stage_now] <= stage_cycles[stage_now] + 1;
    end
    if (stages && rst_ni && u_mexp.u_priv.done_o.valid && !u_mexp.u_priv.is_dh_q) begin
      $write("STAGES RSA_CRT-%0d", u_mexp.u_priv.size_bits_q);
      for (int k = 0; k < NumStages; k++) $write(" %s %0d", StageName[k], stage_cycles[k]);
      $write("\n");
    end
  end

  // Unused outputs of the load side
  logic unused_outputs;
  assign unused_outputs = ^{fill_ready, fill_done, ent_ready, pool_level, zeroize_done};

endmodule
