// =============================================================================
// tb_malu.sv : flat-port wrapper of pri_malu for the C++ testbench
// =============================================================================

module tb_malu
  import pri_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  cmd_valid_i,
    output logic                                  cmd_ready_o,
    input  logic [           3:0]                 cmd_op_i,
    input  logic                                  cmd_context_i,
    input  logic [WordCountW-1:0]                 cmd_words_i,
    input  logic [OpmemAddrW-1:0]                 cmd_src_a_i,
    input  logic [OpmemAddrW-1:0]                 cmd_src_b_i,
    input  logic [OpmemAddrW-1:0]                 cmd_src_c_i,
    input  logic [OpmemAddrW-1:0]                 cmd_dest_i,
    input  logic                                  cmd_select_i,
    input  logic [           5:0]                 cmd_imm_index_i,
    input  logic [     WordW-1:0]                 cmd_imm_value_i,
    output logic                                  done_valid_o,
    output logic                                  done_zero_o,
    output logic                                  done_odd_o,
    output logic                                  done_less_o,
    output logic                                  done_equal_o,
    input  logic                                  halt_i,
    output logic                                  idle_o,
    output logic [  NumBanks-1:0]                 req_valid_o,
    output logic [  NumBanks-1:0]                 req_write_o,
    output logic [  NumBanks-1:0][OpmemAddrW-1:0] req_addr_o,
    output logic [  NumBanks-1:0][     WordW-1:0] req_wdata_o,
    input  logic [  NumBanks-1:0]                 gnt_i,
    input  logic [  NumBanks-1:0]                 rvalid_i,
    input  logic [  NumBanks-1:0][     WordW-1:0] rdata_i,
    output logic                                  state_ok_o
);

  malu_cmd_t       cmd;
  malu_done_t      done;
  opmem_port_req_t opmem_req;
  opmem_port_rsp_t opmem_rsp;
  state_chk_t      state_chk;

  always_comb begin
    cmd             = '0;
    cmd.op          = malu_op_e'(cmd_op_i);
    cmd.mod_context = cmd_context_i;
    cmd.words       = cmd_words_i;
    cmd.src_a.addr  = cmd_src_a_i;
    cmd.src_b.addr  = cmd_src_b_i;
    cmd.src_c.addr  = cmd_src_c_i;
    cmd.dest        = cmd_dest_i;
    cmd.select      = cmd_select_i;
    cmd.imm_index   = cmd_imm_index_i;
    cmd.imm_value   = cmd_imm_value_i;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      req_valid_o[lane]            = opmem_req[lane].valid;
      req_write_o[lane]            = opmem_req[lane].write;
      req_addr_o[lane]             = opmem_req[lane].addr;
      req_wdata_o[lane]            = opmem_req[lane].wdata;
      opmem_rsp[lane].rvalid       = rvalid_i[lane];
      opmem_rsp[lane].rdata        = rdata_i[lane];
      opmem_rsp[lane].parity_error = 1'b0;
      opmem_rsp[lane].secret       = 1'b0;
    end
  end

  assign done_valid_o = done.valid;
  assign done_zero_o  = done.zero;
  assign done_odd_o   = done.odd;
  assign done_less_o  = done.less;
  assign done_equal_o = done.equal;
  assign state_ok_o   = (state_chk.value == ~state_chk.value_n);

  pri_malu u_malu (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .cmd_i      (cmd),
      .done_o     (done),
      .halt_i     (halt_i),
      .idle_o     (idle_o),
      .opmem_req_o(opmem_req),
      .opmem_gnt_i(gnt_i),
      .opmem_rsp_i(opmem_rsp),
      .state_chk_o(state_chk)
  );

endmodule
