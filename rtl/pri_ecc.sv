// =============================================================================
// pri_ecc.sv : point sequencer with curve table and constant writer
// =============================================================================

module pri_ecc
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  job_t                     job_i,
    input  ecc_entry_e               entry_i,
    output compute_done_t            done_o,
    input  logic                     halt_i,
    output logic                     idle_o,
    input  owner_e             [3:0] owner_map_i,
    output logic                     mont_cmd_valid_o,
    input  logic                     mont_cmd_ready_i,
    output mont_cmd_t                mont_cmd_o,
    input  logic               [3:0] mont_done_i,
    input  logic               [3:0] mont_place_busy_i,
    input  logic               [3:0] mont_read_pending_i,
    input  mont_chain_status_t       mont_chain_i,
    output logic                     malu_cmd_valid_o,
    input  logic                     malu_cmd_ready_i,
    output malu_cmd_t                malu_cmd_o,
    input  malu_done_t               malu_done_i,
    output logic                     scan_valid_o,
    input  logic                     scan_ready_i,
    output scan_req_t                scan_req_o,
    input  logic                     token_valid_i,
    output logic                     token_ready_o,
    input  scan_token_t              token_i,
    output logic                     blind_valid_o,
    input  logic                     blind_ready_i,
    output blind_req_t               blind_req_o,
    input  blind_done_t              blind_done_i,
    output logic                     svc_valid_o,
    input  logic                     svc_ready_i,
    output svc_req_t                 svc_req_o,
    input  svc_done_t                svc_done_i,
    input  logic                     const_valid_i,
    output logic                     const_ready_o,
    input  const_req_t               const_req_i,
    input  logic                     const_cancel_i,
    output unit_done_t               const_done_o,
    output opmem_port_req_t          curve_opmem_req_o,
    input  opmem_port_gnt_t          curve_opmem_gnt_i,
    output state_chk_t               state_chk_o,
    output state_chk_t               slots_state_chk_o,
    output state_chk_t               program_state_chk_o,
    output state_chk_t               shamir_state_chk_o,
    output state_chk_t               writer_state_chk_o
);

  curve_e                     engine_curve;
  curve_info_t                engine_info;
  curve_e                     writer_curve;
  curve_info_t                writer_info;
  const_e                     writer_const;
  logic        [    RowW-1:0] writer_row;
  word_t       [NumBanks-1:0] writer_data;

  pri_ecc_curves u_curves (
      .info_curve_i(engine_curve),
      .info_o      (engine_info),
      .row_curve_i (writer_curve),
      .row_info_o  (writer_info),
      .row_const_i (writer_const),
      .row_index_i (writer_row),
      .row_o       (writer_data)
  );

  pri_ecc_engine u_engine (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (start_i),
      .job_i              (job_i),
      .entry_i            (entry_i),
      .done_o             (done_o),
      .halt_i             (halt_i),
      .idle_o             (idle_o),
      .owner_map_i        (owner_map_i),
      .mont_cmd_valid_o   (mont_cmd_valid_o),
      .mont_cmd_ready_i   (mont_cmd_ready_i),
      .mont_cmd_o         (mont_cmd_o),
      .mont_done_i        (mont_done_i),
      .mont_place_busy_i  (mont_place_busy_i),
      .mont_read_pending_i(mont_read_pending_i),
      .mont_chain_i       (mont_chain_i),
      .malu_cmd_valid_o   (malu_cmd_valid_o),
      .malu_cmd_ready_i   (malu_cmd_ready_i),
      .malu_cmd_o         (malu_cmd_o),
      .malu_done_i        (malu_done_i),
      .scan_valid_o       (scan_valid_o),
      .scan_ready_i       (scan_ready_i),
      .scan_req_o         (scan_req_o),
      .token_valid_i      (token_valid_i),
      .token_ready_o      (token_ready_o),
      .token_i            (token_i),
      .blind_valid_o      (blind_valid_o),
      .blind_ready_i      (blind_ready_i),
      .blind_req_o        (blind_req_o),
      .blind_done_i       (blind_done_i),
      .svc_valid_o        (svc_valid_o),
      .svc_ready_i        (svc_ready_i),
      .svc_req_o          (svc_req_o),
      .svc_done_i         (svc_done_i),
      .curve_o            (engine_curve),
      .curve_info_i       (engine_info),
      .state_chk_o        (state_chk_o),
      .slots_state_chk_o  (slots_state_chk_o),
      .program_state_chk_o(program_state_chk_o),
      .shamir_state_chk_o (shamir_state_chk_o)
  );

  pri_ecc_writer u_writer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (const_valid_i),
      .req_ready_o  (const_ready_o),
      .req_i        (const_req_i),
      .cancel_i     (const_cancel_i),
      .done_o       (const_done_o),
      .table_curve_o(writer_curve),
      .table_info_i (writer_info),
      .table_const_o(writer_const),
      .table_row_o  (writer_row),
      .table_data_i (writer_data),
      .opmem_req_o  (curve_opmem_req_o),
      .opmem_gnt_i  (curve_opmem_gnt_i),
      .state_chk_o  (writer_state_chk_o)
  );

endmodule
