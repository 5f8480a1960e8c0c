// =============================================================================
// tb_ecc.sv : point sequencer with operand memory, array and ALU
// =============================================================================

module tb_ecc
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job
    input  logic                  start_i,
    input  logic [           2:0] entry_i,
    input  logic [           3:0] job_curve_i,
    input  logic [WordCountW-1:0] job_words_i,
    input  logic                  job_window_i,
    input  logic [           2:0] job_width_i,
    input  logic                  compute_active_i,
    input  logic                  halt_i,
    input  logic [           3:0] owner_map_i,
    output logic                  done_valid_o,
    output logic [           7:0] done_status_o,
    output logic                  done_range_checked_o,
    output logic                  done_range_ok_o,
    output logic                  done_verify_checked_o,
    output logic                  done_verify_ok_o,
    output logic [           2:0] idle_o,
    output logic                  sweep_done_o,
    output logic                  fault_o,
    output logic                  state_ok_o,
    output logic                  mont_issue_o,
    output logic                  malu_issue_o,
    // Schedule of the ladder: accepted slot, launch and last select of each
    // slot, and the cycle in which the engine takes a ladder bit
    output logic [           1:0] mont_issue_slot_o,
    output logic [           3:0] mont_launch_o,
    output logic [           3:0] mont_last_o,
    output logic                  malu_start_o,
    output logic                  ladder_bit_o,
    input  logic                  trace_i,

    // Blind port, answered by the testbench
    output logic                  blind_valid_o,
    input  logic                  blind_ready_i,
    output logic                  blind_op_o,
    output logic                  blind_scalar_o,
    output logic [WordCountW-1:0] blind_words_o,
    output logic [OpmemAddrW-1:0] blind_exponent_o,
    output logic [OpmemAddrW-1:0] blind_modulus_o,
    output logic [OpmemAddrW-1:0] blind_random_o,
    output logic [OpmemAddrW-1:0] blind_constant_o,
    output logic [OpmemAddrW-1:0] blind_dest_o,
    input  logic                  blind_done_valid_i,
    input  logic [     WordW-1:0] blind_done_data_i,

    // Inversion service, answered by the testbench
    output logic                  svc_valid_o,
    input  logic                  svc_ready_i,
    output logic [           1:0] svc_mod_id_o,
    output logic [WordCountW-1:0] svc_words_o,
    output logic [OpmemAddrW-1:0] svc_src_o,
    output logic [OpmemAddrW-1:0] svc_dest_o,
    output logic [OpmemAddrW-1:0] svc_modulus_o,
    output logic [OpmemAddrW-1:0] svc_one_o,
    output logic [OpmemAddrW-1:0] svc_exponent_o,
    output logic [OpmemAddrW-1:0] svc_scratch_o,
    input  logic                  svc_done_valid_i,
    input  logic [           7:0] svc_done_status_i,

    // Curve table: 0 the shipped table, 1 the testbench contents
    input logic        table_select_i,
    input logic [31:0] table_epoch_i,

    // Constant writer
    input  logic                  const_valid_i,
    output logic                  const_ready_o,
    input  logic [           3:0] const_curve_i,
    input  logic [OpmemAddrW-1:0] const_dest_i,
    input  logic                  const_cancel_i,
    output logic                  const_done_valid_o,
    output logic [           7:0] const_done_status_o,

    // Shipped table read port
    input  logic [           3:0]       check_curve_i,
    input  logic [           3:0]       check_const_i,
    input  logic [      RowW-1:0]       check_row_i,
    output logic [  NumBanks-1:0][63:0] check_row_o,
    output logic                        check_known_o,
    output logic                        check_weierstrass_o,
    output logic                        check_a_minus3_o,
    output logic [WordCountW-1:0]       check_words_o,
    output logic [ BitIndexW-1:0]       check_ladder_top_o,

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

  localparam int unsigned ScanBits = pri_recode_pkg::ScanStateW;

  job_t                                job;
  owner_e          [              3:0] owner_map;
  compute_done_t                       done;
  logic                                mont_cmd_valid;
  logic                                mont_cmd_ready;
  mont_cmd_t                           mont_cmd;
  logic            [              3:0] mont_done;
  logic            [              3:0] mont_slot_busy;
  logic            [              3:0] mont_place_busy;
  logic            [              3:0] mont_read_pending;
  mont_chain_status_t                  mont_chain;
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
  logic                                scan_idle;
  logic            [     ScanBits-1:0] scan_state;
  logic            [     ScanBits-1:0] scan_state_d;
  opmem_port_req_t                     scan_opmem_req;
  opmem_port_req_t [NumRequesters-1:0] opmem_req;
  opmem_port_req_t                     mont_req;
  opmem_port_req_t                     malu_req;
  opmem_port_req_t                     curve_req;
  opmem_port_gnt_t [NumRequesters-1:0] opmem_gnt;
  opmem_port_rsp_t [NumRequesters-1:0] opmem_rsp;
  opmem_fault_t                        opmem_fault;
  state_chk_t      [              7:0] state_chk;
  logic                                zeroize_done;
  const_req_t                          const_req;
  unit_done_t                          const_done;
  blind_req_t                          blind_req;
  blind_done_t                         blind_done;
  svc_req_t                            svc_req;
  svc_done_t                           svc_done;

  assign blind_op_o            = blind_req.op;
  assign blind_scalar_o        = blind_req.scalar;
  assign blind_words_o         = blind_req.words;
  assign blind_exponent_o      = blind_req.exponent;
  assign blind_modulus_o       = blind_req.modulus;
  assign blind_random_o        = blind_req.random;
  assign blind_constant_o      = blind_req.constant;
  assign blind_dest_o          = blind_req.dest;
  assign blind_done.valid      = blind_done_valid_i;
  assign blind_done.data       = blind_done_data_i;
  assign svc_mod_id_o          = svc_req.mod_id;
  assign svc_words_o           = svc_req.words;
  assign svc_src_o             = svc_req.src;
  assign svc_dest_o            = svc_req.dest;
  assign svc_modulus_o         = svc_req.modulus;
  assign svc_one_o             = svc_req.one;
  assign svc_exponent_o        = svc_req.exponent;
  assign svc_scratch_o         = svc_req.scratch;
  assign svc_done.valid        = svc_done_valid_i;
  assign svc_done.status       = status_e'(svc_done_status_i);
  assign done_verify_checked_o = done.verify_checked;
  assign done_verify_ok_o      = done.verify_ok;

  always_comb begin
    job        = '0;
    job.curve  = curve_e'(job_curve_i);
    job.words  = job_words_i;
    job.window = job_window_i;
    job.width  = job_width_i;
    job.opcode = OP_ECDH;
    for (int unsigned slot = 0; slot < 4; slot++) begin
      owner_map[slot] = owner_e'(owner_map_i[slot]);
    end
    const_req.curve = curve_e'(const_curve_i);
    const_req.dest  = const_dest_i;
  end

  always_comb begin
    opmem_req            = '0;
    opmem_req[RQ_MONT]   = mont_req;
    opmem_req[RQ_MALU]   = malu_req;
    opmem_req[RQ_CURVE]  = curve_req;
    opmem_req[RQ_RECODE] = scan_opmem_req;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      opmem_req[RQ_DMA][lane].valid = dma_valid_i[lane];
      opmem_req[RQ_DMA][lane].write = dma_write_i[lane];
      opmem_req[RQ_DMA][lane].addr  = dma_addr_i[lane];
      opmem_req[RQ_DMA][lane].wdata = dma_wdata_i[lane];
      dma_rvalid_o[lane]            = opmem_rsp[RQ_DMA][lane].rvalid;
      dma_rdata_o[lane]             = opmem_rsp[RQ_DMA][lane].rdata;
    end
  end

  assign dma_gnt_o            = opmem_gnt[RQ_DMA];
  assign done_valid_o         = done.valid;
  assign done_status_o        = done.status;
  assign done_range_checked_o = done.range_checked;
  assign done_range_ok_o      = done.range_ok;
  assign const_done_valid_o   = const_done.valid;
  assign const_done_status_o  = const_done.status;
  assign fault_o              = mont_fault.valid || opmem_fault.parity || opmem_fault.window_addr;
  assign mont_issue_o         = mont_cmd_valid && mont_cmd_ready;
  assign malu_issue_o         = malu_cmd_valid && malu_cmd_ready;
  assign mont_issue_slot_o    = mont_cmd.slot;
  assign mont_last_o          = mont_chain.last;
  assign ladder_bit_o         = u_engine.take_bit;

  // An ALU command starts its reads in the cycle it is accepted with nothing
  // ahead of it, or from the launch register
  assign malu_start_o         = u_malu.direct || u_malu.launch_q || u_malu.start_now;

  // A product shows as running from the cycle after its launch
  chain_ref_t [3:0] running_q;

  always_ff @(posedge clk_i) begin
    running_q <= mont_chain.running;
  end

  always_comb begin
    for (int unsigned slot = 0; slot < 4; slot++) begin
      mont_launch_o[slot] = mont_chain.running[slot].valid &&
          (!running_q[slot].valid || (running_q[slot].tag != mont_chain.running[slot].tag));
    end
  end

  always_comb begin
    state_ok_o = 1'b1;
    for (int unsigned unit = 0; unit < 8; unit++) begin
      if (state_chk[unit].value != ~state_chk[unit].value_n) begin
        state_ok_o = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Curve tables
  // ===========================================================================

  curve_e                     engine_curve;
  curve_info_t                engine_info;
  curve_e                     writer_curve;
  curve_info_t                writer_info;
  const_e                     writer_const;
  logic        [    RowW-1:0] writer_row;
  word_t       [NumBanks-1:0] writer_data;

  curve_info_t                shipped_info;
  curve_info_t                shipped_row_info;
  word_t       [NumBanks-1:0] shipped_data;
  curve_info_t                bench_info;
  curve_info_t                bench_row_info;
  word_t       [NumBanks-1:0] bench_data;

  pri_ecc_curves u_shipped (
      .info_curve_i(engine_curve),
      .info_o      (shipped_info),
      .row_curve_i (writer_curve),
      .row_info_o  (shipped_row_info),
      .row_const_i (writer_const),
      .row_index_i (writer_row),
      .row_o       (shipped_data)
  );

  tb_ecc_table u_bench (
      .epoch_i     (table_epoch_i),
      .info_curve_i(engine_curve),
      .info_o      (bench_info),
      .row_curve_i (writer_curve),
      .row_info_o  (bench_row_info),
      .row_const_i (writer_const),
      .row_index_i (writer_row),
      .row_o       (bench_data)
  );

  assign engine_info = table_select_i ? bench_info : shipped_info;
  assign writer_info = table_select_i ? bench_row_info : shipped_row_info;
  assign writer_data = table_select_i ? bench_data : shipped_data;

  curve_info_t check_info;
  curve_info_t check_row_info;

  pri_ecc_curves u_check (
      .info_curve_i(curve_e'(check_curve_i)),
      .info_o      (check_info),
      .row_curve_i (curve_e'(check_curve_i)),
      .row_info_o  (check_row_info),
      .row_const_i (const_e'(check_const_i)),
      .row_index_i (check_row_i),
      .row_o       (check_row_o)
  );

  assign check_known_o       = check_info.known;
  assign check_weierstrass_o = check_info.weierstrass;
  assign check_a_minus3_o    = check_info.a_minus3;
  assign check_words_o       = check_info.words;
  assign check_ladder_top_o  = check_info.ladder_top;

  // ===========================================================================
  // Units
  // ===========================================================================

  pri_opmem u_opmem (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (opmem_req),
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

  pri_ecc_engine u_engine (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i),
      .job_i           (job),
      .entry_i         (ecc_entry_e'(entry_i)),
      .done_o          (done),
      .halt_i          (halt_i),
      .idle_o          (idle_o[0]),
      .owner_map_i     (owner_map),
      .mont_cmd_valid_o(mont_cmd_valid),
      .mont_cmd_ready_i(mont_cmd_ready),
      .mont_cmd_o      (mont_cmd),
      .mont_done_i     (mont_done),
      .mont_place_busy_i(mont_place_busy),
      .mont_read_pending_i(mont_read_pending),
      .mont_chain_i    (mont_chain),
      .malu_cmd_valid_o(malu_cmd_valid),
      .malu_cmd_ready_i(malu_cmd_ready),
      .malu_cmd_o      (malu_cmd),
      .malu_done_i     (malu_done),
      .scan_valid_o    (scan_valid),
      .scan_ready_i    (scan_ready),
      .scan_req_o      (scan_req),
      .token_valid_i   (token_valid),
      .token_ready_o   (token_ready),
      .token_i         (token),
      .blind_valid_o   (blind_valid_o),
      .blind_ready_i   (blind_ready_i),
      .blind_req_o     (blind_req),
      .blind_done_i    (blind_done),
      .svc_valid_o     (svc_valid_o),
      .svc_ready_i     (svc_ready_i),
      .svc_req_o       (svc_req),
      .svc_done_i      (svc_done),
      .curve_o         (engine_curve),
      .curve_info_i    (engine_info),
      .state_chk_o     (state_chk[0]),
      .slots_state_chk_o(state_chk[4]),
      .program_state_chk_o(state_chk[5]),
      .shamir_state_chk_o(state_chk[6])
  );

  pri_ecc_writer u_writer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (const_valid_i),
      .req_ready_o  (const_ready_o),
      .req_i        (const_req),
      .cancel_i     (const_cancel_i),
      .done_o       (const_done),
      .table_curve_o(writer_curve),
      .table_info_i (writer_info),
      .table_const_o(writer_const),
      .table_row_o  (writer_row),
      .table_data_i (writer_data),
      .opmem_req_o  (curve_req),
      .opmem_gnt_i  (opmem_gnt[RQ_CURVE]),
      .state_chk_o  (state_chk[7])
  );

  // Signed-digit scan of pri_recode for ECDSA_VERIFY
  pri_recode_scan u_scan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .scan_valid_i (scan_valid),
      .scan_ready_o (scan_ready),
      .scan_req_i   (scan_req),
      .token_valid_o(token_valid),
      .token_ready_i(token_ready),
      .token_o      (token),
      .opmem_req_o  (scan_opmem_req),
      .opmem_gnt_i  (opmem_gnt[RQ_RECODE]),
      .opmem_rsp_i  (opmem_rsp[RQ_RECODE]),
      .halt_i       (halt_i),
      .idle_o       (scan_idle),
      .state_q_o    (scan_state),
      .state_d_o    (scan_state_d)
  );

  pri_mont u_mont (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (mont_cmd_valid),
      .cmd_ready_o      (mont_cmd_ready),
      .cmd_i            (mont_cmd),
      .done_o           (mont_done),
      .place_busy_o     (mont_place_busy),
      .read_pending_o   (mont_read_pending),
      .slot_busy_o      (mont_slot_busy),
      .chain_o          (mont_chain),
      .owner_map_i      (owner_map),
      .halt_i           (halt_i),
      .idle_o           (idle_o[1]),
      .opmem_req_o      (mont_req),
      .opmem_gnt_i      (opmem_gnt[RQ_MONT]),
      .opmem_rsp_i      (opmem_rsp[RQ_MONT]),
      .fault_o          (mont_fault),
      .state_chk_o      (state_chk[1]),
      .front_state_chk_o(state_chk[3])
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

  // Command trace for debugging a failing case
  always_ff @(posedge clk_i) begin
    if (trace_i) begin
      if (malu_cmd_valid && malu_cmd_ready) begin
        $display("trace %0t alu issue op %0d dest %0d a %0d b %0d c %0d", $time, malu_cmd.op,
                 malu_cmd.dest, malu_cmd.src_a, malu_cmd.src_b, malu_cmd.src_c);
      end
      if (malu_done.valid) $display("trace %0t alu done", $time);
      if (mont_cmd_valid && mont_cmd_ready) begin
        $display("trace %0t mul issue slot %0d dest %0d a %0d b %0d", $time, mont_cmd.slot,
                 mont_cmd.dest_a, mont_cmd.src_a.addr, mont_cmd.src_b.addr);
      end
      if (mont_done != '0) $display("trace %0t mul done %b", $time, mont_done);
      for (int unsigned lane = 0; lane < NumBanks; lane++) begin
        if (malu_req[lane].valid && malu_req[lane].write && opmem_gnt[RQ_MALU][lane]) begin
          $display("trace %0t alu write %0d", $time, malu_req[lane].addr);
        end
        if (malu_req[lane].valid && !malu_req[lane].write && opmem_gnt[RQ_MALU][lane]) begin
          $display("trace %0t alu read %0d", $time, malu_req[lane].addr);
        end
      end
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{scan_idle, scan_state, scan_state_d, zeroize_done, check_row_info,
                            svc_req.op, mont_slot_busy};

endmodule
