// =============================================================================
// tb_malu_chain.sv : flat-port wrapper of pri_malu on the chain
// =============================================================================

module tb_malu_chain
  import pri_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cmd_valid_i,
    output logic                           cmd_ready_o,
    input  logic [                    3:0] cmd_op_i,
    input  logic                           cmd_owner_i,
    input  logic                           cmd_context_i,
    input  logic [         WordCountW-1:0] cmd_words_i,
    input  logic [                    3:0] cmd_seq_i,
    input  logic [                    2:0] cmd_chain_i,
    input  logic [                    2:0] cmd_pick_i,
    input  logic [                   47:0] cmd_candidate_i,
    input  logic [       3*OpmemAddrW-1:0] cmd_src_i,
    input  logic [         OpmemAddrW-1:0] cmd_dest_i,
    input  logic                           cmd_select_i,
    input  logic [                    5:0] cmd_imm_index_i,
    input  logic [              WordW-1:0] cmd_imm_value_i,
    output logic                           done_valid_o,
    output logic                           done_zero_o,
    output logic                           done_odd_o,
    output logic                           done_less_o,
    output logic                           done_equal_o,
    output logic                           done_owner_o,
    output logic                           read_pending_o,
    input  logic                           halt_i,
    input  logic                           clear_i,
    input  logic                           job_start_i,
    output logic                           idle_o,
    output logic [           NumBanks-1:0] req_valid_o,
    output logic [           NumBanks-1:0] req_write_o,
    output logic [           NumBanks-1:0] req_wparity_o,
    output logic [NumBanks*OpmemAddrW-1:0] req_addr_o,
    output logic [     NumBanks*WordW-1:0] req_wdata_o,
    input  logic [           NumBanks-1:0] gnt_i,
    input  logic [           NumBanks-1:0] rsp_valid_i,
    input  logic [     NumBanks*WordW-1:0] rsp_rdata_i,
    input  logic [                    3:0] mont_last_i,
    input  logic [                    3:0] mont_stored_valid_i,
    input  logic [                   31:0] mont_stored_tag_i,
    input  logic [                    3:0] mont_running_valid_i,
    input  logic [                   31:0] mont_running_tag_i,
    input  logic [                    3:0] mont_waiting_valid_i,
    input  logic [                   31:0] mont_waiting_tag_i,
    output logic                           last_o,
    output logic [                    7:0] last_tag_o,
    output logic [                    3:0] stored_valid_o,
    output logic [                   31:0] stored_tag_o,
    output logic                           running_valid_o,
    output logic [                    7:0] running_tag_o,
    output logic                           waiting_valid_o,
    output logic [                    7:0] waiting_tag_o,
    output logic [                    2:0] alu_read_valid_o,
    output logic [                    5:0] alu_read_store_o,
    output logic [                   11:0] alu_read_row_o,
    input  logic [   3*NumBanks*WordW-1:0] alu_row_data_i,
    input  logic [         3*NumBanks-1:0] alu_row_parity_i,
    input  logic                           malu_read_valid_i,
    input  logic [                    1:0] malu_read_store_i,
    input  logic [                    3:0] malu_read_row_i,
    output logic [     NumBanks*WordW-1:0] malu_row_data_o,
    output logic [           NumBanks-1:0] malu_row_parity_o,
    output logic                           fault_valid_o,
    output logic [                    7:0] fault_status_o,
    output logic                           state_ok_o
);

  malu_cmd_t                   cmd;
  malu_done_t                  done;
  owner_e                      done_owner;
  opmem_port_req_t             req;
  opmem_port_rsp_t             rsp;
  state_chk_t                  state_chk;
  fault_t                      fault;
  mont_chain_status_t          mont_chain;
  malu_chain_status_t          chain;
  chain_read_t        [   2:0] alu_read;
  chain_row_t         [   2:0] alu_row;
  chain_read_t                 malu_read;
  chain_row_t                  malu_row;

  // Command fields
  always_comb begin
    cmd             = '0;
    cmd.op          = malu_op_e'(cmd_op_i);
    cmd.owner       = owner_e'(cmd_owner_i);
    cmd.mod_context = cmd_context_i;
    cmd.words       = cmd_words_i;
    cmd.seq         = cmd_seq_i;
    cmd.src_a       = source(0);
    cmd.src_b       = source(1);
    cmd.src_c       = source(2);
    cmd.dest        = cmd_dest_i;
    cmd.select      = cmd_select_i;
    cmd.imm_index   = cmd_imm_index_i;
    cmd.imm_value   = cmd_imm_value_i;
  end

  function automatic mont_src_t source(int unsigned j);
    mont_src_t src;
    src              = '0;
    src.chain        = cmd_chain_i[j];
    src.pick         = cmd_pick_i[j];
    src.candidate[0] = chain_tag_t'(cmd_candidate_i[16*j+:8]);
    src.candidate[1] = chain_tag_t'(cmd_candidate_i[16*j+8+:8]);
    src.addr         = cmd_src_i[j*OpmemAddrW+:OpmemAddrW];
    return src;
  endfunction

  // Operand-memory port
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      req_valid_o[b]                       = req[b].valid;
      req_write_o[b]                       = req[b].write;
      req_wparity_o[b]                     = req[b].wparity;
      req_addr_o[b*OpmemAddrW+:OpmemAddrW] = req[b].addr;
      req_wdata_o[b*WordW+:WordW]          = req[b].wdata;
      rsp[b].rvalid                        = rsp_valid_i[b];
      rsp[b].rdata                         = rsp_rdata_i[b*WordW+:WordW];
      rsp[b].parity_error                  = 1'b0;
      rsp[b].secret                        = 1'b0;
    end
  end

  // Chain status of both units and the rows they exchange
  always_comb begin
    mont_chain.last = mont_last_i;
    for (int unsigned k = 0; k < 4; k++) begin
      mont_chain.stored[k].valid  = mont_stored_valid_i[k];
      mont_chain.stored[k].tag    = chain_tag_t'(mont_stored_tag_i[8*k+:8]);
      mont_chain.running[k].valid = mont_running_valid_i[k];
      mont_chain.running[k].tag   = chain_tag_t'(mont_running_tag_i[8*k+:8]);
      mont_chain.waiting[k].valid = mont_waiting_valid_i[k];
      mont_chain.waiting[k].tag   = chain_tag_t'(mont_waiting_tag_i[8*k+:8]);
      stored_valid_o[k]           = chain.stored[k].valid;
      stored_tag_o[8*k+:8]        = chain.stored[k].tag;
    end
    last_o          = chain.last;
    last_tag_o      = chain.last_tag;
    running_valid_o = chain.running.valid;
    running_tag_o   = chain.running.tag;
    waiting_valid_o = chain.waiting.valid;
    waiting_tag_o   = chain.waiting.tag;
    for (int unsigned j = 0; j < 3; j++) begin
      alu_read_valid_o[j]     = alu_read[j].valid;
      alu_read_store_o[2*j+:2] = alu_read[j].store;
      alu_read_row_o[4*j+:4]  = alu_read[j].row;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        alu_row[j][b].data   = alu_row_data_i[(j*NumBanks+b)*WordW+:WordW];
        alu_row[j][b].parity = alu_row_parity_i[j*NumBanks+b];
      end
    end
    malu_read.valid = malu_read_valid_i;
    malu_read.store = malu_read_store_i;
    malu_read.row   = malu_read_row_i;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      malu_row_data_o[b*WordW+:WordW] = malu_row[b].data;
      malu_row_parity_o[b]            = malu_row[b].parity;
    end
  end

  assign done_valid_o   = done.valid;
  assign done_zero_o    = done.zero;
  assign done_odd_o     = done.odd;
  assign done_less_o    = done.less;
  assign done_equal_o   = done.equal;
  assign done_owner_o   = done_owner;
  assign fault_valid_o  = fault.valid;
  assign fault_status_o = fault.status;
  assign state_ok_o     = (state_chk.value == ~state_chk.value_n);

  pri_malu u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_i         (cmd),
      .done_o        (done),
      .done_owner_o  (done_owner),
      .read_pending_o(read_pending_o),
      .halt_i        (halt_i),
      .clear_i       (clear_i),
      .job_start_i   (job_start_i),
      .idle_o        (idle_o),
      .opmem_req_o   (req),
      .opmem_gnt_i   (gnt_i),
      .opmem_rsp_i   (rsp),
      .mont_chain_i  (mont_chain),
      .chain_o       (chain),
      .mont_read_o   (alu_read),
      .mont_row_i    (alu_row),
      .store_read_i  (malu_read),
      .store_row_o   (malu_row),
      .fault_o       (fault),
      .state_chk_o   (state_chk)
  );

endmodule
