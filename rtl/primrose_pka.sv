// =============================================================================
// primrose_pka.sv : Primrose-PKA top level
// =============================================================================

module primrose_pka
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite register port
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [AxilAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [AxilDataW-1:0] s_axil_wdata,
    input  logic [          3:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [AxilAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [AxilDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // AXI4 manager
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [AxiAddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [  AxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [AxiAddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,

    // Key-load port
    input  logic               key_valid_i,
    output logic               key_ready_o,
    input  logic [  WordW-1:0] key_data_i,
    input  logic [SlotIdW-1:0] key_slot_i,
    input  logic               key_last_i,

    // Entropy port
    input  logic             ent_valid_i,
    output logic             ent_ready_o,
    input  logic [WordW-1:0] ent_data_i,
    input  logic             ent_health_fail_i,

    // Interrupts
    output logic [NumRings-1:0] irq_ring_o,
    output logic                irq_error_o
);

  // ===========================================================================
  // Port structs
  // ===========================================================================

  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  axi_req_t  axi_req;
  axi_rsp_t  axi_rsp;

  assign axil_req.aw_valid = s_axil_awvalid;
  assign axil_req.aw_addr  = s_axil_awaddr;
  assign axil_req.w_valid  = s_axil_wvalid;
  assign axil_req.w_data   = s_axil_wdata;
  assign axil_req.w_strb   = s_axil_wstrb;
  assign axil_req.b_ready  = s_axil_bready;
  assign axil_req.ar_valid = s_axil_arvalid;
  assign axil_req.ar_addr  = s_axil_araddr;
  assign axil_req.r_ready  = s_axil_rready;

  assign s_axil_awready    = axil_rsp.aw_ready;
  assign s_axil_wready     = axil_rsp.w_ready;
  assign s_axil_bvalid     = axil_rsp.b_valid;
  assign s_axil_bresp      = axil_rsp.b_resp;
  assign s_axil_arready    = axil_rsp.ar_ready;
  assign s_axil_rvalid     = axil_rsp.r_valid;
  assign s_axil_rdata      = axil_rsp.r_data;
  assign s_axil_rresp      = axil_rsp.r_resp;

  assign m_axi_awvalid     = axi_req.aw_valid;
  assign m_axi_awid        = axi_req.aw.id;
  assign m_axi_awaddr      = axi_req.aw.addr;
  assign m_axi_awlen       = axi_req.aw.len;
  assign m_axi_awsize      = axi_req.aw.size;
  assign m_axi_awburst     = axi_req.aw.burst;
  assign m_axi_awcache     = axi_req.aw.cache;
  assign m_axi_awprot      = axi_req.aw.prot;
  assign m_axi_wvalid      = axi_req.w_valid;
  assign m_axi_wdata       = axi_req.w_data;
  assign m_axi_wstrb       = axi_req.w_strb;
  assign m_axi_wlast       = axi_req.w_last;
  assign m_axi_bready      = axi_req.b_ready;
  assign m_axi_arvalid     = axi_req.ar_valid;
  assign m_axi_arid        = axi_req.ar.id;
  assign m_axi_araddr      = axi_req.ar.addr;
  assign m_axi_arlen       = axi_req.ar.len;
  assign m_axi_arsize      = axi_req.ar.size;
  assign m_axi_arburst     = axi_req.ar.burst;
  assign m_axi_arcache     = axi_req.ar.cache;
  assign m_axi_arprot      = axi_req.ar.prot;
  assign m_axi_rready      = axi_req.r_ready;

  assign axi_rsp.aw_ready  = m_axi_awready;
  assign axi_rsp.w_ready   = m_axi_wready;
  assign axi_rsp.b_valid   = m_axi_bvalid;
  assign axi_rsp.b_id      = m_axi_bid;
  assign axi_rsp.b_resp    = m_axi_bresp;
  assign axi_rsp.ar_ready  = m_axi_arready;
  assign axi_rsp.r_valid   = m_axi_rvalid;
  assign axi_rsp.r_id      = m_axi_rid;
  assign axi_rsp.r_data    = m_axi_rdata;
  assign axi_rsp.r_resp    = m_axi_rresp;
  assign axi_rsp.r_last    = m_axi_rlast;

  // ===========================================================================
  // Internal nets
  // ===========================================================================

  // Halt copies, one for each consumer
  localparam int unsigned NumHalt = 8;

  typedef enum logic [2:0] {
    HC_TOP      = 3'd0,
    HC_MEXP     = 3'd1,
    HC_ECC      = 3'd2,
    HC_MONT_ARB = 3'd3,
    HC_MALU_ARB = 3'd4,
    HC_MONT     = 3'd5,
    HC_MALU     = 3'd6,
    HC_RECODE   = 3'd7
  } halt_copy_e;

  // Registers and rings
  ring_cfg_t          [     NumRings-1:0] ring_cfg;
  ring_ctrl_t         [     NumRings-1:0] ring_ctrl;
  ring_status_t       [     NumRings-1:0] ring_status;
  logic               [     NumRings-1:0] ring_event;
  err_event_t                             err_event;
  global_cfg_t                            global_cfg;
  logic               [     NumSlots-1:0] slot_clear;
  slot_info_t         [     NumSlots-1:0] slot_info;
  logic                                   key_load_error;
  logic                                   engine_ready;
  logic                                   opmem_sweep_done;
  logic                                   key_sweep_done;
  logic                                   guard_alarm;

  // DMA
  logic                                   dma_cmd_valid;
  logic                                   dma_cmd_ready;
  dma_cmd_t                               dma_cmd;
  dma_rsp_t                               dma_rsp;
  desc_beat_t                             desc_beat;
  logic               [              1:0] dma_cancel;
  logic               [              1:0] dma_busy;

  // Key transfer
  logic                                   key_xfer_valid;
  logic                                   key_xfer_ready;
  key_xfer_req_t                          key_xfer;
  unit_done_t                             key_xfer_done;
  logic                                   key_xfer_cancel;

  // Random-word fill
  logic                                   fill_valid;
  logic                                   fill_ready;
  fill_req_t                              fill;
  unit_done_t                             fill_done;
  logic                                   fill_cancel;
  logic               [   PoolLevelW-1:0] pool_level;

  // Curve constants
  logic                                   const_valid;
  logic                                   const_ready;
  const_req_t                             const_req;
  unit_done_t                             const_done;
  logic                                   const_cancel;

  // Compute control
  logic                                   compute_start;
  job_t                                   compute_job;
  logic                                   compute_active;
  logic                                   compute_window;
  fault_t                                 compute_abort;
  compute_done_t                          seq_done;
  compute_done_t                          mexp_done;
  compute_done_t                          ecc_done;
  compute_done_t                          compute_done;
  logic               [      NumHalt-1:0] halt_copy;
  logic                                   halt;
  logic                                   mexp_idle;
  logic                                   ecc_idle;
  logic                                   blind_valid;
  logic                                   blind_ready;
  blind_req_t                             blind_req;
  blind_done_t                            blind_done;
  logic               [              1:0] blind_issue_valid;
  logic               [              1:0] blind_issue_ready;
  blind_req_t         [              1:0] blind_issue;
  blind_done_t        [              1:0] blind_issue_done;
  logic                                   mont_idle;
  logic                                   malu_idle;
  logic                                   recode_idle;
  owner_e             [              3:0] owner_map;

  // Window zeroize
  logic                                   zeroize_valid;
  logic                                   zeroize_window;
  logic                                   zeroize_done;

  // Array and ALU commands, indexed by issuer (0 pri_mexp, 1 pri_ecc)
  logic               [              1:0] mont_issue_valid;
  logic               [              1:0] mont_issue_ready;
  mont_cmd_t          [              1:0] mont_issue;
  logic               [              1:0] malu_issue_valid;
  logic               [              1:0] malu_issue_ready;
  malu_cmd_t          [              1:0] malu_issue;
  malu_done_t         [              1:0] malu_issue_done;
  logic                                   mont_cmd_valid;
  logic                                   mont_cmd_ready;
  mont_cmd_t                              mont_cmd;
  logic               [              3:0] mont_slot_busy;
  logic               [              3:0] mont_place_busy;
  logic               [              3:0] mont_read_pending;
  logic               [              3:0] mont_done;
  fault_t                                 mont_fault;
  logic                                   malu_cmd_valid;
  logic                                   malu_cmd_ready;
  malu_cmd_t                              malu_arb_cmd;
  malu_cmd_t                              malu_cmd;
  logic                                   malu_owner;
  malu_done_t                             malu_done;
  owner_e                                 malu_done_owner;
  fault_t                                 malu_fault;
  fault_t                                 compute_fault;

  // Chain ports between the array and the ALU
  mont_chain_status_t                     mont_chain;
  malu_chain_status_t                     malu_chain;
  chain_read_t        [              2:0] malu_mont_read;
  chain_row_t         [              2:0] malu_mont_row;
  chain_read_t                            malu_store_read;
  chain_row_t                             malu_store_row;
  logic                                   mont_clear;

  // Exponent scan, indexed by issuer
  logic               [              1:0] scan_issue_valid;
  logic               [              1:0] scan_issue_ready;
  scan_req_t          [              1:0] scan_issue;
  logic               [              1:0] token_issue_valid;
  logic               [              1:0] token_issue_ready;
  logic                                   scan_valid;
  logic                                   scan_ready;
  scan_req_t                              scan_req;
  logic                                   token_valid;
  logic                                   token_ready;
  scan_token_t                            token;

  // Operand memory ports
  opmem_port_req_t    [NumRequesters-1:0] opmem_req;
  opmem_port_gnt_t    [NumRequesters-1:0] opmem_gnt;
  opmem_port_rsp_t    [NumRequesters-1:0] opmem_rsp;
  opmem_fault_t                           opmem_fault;

  // Guard
  state_chk_t         [  NumStateChk-1:0] state_chk;

  assign engine_ready = opmem_sweep_done && key_sweep_done;

  // ===========================================================================
  // Host side
  // ===========================================================================

  pri_csr u_csr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axil_req_i      (axil_req),
      .axil_rsp_o      (axil_rsp),
      .ring_cfg_o      (ring_cfg),
      .ring_ctrl_o     (ring_ctrl),
      .ring_status_i   (ring_status),
      .ring_event_i    (ring_event),
      .err_event_i     (err_event),
      .global_cfg_o    (global_cfg),
      .slot_clear_o    (slot_clear),
      .slot_info_i     (slot_info),
      .key_load_error_i(key_load_error),
      .guard_alarm_i   (guard_alarm),
      .engine_ready_i  (engine_ready),
      .irq_ring_o      (irq_ring_o),
      .irq_error_o     (irq_error_o)
  );

  pri_ring u_ring (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_cfg_i       (ring_cfg),
      .ring_ctrl_i      (ring_ctrl),
      .ring_status_o    (ring_status),
      .ring_event_o     (ring_event),
      .err_event_o      (err_event),
      .global_cfg_i     (global_cfg),
      .engine_ready_i   (engine_ready),
      .slot_info_i      (slot_info),
      .dma_cmd_valid_o  (dma_cmd_valid),
      .dma_cmd_ready_i  (dma_cmd_ready),
      .dma_cmd_o        (dma_cmd),
      .dma_rsp_i        (dma_rsp),
      .desc_beat_i      (desc_beat),
      .dma_cancel_o     (dma_cancel),
      .dma_busy_i       (dma_busy),
      .key_xfer_valid_o (key_xfer_valid),
      .key_xfer_ready_i (key_xfer_ready),
      .key_xfer_o       (key_xfer),
      .key_xfer_done_i  (key_xfer_done),
      .key_xfer_cancel_o(key_xfer_cancel),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready),
      .fill_o           (fill),
      .fill_done_i      (fill_done),
      .fill_cancel_o    (fill_cancel),
      .pool_level_i     (pool_level),
      .const_valid_o    (const_valid),
      .const_ready_i    (const_ready),
      .const_o          (const_req),
      .const_done_i     (const_done),
      .const_cancel_o   (const_cancel),
      .compute_start_o  (compute_start),
      .compute_job_o    (compute_job),
      .compute_active_o (compute_active),
      .compute_window_o (compute_window),
      .compute_abort_o  (compute_abort),
      .compute_done_i   (compute_done),
      .zeroize_valid_o  (zeroize_valid),
      .zeroize_window_o (zeroize_window),
      .zeroize_done_i   (zeroize_done),
      .state_chk_o      (state_chk[SC_RING])
  );

  pri_dma u_dma (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_valid_i(dma_cmd_valid),
      .cmd_ready_o(dma_cmd_ready),
      .cmd_i      (dma_cmd),
      .rsp_o      (dma_rsp),
      .desc_beat_o(desc_beat),
      .cancel_i   (dma_cancel),
      .busy_o     (dma_busy),
      .opmem_req_o(opmem_req[RQ_DMA]),
      .opmem_gnt_i(opmem_gnt[RQ_DMA]),
      .opmem_rsp_i(opmem_rsp[RQ_DMA]),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp),
      .state_chk_o(state_chk[SC_DMA])
  );

  pri_key u_key (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .key_valid_i  (key_valid_i),
      .key_ready_o  (key_ready_o),
      .key_data_i   (key_data_i),
      .key_slot_i   (key_slot_i),
      .key_last_i   (key_last_i),
      .slot_clear_i (slot_clear),
      .slot_info_o  (slot_info),
      .load_error_o (key_load_error),
      .xfer_valid_i (key_xfer_valid),
      .xfer_ready_o (key_xfer_ready),
      .xfer_i       (key_xfer),
      .xfer_done_o  (key_xfer_done),
      .xfer_cancel_i(key_xfer_cancel),
      .opmem_req_o  (opmem_req[RQ_KEY]),
      .opmem_gnt_i  (opmem_gnt[RQ_KEY]),
      .opmem_rsp_i  (opmem_rsp[RQ_KEY]),
      .sweep_done_o (key_sweep_done),
      .state_chk_o  (state_chk[SC_KEY])
  );

  pri_opmem u_opmem (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (opmem_req),
      .gnt_o           (opmem_gnt),
      .rsp_o           (opmem_rsp),
      .compute_active_i(compute_active),
      .compute_window_i(compute_window),
      .zeroize_valid_i (zeroize_valid),
      .zeroize_window_i(zeroize_window),
      .zeroize_done_o  (zeroize_done),
      .sweep_done_o    (opmem_sweep_done),
      .fault_o         (opmem_fault)
  );

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  pri_recode u_recode (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .engine_ready_i   (engine_ready),
      .ent_valid_i      (ent_valid_i),
      .ent_ready_o      (ent_ready_o),
      .ent_data_i       (ent_data_i),
      .ent_health_fail_i(ent_health_fail_i),
      .pool_level_o     (pool_level),
      .fill_valid_i     (fill_valid),
      .fill_ready_o     (fill_ready),
      .fill_i           (fill),
      .fill_done_o      (fill_done),
      .fill_cancel_i    (fill_cancel),
      .fill_opmem_req_o (opmem_req[RQ_FILL]),
      .fill_opmem_gnt_i (opmem_gnt[RQ_FILL]),
      .fill_opmem_rsp_i (opmem_rsp[RQ_FILL]),
      .scan_valid_i     (scan_valid),
      .scan_ready_o     (scan_ready),
      .scan_req_i       (scan_req),
      .token_valid_o    (token_valid),
      .token_ready_i    (token_ready),
      .token_o          (token),
      .scan_opmem_req_o (opmem_req[RQ_RECODE]),
      .scan_opmem_gnt_i (opmem_gnt[RQ_RECODE]),
      .scan_opmem_rsp_i (opmem_rsp[RQ_RECODE]),
      .blind_valid_i    (blind_valid),
      .blind_ready_o    (blind_ready),
      .blind_req_i      (blind_req),
      .blind_done_o     (blind_done),
      .halt_i           (halt_copy[HC_RECODE]),
      .idle_o           (recode_idle),
      .state_chk_o      (state_chk[SC_RECODE])
  );

  // ===========================================================================
  // Sequencer selection
  // ===========================================================================

  // The ring's compute start goes to the sequencer of the opcode, which also
  // owns the job's done. Slot 0 stays with pri_mexp during a curve job for
  // its inversion service, and slots 1 to 3 go to pri_ecc.
  logic             curve_job;
  logic             ecc_job_q;
  owner_e     [3:0] owner_map_q;
  ecc_entry_e       ecc_entry;

  assign curve_job = is_curve_op(compute_job.opcode);

  always_comb begin
    unique case (compute_job.opcode)
      OP_ECDSA_SIGN:   ecc_entry = EP_ECDSA_SIGN;
      OP_ECDSA_VERIFY: ecc_entry = EP_ECDSA_VERIFY;
      OP_ECDH:         ecc_entry = EP_ECDH;
      default:         ecc_entry = EP_X25519;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_job_q   <= 1'b0;
      owner_map_q <= {4{OWN_MEXP}};
    end else if (compute_start) begin
      ecc_job_q   <= curve_job;
      owner_map_q <= curve_job ? {OWN_ECC, OWN_ECC, OWN_ECC, OWN_MEXP} : {4{OWN_MEXP}};
    end
  end

  assign owner_map = owner_map_q;
  assign seq_done  = ecc_job_q ? ecc_done : mexp_done;

  // The inversion service of pri_mexp runs beside pri_ecc's own work. Its
  // done is dropped in a halt, with the service itself.
  logic      svc_valid;
  logic      svc_ready;
  svc_req_t  svc_req;
  svc_done_t svc_done;
  svc_done_t ecc_svc_done;
  logic      svc_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      svc_busy_q <= 1'b0;
    end else if (halt) begin
      svc_busy_q <= 1'b0;
    end else if (svc_valid && svc_ready) begin
      svc_busy_q <= 1'b1;
    end else if (svc_done.valid) begin
      svc_busy_q <= 1'b0;
    end
  end

  always_comb begin
    ecc_svc_done       = svc_done;
    ecc_svc_done.valid = svc_done.valid && !halt;
  end

  // The scan port serves pri_ecc during a curve job unless the service holds
  // it. Tokens go back to the issuer of the scan, which is kept from its
  // handshake.
  logic scan_to_ecc;
  logic scan_owner_q;

  assign scan_to_ecc          = ecc_job_q && !svc_busy_q;
  assign scan_valid           = scan_issue_valid[scan_to_ecc];
  assign scan_req             = scan_issue[scan_to_ecc];
  assign scan_issue_ready[0]  = scan_ready && !scan_to_ecc;
  assign scan_issue_ready[1]  = scan_ready && scan_to_ecc;
  assign token_issue_valid[0] = token_valid && !scan_owner_q;
  assign token_issue_valid[1] = token_valid && scan_owner_q;
  assign token_ready          = token_issue_ready[scan_owner_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_owner_q <= 1'b0;
    end else if (scan_valid && scan_ready) begin
      scan_owner_q <= scan_to_ecc;
    end
  end

  // The blind port serves pri_mexp for RSA_CRT and DH and pri_ecc for the
  // curve opcodes, and its done goes back to the issuer.
  logic blind_to_ecc;
  logic blind_owner_q;

  assign blind_to_ecc         = ecc_job_q;
  assign blind_valid          = blind_issue_valid[blind_to_ecc];
  assign blind_req            = blind_issue[blind_to_ecc];
  assign blind_issue_ready[0] = blind_ready && !blind_to_ecc;
  assign blind_issue_ready[1] = blind_ready && blind_to_ecc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blind_owner_q <= 1'b0;
    end else if (blind_valid && blind_ready) begin
      blind_owner_q <= blind_to_ecc;
    end
  end

  always_comb begin
    blind_issue_done[0]       = blind_done;
    blind_issue_done[1]       = blind_done;
    blind_issue_done[0].valid = blind_done.valid && !blind_owner_q && !halt;
    blind_issue_done[1].valid = blind_done.valid && blind_owner_q && !halt;
  end

  // ===========================================================================
  // Sequencers
  // ===========================================================================

  pri_mexp u_mexp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_i           (compute_start && !curve_job),
      .job_i             (compute_job),
      .done_o            (mexp_done),
      .halt_i            (halt_copy[HC_MEXP]),
      .idle_o            (mexp_idle),
      .mont_cmd_valid_o  (mont_issue_valid[0]),
      .mont_cmd_ready_i  (mont_issue_ready[0]),
      .mont_cmd_o        (mont_issue[0]),
      .mont_done_i       (mont_done),
      .mont_place_busy_i (mont_place_busy),
      .malu_cmd_valid_o  (malu_issue_valid[0]),
      .malu_cmd_ready_i  (malu_issue_ready[0]),
      .malu_cmd_o        (malu_issue[0]),
      .malu_done_i       (malu_issue_done[0]),
      .scan_valid_o      (scan_issue_valid[0]),
      .scan_ready_i      (scan_issue_ready[0]),
      .scan_req_o        (scan_issue[0]),
      .token_valid_i     (token_issue_valid[0]),
      .token_ready_o     (token_issue_ready[0]),
      .token_i           (token),
      .blind_valid_o     (blind_issue_valid[0]),
      .blind_ready_i     (blind_issue_ready[0]),
      .blind_req_o       (blind_issue[0]),
      .blind_done_i      (blind_issue_done[0]),
      .svc_valid_i       (svc_valid),
      .svc_ready_o       (svc_ready),
      .svc_req_i         (svc_req),
      .svc_done_o        (svc_done),
      .state_chk_o       (state_chk[SC_MEXP]),
      .priv_state_chk_o  (state_chk[SC_MEXP_PRIV]),
      .ladder_state_chk_o(state_chk[SC_MEXP_LADDER])
  );

  pri_ecc u_ecc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (compute_start && curve_job),
      .job_i              (compute_job),
      .entry_i            (ecc_entry),
      .done_o             (ecc_done),
      .halt_i             (halt_copy[HC_ECC]),
      .idle_o             (ecc_idle),
      .owner_map_i        (owner_map),
      .mont_cmd_valid_o   (mont_issue_valid[1]),
      .mont_cmd_ready_i   (mont_issue_ready[1]),
      .mont_cmd_o         (mont_issue[1]),
      .mont_done_i        (mont_done),
      .mont_place_busy_i  (mont_place_busy),
      .mont_read_pending_i(mont_read_pending),
      .mont_chain_i       (mont_chain),
      .malu_cmd_valid_o   (malu_issue_valid[1]),
      .malu_cmd_ready_i   (malu_issue_ready[1]),
      .malu_cmd_o         (malu_issue[1]),
      .malu_done_i        (malu_issue_done[1]),
      .scan_valid_o       (scan_issue_valid[1]),
      .scan_ready_i       (scan_issue_ready[1]),
      .scan_req_o         (scan_issue[1]),
      .token_valid_i      (token_issue_valid[1]),
      .token_ready_o      (token_issue_ready[1]),
      .token_i            (token),
      .blind_valid_o      (blind_issue_valid[1]),
      .blind_ready_i      (blind_issue_ready[1]),
      .blind_req_o        (blind_issue[1]),
      .blind_done_i       (blind_issue_done[1]),
      .svc_valid_o        (svc_valid),
      .svc_ready_i        (svc_ready),
      .svc_req_o          (svc_req),
      .svc_done_i         (ecc_svc_done),
      .const_valid_i      (const_valid),
      .const_ready_o      (const_ready),
      .const_req_i        (const_req),
      .const_cancel_i     (const_cancel),
      .const_done_o       (const_done),
      .curve_opmem_req_o  (opmem_req[RQ_CURVE]),
      .curve_opmem_gnt_i  (opmem_gnt[RQ_CURVE]),
      .state_chk_o        (state_chk[SC_ECC]),
      .slots_state_chk_o  (state_chk[SC_ECC_SLOTS]),
      .program_state_chk_o(state_chk[SC_ECC_PROGRAM]),
      .shamir_state_chk_o (state_chk[SC_ECC_SHAMIR]),
      .writer_state_chk_o (state_chk[SC_ECC_WRITER])
  );

  // ===========================================================================
  // Command merge
  // ===========================================================================

  // Each slot's done pulse goes to both sequencers, which know their own
  // slots. ALU done pulses come back in command order, so a queue of issuers
  // routes each one to the sequencer that issued the command.
  pri_cmd_arb #(
      .Width($bits(mont_cmd_t))
  ) u_mont_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (mont_issue_valid),
      .ready_o      (mont_issue_ready),
      .cmd_i        (mont_issue),
      .flush_i      (halt_copy[HC_MONT_ARB]),
      .start_i      (compute_start),
      .start_grant_i(curve_job),
      .valid_o      (mont_cmd_valid),
      .ready_i      (mont_cmd_ready),
      .cmd_o        (mont_cmd),
      /* verilator lint_off PINCONNECTEMPTY */
      // Slot done pulses need no issuer
      .owner_o      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  pri_cmd_arb #(
      .Width($bits(malu_cmd_t))
  ) u_malu_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (malu_issue_valid),
      .ready_o      (malu_issue_ready),
      .cmd_i        (malu_issue),
      .flush_i      (halt_copy[HC_MALU_ARB]),
      .start_i      (compute_start),
      .start_grant_i(curve_job),
      .valid_o      (malu_cmd_valid),
      .ready_i      (malu_cmd_ready),
      .cmd_o        (malu_arb_cmd),
      .owner_o      (malu_owner)
  );

  // The grant names the issuer, so no sequencer can give its ALU results
  // the other one's tags
  always_comb begin
    malu_cmd       = malu_arb_cmd;
    malu_cmd.owner = owner_e'(malu_owner);
  end

  // Each done carries the owner of its command
  always_comb begin
    malu_issue_done[0]       = malu_done;
    malu_issue_done[1]       = malu_done;
    malu_issue_done[0].valid = malu_done.valid && (malu_done_owner == OWN_MEXP) && !halt;
    malu_issue_done[1].valid = malu_done.valid && (malu_done_owner == OWN_ECC) && !halt;
  end

  // ===========================================================================
  // Array and ALU
  // ===========================================================================

  pri_mont u_mont (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (mont_cmd_valid),
      .cmd_ready_o      (mont_cmd_ready),
      .cmd_i            (mont_cmd),
      .slot_busy_o      (mont_slot_busy),
      .place_busy_o     (mont_place_busy),
      .done_o           (mont_done),
      .read_pending_o   (mont_read_pending),
      .chain_o          (mont_chain),
      .malu_chain_i     (malu_chain),
      .malu_read_o      (malu_store_read),
      .malu_row_i       (malu_store_row),
      .alu_read_i       (malu_mont_read),
      .alu_row_o        (malu_mont_row),
      .clear_o          (mont_clear),
      .owner_map_i      (owner_map),
      .halt_i           (halt_copy[HC_MONT]),
      .idle_o           (mont_idle),
      .opmem_req_o      (opmem_req[RQ_MONT]),
      .opmem_gnt_i      (opmem_gnt[RQ_MONT]),
      .opmem_rsp_i      (opmem_rsp[RQ_MONT]),
      .fault_o          (mont_fault),
      .state_chk_o      (state_chk[SC_MONT]),
      .front_state_chk_o(state_chk[SC_MONT_FRONT])
  );

  pri_malu u_malu (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (malu_cmd_valid),
      .cmd_ready_o   (malu_cmd_ready),
      .cmd_i         (malu_cmd),
      .done_o        (malu_done),
      .done_owner_o  (malu_done_owner),
      /* verilator lint_off PINCONNECTEMPTY */
      // No issuer chains ALU sources yet
      .read_pending_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .mont_chain_i  (mont_chain),
      .mont_read_o   (malu_mont_read),
      .mont_row_i    (malu_mont_row),
      .store_read_i  (malu_store_read),
      .store_row_o   (malu_store_row),
      .chain_o       (malu_chain),
      .clear_i       (mont_clear),
      .job_start_i   (compute_start),
      .halt_i        (halt_copy[HC_MALU]),
      .idle_o        (malu_idle),
      .opmem_req_o   (opmem_req[RQ_MALU]),
      .opmem_gnt_i   (opmem_gnt[RQ_MALU]),
      .opmem_rsp_i   (opmem_rsp[RQ_MALU]),
      .fault_o       (malu_fault),
      .state_chk_o   (state_chk[SC_MALU])
  );

  // The ALU's faults fail the job as the array's do
  assign compute_fault = mont_fault.valid ? mont_fault : malu_fault;

  // ===========================================================================
  // Guard
  // ===========================================================================

  pri_guard #(
      .NumUnits(5),
      .NumHalt (NumHalt)
  ) u_guard (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_i           (compute_job),
      .compute_active_i(compute_active),
      .compute_abort_i (compute_abort),
      .seq_done_i      (seq_done),
      .mont_fault_i    (compute_fault),
      .opmem_fault_i   (opmem_fault),
      .state_chk_i     (state_chk),
      .units_idle_i    ({ecc_idle, recode_idle, malu_idle, mont_idle, mexp_idle}),
      .halt_o          (halt_copy),
      .compute_done_o  (compute_done),
      .alarm_o         (guard_alarm)
  );

  // The sequencer glue of the top takes a copy of its own
  assign halt = halt_copy[HC_TOP];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef PRI_NO_ASSERT
  ready_low_in_reset_key :
  assert property (@(posedge clk_i) !rst_ni |-> !key_ready_o)
  else $error("key port ready during reset");
  ready_low_in_reset_ent :
  assert property (@(posedge clk_i) !rst_ni |-> !ent_ready_o)
  else $error("entropy port ready during reset");
  blind_done_to_issuer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   blind_done.valid |-> blind_owner_q == blind_to_ecc)
  else $error("blind done while the port serves another sequencer");
  no_ecc_scan_beside_service :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_issue_valid[1] |-> !svc_busy_q)
  else $error("pri_ecc scans while the inversion service is outstanding");
  service_only_in_curve_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) svc_valid |-> ecc_job_q)
  else $error("service request outside a curve job");
  token_to_scan_issuer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_valid |-> scan_owner_q == scan_to_ecc)
  else $error("scan tokens while the port serves another sequencer");
  mexp_done_in_its_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mexp_done.valid |-> !ecc_job_q)
  else $error("pri_mexp done during a curve job");
  ecc_done_in_its_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_done.valid |-> ecc_job_q)
  else $error("pri_ecc done outside a curve job");
`endif

endmodule
