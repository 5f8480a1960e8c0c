// =============================================================================
// pri_mont.sv : Montgomery multiplier array
// =============================================================================

`include "pri_assert.svh"

module pri_mont
  import pri_pkg::*;
  import pri_mont_pkg::*;
#(
    parameter int unsigned BlockDigits = 4,
    parameter int unsigned Lanes       = 16
) (
    input  logic                  clk_i,
    // The assertion macros also sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  cmd_valid_i,
    output logic                  cmd_ready_o,
    input  mont_cmd_t             cmd_i,
    output logic            [3:0] done_o,
    input  owner_e          [3:0] owner_map_i,
    input  logic                  halt_i,
    output logic                  idle_o,
    output opmem_port_req_t       opmem_req_o,
    input  opmem_port_gnt_t       opmem_gnt_i,
    input  opmem_port_rsp_t       opmem_rsp_i,
    output fault_t                fault_o,
    output state_chk_t            state_chk_o
);

  localparam int unsigned IndexW = $clog2(MaxWords);

  logic                      core_clear;
  logic                      core_start;
  core_op_e                  core_op;
  word_count_t               core_words;
  logic         [       1:0] core_slot;
  logic                      core_dual;
  logic         [       1:0] core_slot_dual;
  logic         [IndexW-1:0] core_base;
  logic                      core_write_valid [NumBanks];
  operand_sel_e              core_write_sel   [NumBanks];
  logic         [IndexW-1:0] core_write_index [NumBanks];
  word_t                     core_write_data  [NumBanks];
  logic                      core_write_dual;
  logic                      core_busy;
  logic                      core_done;
  logic                      core_done_second;
  logic                      core_pair;
  word_t                     core_result      [MaxWords];
  logic         [       3:0] ctrl_state;
  logic         [       3:0] ctrl_state_n;
  logic         [       4:0] core_state;
  logic         [       4:0] core_state_n;

  pri_mont_ctrl u_ctrl (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cmd_valid_i       (cmd_valid_i),
      .cmd_ready_o       (cmd_ready_o),
      .cmd_i             (cmd_i),
      .done_o            (done_o),
      .owner_map_i       (owner_map_i),
      .halt_i            (halt_i),
      .idle_o            (idle_o),
      .opmem_req_o       (opmem_req_o),
      .opmem_gnt_i       (opmem_gnt_i),
      .opmem_rsp_i       (opmem_rsp_i),
      .fault_o           (fault_o),
      .state_o           (ctrl_state),
      .state_n_o         (ctrl_state_n),
      .core_clear_o      (core_clear),
      .core_start_o      (core_start),
      .core_op_o         (core_op),
      .core_words_o      (core_words),
      .core_slot_o       (core_slot),
      .core_dual_o       (core_dual),
      .core_slot_dual_o  (core_slot_dual),
      .core_base_o       (core_base),
      .core_pair_o       (core_pair),
      .core_write_valid_o(core_write_valid),
      .core_write_sel_o  (core_write_sel),
      .core_write_index_o(core_write_index),
      .core_write_data_o (core_write_data),
      .core_write_dual_o (core_write_dual),
      .core_busy_i       (core_busy),
      .core_done_i       (core_done),
      .core_done_second_i(core_done_second),
      .core_result_i     (core_result)
  );

  pri_mont_core #(
      .DigitW     (WordW),
      .BlockDigits(BlockDigits),
      .Lanes      (Lanes),
      .MaxDigits  (MaxWords),
      .Slots      (4),
      .WritePorts (NumBanks)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (core_clear),
      .start_i      (core_start),
      .op_i         (core_op),
      .words_i      (core_words),
      .slot_i       (core_slot),
      .dual_i       (core_dual),
      .slot_dual_i  (core_slot_dual),
      .base_i       (core_base),
      .pair_i       (core_pair),
      .write_valid_i(core_write_valid),
      .write_sel_i  (core_write_sel),
      .write_index_i(core_write_index),
      .write_data_i (core_write_data),
      .write_dual_i (core_write_dual),
      .busy_o       (core_busy),
      .done_o       (core_done),
      .done_second_o(core_done_second),
      .result_o     (core_result),
      .state_o      (core_state),
      .state_n_o    (core_state_n)
  );

  // ===========================================================================
  // State copies
  // ===========================================================================

  localparam int unsigned StateBits = 9;

  assign state_chk_o.value   = {{(StateChkW - StateBits) {1'b0}}, ctrl_state, core_state};
  assign state_chk_o.value_n = {{(StateChkW - StateBits) {1'b1}}, ctrl_state_n, core_state_n};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef PRI_NO_ASSERT
  // Set by the testbench when it drives ownership faults on purpose
  logic expect_fault;
  initial expect_fault = $test$plusargs("pri_mont_expect_fault");
`endif

  `PRI_ASSERT(MontSlotOwner, !fault_o.valid || expect_fault)
  // A sequencer that is halted withdraws its waiting command
  `PRI_ASSERT_HANDSHAKE(MontCmd, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, (rst_ni && !halt_i))
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    `PRI_ASSERT(MontBankLane, !opmem_req_o[b].valid || opmem_req_o[b].addr[1:0] == 2'(unsigned'(b)))
  end

endmodule
