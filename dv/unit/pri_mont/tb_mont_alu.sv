// =============================================================================
// tb_mont_alu.sv : pri_mont joined to pri_malu for the C++ harness
// =============================================================================

module tb_mont_alu
  import pri_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cmd_valid_i,
    output logic                           cmd_ready_o,
    input  logic [                    1:0] cmd_op_i,
    input  logic                           cmd_owner_i,
    input  logic [                    1:0] cmd_slot_i,
    input  logic [                    1:0] cmd_mod_id_i,
    input  logic                           cmd_both_halves_i,
    input  logic [         WordCountW-1:0] cmd_words_i,
    input  logic [                    3:0] cmd_seq_i,
    input  logic [                    2:0] cmd_forward_i,
    input  logic [                    2:0] cmd_half_i,
    input  logic [                    2:0] cmd_chain_i,
    input  logic [                    2:0] cmd_pick_i,
    input  logic [                   47:0] cmd_candidate_i,
    input  logic [       3*OpmemAddrW-1:0] cmd_src_i,
    input  logic [       2*OpmemAddrW-1:0] cmd_dest_i,
    output logic [                    3:0] place_busy_o,
    output logic [                    3:0] slot_busy_o,
    output logic [                    3:0] read_pending_o,
    output logic [                    3:0] done_o,
    output logic [                    3:0] last_o,
    output logic [                    3:0] stored_valid_o,
    output logic [                   31:0] stored_tag_o,
    output logic [                    3:0] running_valid_o,
    output logic [                   31:0] running_tag_o,
    output logic [                    3:0] waiting_valid_o,
    output logic [                   31:0] waiting_tag_o,
    output logic                           malu_read_valid_o,
    output logic [                    1:0] malu_read_store_o,
    output logic [                    3:0] malu_read_row_o,
    output logic                           clear_o,
    input  logic                           alu_cmd_valid_i,
    input  logic                           alu_job_start_i,
    output logic                           alu_cmd_ready_o,
    input  logic [                    3:0] alu_cmd_op_i,
    input  logic                           alu_cmd_owner_i,
    input  logic                           alu_cmd_context_i,
    input  logic [         WordCountW-1:0] alu_cmd_words_i,
    input  logic [                    3:0] alu_cmd_seq_i,
    input  logic [                    2:0] alu_cmd_chain_i,
    input  logic [                    2:0] alu_cmd_pick_i,
    input  logic [                   47:0] alu_cmd_candidate_i,
    input  logic [       3*OpmemAddrW-1:0] alu_cmd_src_i,
    input  logic [         OpmemAddrW-1:0] alu_cmd_dest_i,
    input  logic                           alu_cmd_select_i,
    input  logic [                    5:0] alu_cmd_imm_index_i,
    input  logic [              WordW-1:0] alu_cmd_imm_value_i,
    output logic                           alu_done_valid_o,
    output logic                           alu_done_zero_o,
    output logic                           alu_done_odd_o,
    output logic                           alu_done_less_o,
    output logic                           alu_done_equal_o,
    output logic                           alu_idle_o,
    output logic [           NumBanks-1:0] alu_req_valid_o,
    output logic [           NumBanks-1:0] alu_req_write_o,
    output logic [           NumBanks-1:0] alu_req_wparity_o,
    output logic [NumBanks*OpmemAddrW-1:0] alu_req_addr_o,
    output logic [     NumBanks*WordW-1:0] alu_req_wdata_o,
    input  logic [           NumBanks-1:0] alu_gnt_i,
    input  logic [           NumBanks-1:0] alu_rsp_valid_i,
    input  logic [     NumBanks*WordW-1:0] alu_rsp_rdata_i,
    output logic                           alu_last_o,
    output logic [                    7:0] alu_last_tag_o,
    output logic [                    3:0] alu_stored_valid_o,
    output logic [                   31:0] alu_stored_tag_o,
    output logic                           alu_running_valid_o,
    output logic [                    7:0] alu_running_tag_o,
    output logic                           alu_waiting_valid_o,
    output logic [                    7:0] alu_waiting_tag_o,
    output logic [                    2:0] alu_read_valid_o,
    output logic                           alu_fault_valid_o,
    output logic [                    7:0] alu_fault_status_o,
    output logic                           alu_state_ok_o,
    input  logic [                    3:0] owner_map_i,
    input  logic                           halt_i,
    output logic                           idle_o,
    output logic [           NumBanks-1:0] req_valid_o,
    output logic [           NumBanks-1:0] req_write_o,
    output logic [           NumBanks-1:0] req_wparity_o,
    output logic [NumBanks*OpmemAddrW-1:0] req_addr_o,
    output logic [     NumBanks*WordW-1:0] req_wdata_o,
    input  logic [           NumBanks-1:0] gnt_i,
    input  logic [           NumBanks-1:0] rsp_valid_i,
    input  logic [     NumBanks*WordW-1:0] rsp_rdata_i,
    output logic                           fault_valid_o,
    output logic [                    7:0] fault_status_o,
    output logic [          StateChkW-1:0] state_value_o,
    output logic [          StateChkW-1:0] state_value_n_o,
    output logic [          StateChkW-1:0] front_state_value_o,
    output logic [          StateChkW-1:0] front_state_value_n_o
);

  mont_cmd_t                   cmd;
  owner_e             [   3:0] owner_map;
  opmem_port_req_t             req;
  opmem_port_rsp_t             rsp;
  fault_t                      fault;
  state_chk_t                  state_chk;
  state_chk_t                  front_state_chk;
  mont_chain_status_t          chain;
  malu_chain_status_t          malu_chain;
  chain_read_t                 malu_read;
  chain_row_t                  malu_row;
  chain_read_t        [   2:0] alu_read;
  chain_row_t         [   2:0] alu_row;
  malu_cmd_t                   alu_cmd;
  malu_done_t                  alu_done;
  opmem_port_req_t             alu_req;
  opmem_port_rsp_t             alu_rsp;
  fault_t                      alu_fault;
  state_chk_t                  alu_state_chk;

  // Command fields
  always_comb begin
    cmd             = '0;
    cmd.op          = mont_op_e'(cmd_op_i);
    cmd.owner       = owner_e'(cmd_owner_i);
    cmd.slot        = cmd_slot_i;
    cmd.mod_id      = cmd_mod_id_i;
    cmd.both_halves = cmd_both_halves_i;
    cmd.words       = cmd_words_i;
    cmd.seq         = cmd_seq_i;
    cmd.src_a       = source(0);
    cmd.src_b       = source(1);
    cmd.src_c       = source(2);
    cmd.dest_a      = cmd_dest_i[0+:OpmemAddrW];
    cmd.dest_b      = cmd_dest_i[OpmemAddrW+:OpmemAddrW];
    for (int unsigned k = 0; k < 4; k++) owner_map[k] = owner_e'(owner_map_i[k]);
  end

  function automatic mont_src_t source(int unsigned j);
    mont_src_t src;
    src.chain        = cmd_chain_i[j];
    src.pick         = cmd_pick_i[j];
    src.candidate[0] = chain_tag_t'(cmd_candidate_i[16*j+:8]);
    src.candidate[1] = chain_tag_t'(cmd_candidate_i[16*j+8+:8]);
    src.forward      = cmd_forward_i[j];
    src.half         = cmd_half_i[j];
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

  // Array status, and the ALU's seen by the harness
  always_comb begin
    last_o = chain.last;
    for (int unsigned k = 0; k < 4; k++) begin
      stored_valid_o[k]        = chain.stored[k].valid;
      stored_tag_o[8*k+:8]     = chain.stored[k].tag;
      running_valid_o[k]       = chain.running[k].valid;
      running_tag_o[8*k+:8]    = chain.running[k].tag;
      waiting_valid_o[k]       = chain.waiting[k].valid;
      waiting_tag_o[8*k+:8]    = chain.waiting[k].tag;
      alu_stored_valid_o[k]    = malu_chain.stored[k].valid;
      alu_stored_tag_o[8*k+:8] = malu_chain.stored[k].tag;
    end
    alu_last_o          = malu_chain.last;
    alu_last_tag_o      = malu_chain.last_tag;
    alu_running_valid_o = malu_chain.running.valid;
    alu_running_tag_o   = malu_chain.running.tag;
    alu_waiting_valid_o = malu_chain.waiting.valid;
    alu_waiting_tag_o   = malu_chain.waiting.tag;
    malu_read_valid_o   = malu_read.valid;
    malu_read_store_o   = malu_read.store;
    malu_read_row_o     = malu_read.row;
    for (int unsigned j = 0; j < 3; j++) alu_read_valid_o[j] = alu_read[j].valid;
  end

  // ALU command and operand-memory port
  always_comb begin
    alu_cmd             = '0;
    alu_cmd.op          = malu_op_e'(alu_cmd_op_i);
    alu_cmd.owner       = owner_e'(alu_cmd_owner_i);
    alu_cmd.mod_context = alu_cmd_context_i;
    alu_cmd.words       = alu_cmd_words_i;
    alu_cmd.seq         = alu_cmd_seq_i;
    alu_cmd.src_a       = alu_source(0);
    alu_cmd.src_b       = alu_source(1);
    alu_cmd.src_c       = alu_source(2);
    alu_cmd.dest        = alu_cmd_dest_i;
    alu_cmd.select      = alu_cmd_select_i;
    alu_cmd.imm_index   = alu_cmd_imm_index_i;
    alu_cmd.imm_value   = alu_cmd_imm_value_i;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      alu_req_valid_o[b]                       = alu_req[b].valid;
      alu_req_write_o[b]                       = alu_req[b].write;
      alu_req_wparity_o[b]                     = alu_req[b].wparity;
      alu_req_addr_o[b*OpmemAddrW+:OpmemAddrW] = alu_req[b].addr;
      alu_req_wdata_o[b*WordW+:WordW]          = alu_req[b].wdata;
      alu_rsp[b].rvalid                        = alu_rsp_valid_i[b];
      alu_rsp[b].rdata                         = alu_rsp_rdata_i[b*WordW+:WordW];
      alu_rsp[b].parity_error                  = 1'b0;
      alu_rsp[b].secret                        = 1'b0;
    end
  end

  function automatic mont_src_t alu_source(int unsigned j);
    mont_src_t src;
    src              = '0;
    src.chain        = alu_cmd_chain_i[j];
    src.pick         = alu_cmd_pick_i[j];
    src.candidate[0] = chain_tag_t'(alu_cmd_candidate_i[16*j+:8]);
    src.candidate[1] = chain_tag_t'(alu_cmd_candidate_i[16*j+8+:8]);
    src.addr         = alu_cmd_src_i[j*OpmemAddrW+:OpmemAddrW];
    return src;
  endfunction

  assign alu_done_valid_o   = alu_done.valid;
  assign alu_done_zero_o    = alu_done.zero;
  assign alu_done_odd_o     = alu_done.odd;
  assign alu_done_less_o    = alu_done.less;
  assign alu_done_equal_o   = alu_done.equal;
  assign alu_fault_valid_o  = alu_fault.valid;
  assign alu_fault_status_o = alu_fault.status;
  assign alu_state_ok_o     = (alu_state_chk.value == ~alu_state_chk.value_n);

  pri_mont u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_i         (cmd),
      .place_busy_o  (place_busy_o),
      .slot_busy_o   (slot_busy_o),
      .read_pending_o(read_pending_o),
      .done_o        (done_o),
      .chain_o       (chain),
      .malu_chain_i  (malu_chain),
      .malu_read_o   (malu_read),
      .malu_row_i    (malu_row),
      .alu_read_i    (alu_read),
      .alu_row_o     (alu_row),
      .clear_o       (clear_o),
      .owner_map_i   (owner_map),
      .halt_i        (halt_i),
      .idle_o        (idle_o),
      .opmem_req_o   (req),
      .opmem_gnt_i   (gnt_i),
      .opmem_rsp_i   (rsp),
      .fault_o       (fault),
      .state_chk_o   (state_chk),
      .front_state_chk_o(front_state_chk)
  );

  pri_malu u_alu (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (alu_cmd_valid_i),
      .cmd_ready_o   (alu_cmd_ready_o),
      .cmd_i         (alu_cmd),
      .done_o        (alu_done),
      .done_owner_o  (),
      .read_pending_o(),
      .halt_i        (halt_i),
      .clear_i       (clear_o),
      .job_start_i   (alu_job_start_i),
      .idle_o        (alu_idle_o),
      .opmem_req_o   (alu_req),
      .opmem_gnt_i   (alu_gnt_i),
      .opmem_rsp_i   (alu_rsp),
      .mont_chain_i  (chain),
      .chain_o       (malu_chain),
      .mont_read_o   (alu_read),
      .mont_row_i    (alu_row),
      .store_read_i  (malu_read),
      .store_row_o   (malu_row),
      .fault_o       (alu_fault),
      .state_chk_o   (alu_state_chk)
  );

  assign fault_valid_o   = fault.valid;
  assign fault_status_o  = fault.status;
  assign state_value_o   = state_chk.value;
  assign state_value_n_o = state_chk.value_n;
  assign front_state_value_o   = front_state_chk.value;
  assign front_state_value_n_o = front_state_chk.value_n;

  // The front end's own state copy
  FrontStateCopy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   front_state_chk.value == ~front_state_chk.value_n)
  else $error("front-end state copy mismatch");

endmodule
