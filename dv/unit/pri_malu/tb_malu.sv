// =============================================================================
// tb_malu.sv : flat-port wrapper of pri_malu for the C++ testbench
// =============================================================================

module tb_malu
  import pri_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        cmd_valid_i,
    output logic                                        cmd_ready_o,
    input  logic [                 3:0]                 cmd_op_i,
    input  logic                                        cmd_context_i,
    input  logic [      WordCountW-1:0]                 cmd_words_i,
    input  logic [      OpmemAddrW-1:0]                 cmd_src_a_i,
    input  logic [      OpmemAddrW-1:0]                 cmd_src_b_i,
    input  logic [      OpmemAddrW-1:0]                 cmd_src_c_i,
    input  logic [      OpmemAddrW-1:0]                 cmd_dest_i,
    input  logic                                        cmd_select_i,
    input  logic [                 5:0]                 cmd_imm_index_i,
    input  logic [           WordW-1:0]                 cmd_imm_value_i,
    input  logic                                        cmd_owner_i,
    input  logic [                 3:0]                 cmd_seq_i,
    input  logic [                 2:0]                 cmd_chain_i,
    input  logic [                 2:0]                 cmd_pick_i,
    input  logic [                47:0]                 cmd_cand_i,
    output logic                                        done_valid_o,
    output logic                                        done_owner_o,
    output logic                                        read_pending_o,
    output logic                                        done_zero_o,
    output logic                                        done_odd_o,
    output logic                                        done_less_o,
    output logic                                        done_equal_o,
    input  logic                                        halt_i,
    output logic                                        idle_o,
    output logic [        NumBanks-1:0]                 req_valid_o,
    output logic [        NumBanks-1:0]                 req_write_o,
    output logic [        NumBanks-1:0][OpmemAddrW-1:0] req_addr_o,
    output logic [        NumBanks-1:0][     WordW-1:0] req_wdata_o,
    output logic [        NumBanks-1:0]                 req_wparity_o,
    input  logic [        NumBanks-1:0]                 gnt_i,
    input  logic [        NumBanks-1:0]                 rvalid_i,
    input  logic [        NumBanks-1:0][     WordW-1:0] rdata_i,
    output logic                                        state_ok_o,
    // Array side of the chain, element k of slot k, source j or word b
    input  logic [                 3:0]                 mont_last_i,
    input  logic [                 3:0]                 mont_stored_valid_i,
    input  logic [                31:0]                 mont_stored_tag_i,
    input  logic [                 3:0]                 mont_running_valid_i,
    input  logic [                31:0]                 mont_running_tag_i,
    input  logic [                 3:0]                 mont_waiting_valid_i,
    input  logic [                31:0]                 mont_waiting_tag_i,
    output logic [                 2:0]                 mont_read_valid_o,
    output logic [                 5:0]                 mont_read_store_o,
    output logic [                11:0]                 mont_read_row_o,
    input  logic [3*NumBanks*WordW-1:0]                 mont_row_data_i,
    input  logic [      3*NumBanks-1:0]                 mont_row_parity_i,
    input  logic                                        store_read_valid_i,
    input  logic [                 1:0]                 store_read_store_i,
    input  logic [                 3:0]                 store_read_row_i,
    output logic [  NumBanks*WordW-1:0]                 store_row_data_o,
    output logic [        NumBanks-1:0]                 store_row_parity_o,
    output logic                                        chain_last_o,
    output logic [                 7:0]                 chain_last_tag_o,
    output logic [                 3:0]                 chain_stored_valid_o,
    output logic [                31:0]                 chain_stored_tag_o,
    output logic                                        chain_running_valid_o,
    output logic [                 7:0]                 chain_running_tag_o,
    output logic                                        chain_waiting_valid_o,
    output logic [                 7:0]                 chain_waiting_tag_o,
    input  logic                                        clear_i,
    input  logic                                        job_start_i,
    output logic                                        fault_valid_o,
    output logic [                 7:0]                 fault_status_o
);

  malu_cmd_t                cmd;
  malu_done_t               done;
  owner_e                   done_owner;
  opmem_port_req_t          opmem_req;
  opmem_port_rsp_t          opmem_rsp;
  state_chk_t               state_chk;
  mont_chain_status_t       mont_chain;
  chain_read_t        [2:0] mont_read;
  chain_row_t         [2:0] mont_row;
  chain_read_t              store_read;
  chain_row_t               store_row;
  malu_chain_status_t       chain;
  fault_t                   fault;

  always_comb begin
    cmd                 = '0;
    cmd.op              = malu_op_e'(cmd_op_i);
    cmd.mod_context     = cmd_context_i;
    cmd.words           = cmd_words_i;
    cmd.src_a.addr      = cmd_src_a_i;
    cmd.src_b.addr      = cmd_src_b_i;
    cmd.src_c.addr      = cmd_src_c_i;
    cmd.dest            = cmd_dest_i;
    cmd.select          = cmd_select_i;
    cmd.imm_index       = cmd_imm_index_i;
    cmd.imm_value       = cmd_imm_value_i;
    cmd.owner           = owner_e'(cmd_owner_i);
    cmd.seq             = cmd_seq_i;
    cmd.src_a.chain     = cmd_chain_i[0];
    cmd.src_b.chain     = cmd_chain_i[1];
    cmd.src_c.chain     = cmd_chain_i[2];
    cmd.src_a.pick      = cmd_pick_i[0];
    cmd.src_b.pick      = cmd_pick_i[1];
    cmd.src_c.pick      = cmd_pick_i[2];
    cmd.src_a.candidate = {chain_tag_t'(cmd_cand_i[15:8]), chain_tag_t'(cmd_cand_i[7:0])};
    cmd.src_b.candidate = {chain_tag_t'(cmd_cand_i[31:24]), chain_tag_t'(cmd_cand_i[23:16])};
    cmd.src_c.candidate = {chain_tag_t'(cmd_cand_i[47:40]), chain_tag_t'(cmd_cand_i[39:32])};
  end

  // Chain ports
  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      mont_chain.last[k]          = mont_last_i[k];
      mont_chain.stored[k].valid  = mont_stored_valid_i[k];
      mont_chain.stored[k].tag    = chain_tag_t'(mont_stored_tag_i[8*k+:8]);
      mont_chain.running[k].valid = mont_running_valid_i[k];
      mont_chain.running[k].tag   = chain_tag_t'(mont_running_tag_i[8*k+:8]);
      mont_chain.waiting[k].valid = mont_waiting_valid_i[k];
      mont_chain.waiting[k].tag   = chain_tag_t'(mont_waiting_tag_i[8*k+:8]);
      chain_stored_valid_o[k]     = chain.stored[k].valid;
      chain_stored_tag_o[8*k+:8]  = chain.stored[k].tag;
    end
    for (int unsigned j = 0; j < 3; j++) begin
      mont_read_valid_o[j]      = mont_read[j].valid;
      mont_read_store_o[2*j+:2] = mont_read[j].store;
      mont_read_row_o[4*j+:4]   = mont_read[j].row;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        mont_row[j][b].data   = mont_row_data_i[(j*NumBanks+b)*WordW+:WordW];
        mont_row[j][b].parity = mont_row_parity_i[j*NumBanks+b];
      end
    end
    store_read = '{valid: store_read_valid_i, store: store_read_store_i, row: store_read_row_i};
    for (int unsigned b = 0; b < NumBanks; b++) begin
      store_row_data_o[b*WordW+:WordW] = store_row[b].data;
      store_row_parity_o[b]            = store_row[b].parity;
    end
  end

  assign chain_last_o          = chain.last;
  assign chain_last_tag_o      = chain.last_tag;
  assign chain_running_valid_o = chain.running.valid;
  assign chain_running_tag_o   = chain.running.tag;
  assign chain_waiting_valid_o = chain.waiting.valid;
  assign chain_waiting_tag_o   = chain.waiting.tag;
  assign fault_valid_o         = fault.valid;
  assign fault_status_o        = fault.status;
  assign done_owner_o          = done_owner;

  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      req_valid_o[lane]            = opmem_req[lane].valid;
      req_write_o[lane]            = opmem_req[lane].write;
      req_addr_o[lane]             = opmem_req[lane].addr;
      req_wdata_o[lane]            = opmem_req[lane].wdata;
      req_wparity_o[lane]          = opmem_req[lane].wparity;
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
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_i         (cmd),
      .done_o        (done),
      .done_owner_o  (done_owner),
      .read_pending_o(read_pending_o),
      .mont_chain_i  (mont_chain),
      .mont_read_o   (mont_read),
      .mont_row_i    (mont_row),
      .store_read_i  (store_read),
      .store_row_o   (store_row),
      .chain_o       (chain),
      .clear_i       (clear_i),
      .job_start_i   (job_start_i),
      .halt_i        (halt_i),
      .idle_o        (idle_o),
      .opmem_req_o   (opmem_req),
      .opmem_gnt_i   (gnt_i),
      .opmem_rsp_i   (opmem_rsp),
      .fault_o       (fault),
      .state_chk_o   (state_chk)
  );

endmodule
