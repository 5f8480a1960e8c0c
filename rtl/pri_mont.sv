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
    output logic            [3:0] slot_busy_o,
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

  localparam int unsigned NumMontSlots = 4;
  localparam int unsigned IndexW = $clog2(MaxWords);
  localparam int unsigned RowW = IndexW - 2;
  localparam int unsigned HalfStateW = 16;

  // ===========================================================================
  // Command check and slot table
  // ===========================================================================

  logic                           reader_idle;
  logic                           reader_busy;
  logic                           launch;
  logic        [NumMontSlots-1:0] product_done;
  logic        [NumMontSlots-1:0] nprime_done;
  logic        [             1:0] half_idle;
  opmem_addr_t                    slot_dest    [NumMontSlots];
  word_count_t                    slot_words   [NumMontSlots];
  logic                           wipe;
  logic                           half_wipe;
  logic        [        RowW-1:0] wipe_row;
  logic                           cmd_active;
  logic        [             1:0] cmd_state;
  logic        [             1:0] cmd_state_n;

  pri_mont_front_cmd u_cmd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (cmd_valid_i),
      .cmd_ready_o   (cmd_ready_o),
      .cmd_i         (cmd_i),
      .owner_map_i   (owner_map_i),
      .halt_i        (halt_i),
      .slot_busy_o   (slot_busy_o),
      .done_o        (done_o),
      .fault_o       (fault_o),
      .reader_idle_i (reader_idle),
      .launch_o      (launch),
      .product_done_i(product_done),
      .nprime_done_i (nprime_done),
      .half_idle_i   (half_idle),
      .dest_o        (slot_dest),
      .words_o       (slot_words),
      .wipe_o        (wipe),
      .half_wipe_o   (half_wipe),
      .wipe_row_o    (wipe_row),
      .active_o      (cmd_active),
      .state_o       (cmd_state),
      .state_n_o     (cmd_state_n)
  );

  // ===========================================================================
  // Operand reader
  // ===========================================================================

  opmem_port_req_t                read_req;
  opmem_port_req_t                write_req;
  logic                           write_active;
  logic                           write_half;
  logic            [         1:0] buffer_lock;
  logic            [         1:0] buffer_valid;
  opmem_addr_t                    buffer_tag     [       2];
  logic            [         1:0] buffer_writing;
  logic                           copy;
  logic                           copy_half;
  logic            [    RowW-1:0] copy_row;
  word_t                          copy_data      [       2] [NumBanks];
  logic            [NumBanks-1:0] load_valid     [       2];
  logic                           load_context;
  operand_sel_e                   load_operand;
  logic            [  IndexW-1:0] load_index     [NumBanks];
  word_t                          load_data      [NumBanks];
  logic            [         1:0] start;
  logic                           start_context;
  core_op_e                       start_op;
  word_count_t                    start_words;
  logic            [         2:0] read_state;
  logic            [         2:0] read_state_n;

  pri_mont_front_read u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .launch_i       (launch),
      .cmd_i          (cmd_i),
      .wipe_i         (wipe),
      .idle_o         (reader_idle),
      .busy_o         (reader_busy),
      .port_busy_i    (write_active),
      .opmem_req_o    (read_req),
      .opmem_gnt_i    (opmem_gnt_i),
      .opmem_rsp_i    (opmem_rsp_i),
      .buffer_valid_i (buffer_valid),
      .buffer_tag_i   (buffer_tag),
      .writing_i      (buffer_writing),
      .lock_o         (buffer_lock),
      .copy_o         (copy),
      .copy_half_o    (copy_half),
      .copy_row_o     (copy_row),
      .copy_data_i    (copy_data),
      .load_valid_o   (load_valid),
      .load_context_o (load_context),
      .load_operand_o (load_operand),
      .load_index_o   (load_index),
      .load_data_o    (load_data),
      .start_o        (start),
      .start_context_o(start_context),
      .start_op_o     (start_op),
      .start_words_o  (start_words),
      .state_o        (read_state),
      .state_n_o      (read_state_n)
  );

  // ===========================================================================
  // Write-back and result buffers
  // ===========================================================================

  logic  [       1:0] result_valid;
  logic  [       1:0] result_context;
  logic  [IndexW-1:0] result_index   [2];
  word_t              result_data    [2] [NumBanks];
  logic  [       1:0] result_ready;
  logic  [       1:0] write_state;
  logic  [       1:0] write_state_n;

  pri_mont_front_write u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .halt_i          (halt_i),
      .wipe_i          (wipe),
      .wipe_row_i      (wipe_row),
      .dest_i          (slot_dest),
      .words_i         (slot_words),
      .result_valid_i  (result_valid),
      .result_context_i(result_context),
      .result_index_i  (result_index),
      .result_data_i   (result_data),
      .result_ready_o  (result_ready),
      .opmem_req_o     (write_req),
      .opmem_gnt_i     (opmem_gnt_i),
      .active_o        (write_active),
      .half_o          (write_half),
      .product_done_o  (product_done),
      .buffer_valid_o  (buffer_valid),
      .buffer_tag_o    (buffer_tag),
      .writing_o       (buffer_writing),
      .lock_i          (buffer_lock),
      .copy_i          (copy),
      .copy_half_i     (copy_half),
      .copy_row_i      (copy_row),
      .copy_data_o     (copy_data),
      .state_o         (write_state),
      .state_n_o       (write_state_n)
  );

  // The write-back owns the port whenever it is active, and the reader
  // requests nothing then.
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      opmem_req_o[b] = write_active ? write_req[b] : read_req[b];
    end
  end

  // ===========================================================================
  // Halves
  // ===========================================================================

  logic [           1:0] half_done   [2];
  logic [           1:0] half_busy   [2];
  logic [HalfStateW-1:0] half_state  [2];
  logic [HalfStateW-1:0] half_state_n[2];

  for (genvar h = 0; h < 2; h++) begin : g_half
    pri_mont_half #(
        .DigitW     (WordW),
        .BlockDigits(BlockDigits),
        .Lanes      (Lanes / 2),
        .MaxDigits  (MaxWords)
    ) u_half (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .wipe_i          (half_wipe),
        .load_valid_i    (load_valid[h]),
        .load_context_i  (load_context),
        .load_operand_i  (load_operand),
        .load_index_i    (load_index),
        .load_data_i     (load_data),
        .start_i         (start[h]),
        .start_context_i (start_context),
        .start_op_i      (start_op),
        .start_words_i   (start_words),
        .result_valid_o  (result_valid[h]),
        .result_context_o(result_context[h]),
        .result_index_o  (result_index[h]),
        .result_data_o   (result_data[h]),
        .result_ready_i  (result_ready[h]),
        .done_o          (half_done[h]),
        .busy_o          (half_busy[h]),
        .idle_o          (half_idle[h]),
        .state_o         (half_state[h]),
        .state_n_o       (half_state_n[h])
    );

    assign nprime_done[2*h+:2] = half_done[h];

    `PRI_ASSERT(MontStartFree, start[h] |-> !half_busy[h][start_context])
  end

  assign idle_o = !cmd_active && !reader_busy && !write_active;

  // ===========================================================================
  // State copies
  // ===========================================================================

  // The front-end states are folded onto the low bits of the halves' states.
  // Each folded bit is an XOR of two states, so its copy is the XNOR of the
  // two complements and every pair stays complementary.
  localparam int unsigned FrontStateW = 7;

  logic [ FrontStateW-1:0] front_state;
  logic [ FrontStateW-1:0] front_state_n;
  logic [2*HalfStateW-1:0] halves_state;
  logic [2*HalfStateW-1:0] halves_state_n;

  assign front_state    = {write_state, read_state, cmd_state};
  assign front_state_n  = {write_state_n, read_state_n, cmd_state_n};
  assign halves_state   = {half_state[1], half_state[0]};
  assign halves_state_n = {half_state_n[1], half_state_n[0]};

  always_comb begin
    state_chk_o.value   = StateChkW'(halves_state);
    state_chk_o.value_n = StateChkW'(halves_state_n);
    for (int unsigned k = 0; k < FrontStateW; k++) begin
      state_chk_o.value[k]   = halves_state[k] ^ front_state[k];
      state_chk_o.value_n[k] = ~(halves_state_n[k] ^ front_state_n[k]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef PRI_NO_ASSERT
  // Set by the testbench when it drives ownership faults on purpose
  logic expect_fault;
  initial expect_fault = $test$plusargs("pri_mont_expect_fault");

  logic [NumBanks-1:0] port_valid;
  logic                loading;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) port_valid[b] = opmem_req_o[b].valid;
    loading = start != '0 || load_valid[0] != '0 || load_valid[1] != '0;
  end
`endif

  `PRI_ASSERT(MontSlotOwner, !fault_o.valid || expect_fault)
  // A sequencer that is halted withdraws its waiting command
  `PRI_ASSERT_HANDSHAKE(MontCmd, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, (rst_ni && !halt_i))
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    `PRI_ASSERT(MontBankLane, !opmem_req_o[b].valid || opmem_req_o[b].addr[1:0] == 2'(unsigned'(b)))
    `PRI_ASSERT(MontPortShare, !(write_req[b].valid && read_req[b].valid))
  end
  `PRI_ASSERT(MontWipeQuiet, wipe |-> port_valid == '0)
  `PRI_ASSERT(MontWipeNoLoad, cmd_state != 2'd0 |-> !loading)
  `PRI_ASSERT(MontCopyWhole, copy |-> !(write_active && write_half == copy_half))

endmodule
