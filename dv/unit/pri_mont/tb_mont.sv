// =============================================================================
// tb_mont.sv : flat-port wrapper of pri_mont for the C++ harness
// =============================================================================

module tb_mont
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
    input  logic                           malu_last_i,
    input  logic [                    7:0] malu_last_tag_i,
    input  logic [                    3:0] malu_stored_valid_i,
    input  logic [                   31:0] malu_stored_tag_i,
    input  logic                           malu_running_valid_i,
    input  logic [                    7:0] malu_running_tag_i,
    input  logic                           malu_waiting_valid_i,
    input  logic [                    7:0] malu_waiting_tag_i,
    output logic                           malu_read_valid_o,
    output logic [                    1:0] malu_read_store_o,
    output logic [                    3:0] malu_read_row_o,
    input  logic [     NumBanks*WordW-1:0] malu_row_data_i,
    input  logic [           NumBanks-1:0] malu_row_parity_i,
    output logic                           clear_o,
    input  logic [                    2:0] alu_read_valid_i,
    input  logic [                    5:0] alu_read_store_i,
    input  logic [                   11:0] alu_read_row_i,
    output logic [   3*NumBanks*WordW-1:0] alu_row_data_o,
    output logic [         3*NumBanks-1:0] alu_row_parity_o,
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

  // Chain status and the rows exchanged with the ALU
  always_comb begin
    last_o = chain.last;
    for (int unsigned k = 0; k < 4; k++) begin
      stored_valid_o[k]       = chain.stored[k].valid;
      stored_tag_o[8*k+:8]    = chain.stored[k].tag;
      running_valid_o[k]      = chain.running[k].valid;
      running_tag_o[8*k+:8]   = chain.running[k].tag;
      waiting_valid_o[k]      = chain.waiting[k].valid;
      waiting_tag_o[8*k+:8]   = chain.waiting[k].tag;
    end
    for (int unsigned e = 0; e < 4; e++) begin
      malu_chain.stored[e].valid = malu_stored_valid_i[e];
      malu_chain.stored[e].tag   = chain_tag_t'(malu_stored_tag_i[8*e+:8]);
    end
    malu_chain.last          = malu_last_i;
    malu_chain.last_tag      = chain_tag_t'(malu_last_tag_i);
    malu_chain.running.valid = malu_running_valid_i;
    malu_chain.running.tag   = chain_tag_t'(malu_running_tag_i);
    malu_chain.waiting.valid = malu_waiting_valid_i;
    malu_chain.waiting.tag   = chain_tag_t'(malu_waiting_tag_i);
    malu_read_valid_o = malu_read.valid;
    malu_read_store_o = malu_read.store;
    malu_read_row_o   = malu_read.row;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      malu_row[b].data   = malu_row_data_i[b*WordW+:WordW];
      malu_row[b].parity = malu_row_parity_i[b];
    end
    for (int unsigned j = 0; j < 3; j++) begin
      alu_read[j].valid = alu_read_valid_i[j];
      alu_read[j].store = alu_read_store_i[2*j+:2];
      alu_read[j].row   = alu_read_row_i[4*j+:4];
      for (int unsigned b = 0; b < NumBanks; b++) begin
        alu_row_data_o[(j*NumBanks+b)*WordW+:WordW] = alu_row[j][b].data;
        alu_row_parity_o[j*NumBanks+b]              = alu_row[j][b].parity;
      end
    end
  end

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
