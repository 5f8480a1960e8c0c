// =============================================================================
// pri_dma_tb.sv : flat-port wrapper of pri_dma for the C++ testbench
// =============================================================================

module pri_dma_tb
  import pri_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                  cmd_valid_i,
    output logic                  cmd_ready_o,
    input  logic [           1:0] cmd_kind_i,
    input  logic                  cmd_window_i,
    input  logic [   RingIdW-1:0] cmd_ring_i,
    input  logic [          63:0] cmd_host_addr_i,
    input  logic [      LenW-1:0] cmd_byte_len_i,
    input  logic [FieldBitsW-1:0] cmd_field_bits_i,
    input  logic [           7:0] cmd_field_words_i,
    input  logic [OpmemAddrW-1:0] cmd_opmem_addr_i,
    input  logic [         127:0] cmd_record_i,

    output logic                 rsp_valid_o,
    output logic [          1:0] rsp_kind_o,
    output logic                 rsp_window_o,
    output logic [  RingIdW-1:0] rsp_ring_o,
    output logic [          7:0] rsp_status_o,
    output logic [FieldBitsW-1:0] rsp_bits_o,

    output logic               desc_valid_o,
    output logic [RingIdW-1:0] desc_ring_o,
    output logic [        1:0] desc_beat_o,
    output logic [      127:0] desc_data_o,

    input  logic [1:0] cancel_i,
    output logic [1:0] busy_o,

    output logic [           NumBanks-1:0] op_valid_o,
    output logic [           NumBanks-1:0] op_write_o,
    output logic [NumBanks*OpmemAddrW-1:0] op_addr_o,
    output logic [     NumBanks*WordW-1:0] op_wdata_o,
    input  logic [           NumBanks-1:0] op_gnt_i,
    input  logic [           NumBanks-1:0] op_rvalid_i,
    input  logic [     NumBanks*WordW-1:0] op_rdata_i,
    input  logic [           NumBanks-1:0] op_parity_i,
    input  logic [           NumBanks-1:0] op_secret_i,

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

    output logic [StateChkW-1:0] chk_value_o,
    output logic [StateChkW-1:0] chk_value_n_o
);

  dma_cmd_t        cmd;
  dma_rsp_t        rsp;
  desc_beat_t      desc;
  opmem_port_req_t opmem_req;
  opmem_port_gnt_t opmem_gnt;
  opmem_port_rsp_t opmem_rsp;
  axi_req_t        axi_req;
  axi_rsp_t        axi_rsp;
  state_chk_t      state_chk;

  // ===========================================================================
  // Commands and responses
  // ===========================================================================

  assign cmd.kind        = dma_kind_e'(cmd_kind_i);
  assign cmd.window      = cmd_window_i;
  assign cmd.ring        = cmd_ring_i;
  assign cmd.host_addr   = cmd_host_addr_i;
  assign cmd.byte_len    = cmd_byte_len_i;
  assign cmd.field_bits  = cmd_field_bits_i;
  assign cmd.field_words = cmd_field_words_i;
  assign cmd.opmem_addr  = cmd_opmem_addr_i;
  assign cmd.record      = cmd_record_i;

  assign rsp_valid_o     = rsp.valid;
  assign rsp_kind_o      = rsp.kind;
  assign rsp_window_o    = rsp.window;
  assign rsp_ring_o      = rsp.ring;
  assign rsp_status_o    = rsp.status;
  assign rsp_bits_o      = rsp.bits;

  assign desc_valid_o    = desc.valid;
  assign desc_ring_o     = desc.ring;
  assign desc_beat_o     = desc.beat;
  assign desc_data_o     = desc.data;

  assign chk_value_o     = state_chk.value;
  assign chk_value_n_o   = state_chk.value_n;

  // ===========================================================================
  // Operand-memory lanes
  // ===========================================================================

  for (genvar lane = 0; lane < NumBanks; lane++) begin : gen_lane
    assign op_valid_o[lane]                       = opmem_req[lane].valid;
    assign op_write_o[lane]                       = opmem_req[lane].write;
    assign op_addr_o[lane*OpmemAddrW+:OpmemAddrW] = opmem_req[lane].addr;
    assign op_wdata_o[lane*WordW+:WordW]          = opmem_req[lane].wdata;
    assign opmem_gnt[lane]                        = op_gnt_i[lane];
    assign opmem_rsp[lane].rvalid                 = op_rvalid_i[lane];
    assign opmem_rsp[lane].rdata                  = op_rdata_i[lane*WordW+:WordW];
    assign opmem_rsp[lane].parity_error           = op_parity_i[lane];
    assign opmem_rsp[lane].secret                 = op_secret_i[lane];
  end

  // ===========================================================================
  // AXI4 manager
  // ===========================================================================

  assign m_axi_awvalid    = axi_req.aw_valid;
  assign m_axi_awid       = axi_req.aw.id;
  assign m_axi_awaddr     = axi_req.aw.addr;
  assign m_axi_awlen      = axi_req.aw.len;
  assign m_axi_awsize     = axi_req.aw.size;
  assign m_axi_awburst    = axi_req.aw.burst;
  assign m_axi_awcache    = axi_req.aw.cache;
  assign m_axi_awprot     = axi_req.aw.prot;
  assign m_axi_wvalid     = axi_req.w_valid;
  assign m_axi_wdata      = axi_req.w_data;
  assign m_axi_wstrb      = axi_req.w_strb;
  assign m_axi_wlast      = axi_req.w_last;
  assign m_axi_bready     = axi_req.b_ready;
  assign m_axi_arvalid    = axi_req.ar_valid;
  assign m_axi_arid       = axi_req.ar.id;
  assign m_axi_araddr     = axi_req.ar.addr;
  assign m_axi_arlen      = axi_req.ar.len;
  assign m_axi_arsize     = axi_req.ar.size;
  assign m_axi_arburst    = axi_req.ar.burst;
  assign m_axi_arcache    = axi_req.ar.cache;
  assign m_axi_arprot     = axi_req.ar.prot;
  assign m_axi_rready     = axi_req.r_ready;

  assign axi_rsp.aw_ready = m_axi_awready;
  assign axi_rsp.w_ready  = m_axi_wready;
  assign axi_rsp.b_valid  = m_axi_bvalid;
  assign axi_rsp.b_id     = m_axi_bid;
  assign axi_rsp.b_resp   = m_axi_bresp;
  assign axi_rsp.ar_ready = m_axi_arready;
  assign axi_rsp.r_valid  = m_axi_rvalid;
  assign axi_rsp.r_id     = m_axi_rid;
  assign axi_rsp.r_data   = m_axi_rdata;
  assign axi_rsp.r_resp   = m_axi_rresp;
  assign axi_rsp.r_last   = m_axi_rlast;

  pri_dma u_dma (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .cmd_i      (cmd),
      .rsp_o      (rsp),
      .desc_beat_o(desc),
      .cancel_i   (cancel_i),
      .busy_o     (busy_o),
      .opmem_req_o(opmem_req),
      .opmem_gnt_i(opmem_gnt),
      .opmem_rsp_i(opmem_rsp),
      .axi_req_o  (axi_req),
      .axi_rsp_i  (axi_rsp),
      .state_chk_o(state_chk)
  );

endmodule
