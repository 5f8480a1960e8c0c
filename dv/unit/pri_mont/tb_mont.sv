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
    input  logic [                    2:0] cmd_forward_i,
    input  logic [                    2:0] cmd_half_i,
    input  logic [       3*OpmemAddrW-1:0] cmd_src_i,
    input  logic [       2*OpmemAddrW-1:0] cmd_dest_i,
    output logic [                    3:0] slot_busy_o,
    output logic [                    3:0] done_o,
    input  logic [                    3:0] owner_map_i,
    input  logic                           halt_i,
    output logic                           idle_o,
    output logic [           NumBanks-1:0] req_valid_o,
    output logic [           NumBanks-1:0] req_write_o,
    output logic [NumBanks*OpmemAddrW-1:0] req_addr_o,
    output logic [     NumBanks*WordW-1:0] req_wdata_o,
    input  logic [           NumBanks-1:0] gnt_i,
    input  logic [           NumBanks-1:0] rsp_valid_i,
    input  logic [     NumBanks*WordW-1:0] rsp_rdata_i,
    output logic                           fault_valid_o,
    output logic [                    7:0] fault_status_o,
    output logic [          StateChkW-1:0] state_value_o,
    output logic [          StateChkW-1:0] state_value_n_o
);

  mont_cmd_t             cmd;
  owner_e          [3:0] owner_map;
  opmem_port_req_t       req;
  opmem_port_rsp_t       rsp;
  fault_t                fault;
  state_chk_t            state_chk;

  // Command fields
  always_comb begin
    cmd             = '0;
    cmd.op          = mont_op_e'(cmd_op_i);
    cmd.owner       = owner_e'(cmd_owner_i);
    cmd.slot        = cmd_slot_i;
    cmd.mod_id      = cmd_mod_id_i;
    cmd.both_halves = cmd_both_halves_i;
    cmd.words       = cmd_words_i;
    cmd.src_a       = '{
        forward: cmd_forward_i[0],
        half: cmd_half_i[0],
        addr: cmd_src_i[0*OpmemAddrW+:OpmemAddrW]
    };
    cmd.src_b       = '{
        forward: cmd_forward_i[1],
        half: cmd_half_i[1],
        addr: cmd_src_i[1*OpmemAddrW+:OpmemAddrW]
    };
    cmd.src_c       = '{
        forward: cmd_forward_i[2],
        half: cmd_half_i[2],
        addr: cmd_src_i[2*OpmemAddrW+:OpmemAddrW]
    };
    cmd.dest_a      = cmd_dest_i[0+:OpmemAddrW];
    cmd.dest_b      = cmd_dest_i[OpmemAddrW+:OpmemAddrW];
    for (int unsigned k = 0; k < 4; k++) owner_map[k] = owner_e'(owner_map_i[k]);
  end

  // Operand-memory port
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      req_valid_o[b]                       = req[b].valid;
      req_write_o[b]                       = req[b].write;
      req_addr_o[b*OpmemAddrW+:OpmemAddrW] = req[b].addr;
      req_wdata_o[b*WordW+:WordW]          = req[b].wdata;
      rsp[b].rvalid                        = rsp_valid_i[b];
      rsp[b].rdata                         = rsp_rdata_i[b*WordW+:WordW];
      rsp[b].parity_error                  = 1'b0;
      rsp[b].secret                        = 1'b0;
    end
  end

  pri_mont u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cmd_valid_i(cmd_valid_i),
      .cmd_ready_o(cmd_ready_o),
      .cmd_i      (cmd),
      .slot_busy_o(slot_busy_o),
      .done_o     (done_o),
      .owner_map_i(owner_map),
      .halt_i     (halt_i),
      .idle_o     (idle_o),
      .opmem_req_o(req),
      .opmem_gnt_i(gnt_i),
      .opmem_rsp_i(rsp),
      .fault_o    (fault),
      .state_chk_o(state_chk)
  );

  assign fault_valid_o   = fault.valid;
  assign fault_status_o  = fault.status;
  assign state_value_o   = state_chk.value;
  assign state_value_n_o = state_chk.value_n;

endmodule
