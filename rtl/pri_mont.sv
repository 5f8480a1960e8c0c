// =============================================================================
// pri_mont.sv : Montgomery multiplier array
// =============================================================================

`include "pri_assert.svh"

module pri_mont
  import pri_pkg::*;
  import pri_mont_pkg::*;
  import pri_mont_front_pkg::*;
#(
    parameter int unsigned BlockDigits = 4,
    parameter int unsigned Lanes       = 16
) (
    input  logic                     clk_i,
    // The assertion macros also sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     cmd_valid_i,
    output logic                     cmd_ready_o,
    input  mont_cmd_t                cmd_i,
    output logic               [3:0] place_busy_o,
    output logic               [3:0] slot_busy_o,
    output logic               [3:0] read_pending_o,
    output logic               [3:0] done_o,
    output mont_chain_status_t       chain_o,
    // The ALU ports read as idle where no ALU is connected
    input  malu_chain_status_t       malu_chain_i = '0,
    output chain_read_t              malu_read_o,
    input  chain_row_t               malu_row_i = '0,
    input  chain_read_t        [2:0] alu_read_i = '0,
    output chain_row_t         [2:0] alu_row_o,
    output logic                     clear_o,
    input  owner_e             [3:0] owner_map_i,
    input  logic                     halt_i,
    output logic                     idle_o,
    output opmem_port_req_t          opmem_req_o,
    input  opmem_port_gnt_t          opmem_gnt_i,
    input  opmem_port_rsp_t          opmem_rsp_i,
    output fault_t                   fault_o,
    output state_chk_t               state_chk_o,
    output state_chk_t               front_state_chk_o
);

  localparam int unsigned IndexW = $clog2(MaxWords);
  localparam int unsigned RowW = IndexW - 2;
  localparam int unsigned HalfStateW = 16;
  localparam int unsigned StorePorts = 6;

  // ===========================================================================
  // Half results
  // ===========================================================================

  logic       [           1:0] result_valid;
  logic       [           1:0] result_context;
  logic       [    IndexW-1:0] result_index   [2];
  logic       [           1:0] result_last;
  logic       [           3:0] slot_last;
  logic       [           1:0] result_ready;
  logic       [           3:0] unwritten;
  word_t                       result_data    [2] [NumBanks];
  logic       [      RowW-1:0] result_row     [2];
  chain_row_t                  result_row_data[2];
  logic       [           1:0] half_done      [2];
  logic       [           1:0] half_busy      [2];
  logic       [HalfStateW-1:0] half_state     [2];
  logic       [HalfStateW-1:0] half_state_n   [2];

  // Parity is formed from the selected word, beside the final select
  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      result_row[h] = result_index[h][IndexW-1:2];
      for (int unsigned b = 0; b < NumBanks; b++) begin
        result_row_data[h][b] = '{parity: ^result_data[h][b], data: result_data[h][b]};
      end
    end
  end

  // ===========================================================================
  // Command check, waiting places and launch
  // ===========================================================================

  malu_chain_status_t                    malu_chain_q;

  logic               [NumMontSlots-1:0] nprime_done;
  logic               [             1:0] half_idle;
  logic               [             1:0] store_take;
  logic               [NumMontSlots-1:0] push;
  opmem_addr_t                           push_dest       [NumMontSlots];
  word_count_t                           push_words      [NumMontSlots];
  logic               [NumMontSlots-1:0] write_pending;
  logic               [NumMontSlots-1:0] write_done;
  logic                                  write_empty;
  logic               [             1:0] forward_valid;
  logic               [             1:0] forward_context;
  opmem_addr_t                           forward_dest    [           2];
  logic                                  reader_free;
  logic                                  reader_busy;
  logic                                  reader_memory;
  logic               [NumMontSlots-1:0] reader_pending;
  logic                                  launch;
  front_launch_t                         launch_view     [    NumViews];
  logic               [    NumViews-1:0] launch_pick;
  logic                                  wipe;
  logic                                  half_wipe;
  logic                                  drop;
  logic                                  port_drop;
  logic                                  cmd_active;
  fault_t                                cmd_fault;
  fault_t                                read_fault;
  logic               [             1:0] cmd_state;
  logic               [             1:0] cmd_state_n;
  logic               [NumMontSlots-1:0] first_now;
  logic               [NumMontSlots-1:0] row_now;
  logic               [NumMontSlots-1:0] last_now;
  logic                                  clear;
  logic                                  store_lost;
  logic                                  tag_gone;

  pri_mont_front_cmd u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_i            (cmd_i),
      .owner_map_i      (owner_map_i),
      .halt_i           (halt_i),
      .place_busy_o     (place_busy_o),
      .slot_busy_o      (slot_busy_o),
      .done_o           (done_o),
      .fault_o          (cmd_fault),
      .chain_o          (chain_o),
      .malu_chain_i     (malu_chain_q),
      .malu_chain_next_i(malu_chain_i),
      .result_valid_i   (result_valid),
      .result_context_i (result_context),
      .result_row_i     (result_row),
      .result_last_i    (result_last),
      .slot_last_i      (slot_last),
      .result_ready_o   (result_ready),
      .store_take_o     (store_take),
      .first_o          (first_now),
      .nprime_done_i    (nprime_done),
      .half_busy_i      ({half_busy[1], half_busy[0]}),
      .half_idle_i      (half_idle),
      .push_o           (push),
      .row_o            (row_now),
      .last_o           (last_now),
      .clear_o          (clear),
      .push_dest_o      (push_dest),
      .push_words_o     (push_words),
      .write_pending_i  (write_pending),
      .unwritten_i      (unwritten),
      .write_done_i     (write_done),
      .write_empty_i    (write_empty),
      .forward_valid_i  (forward_valid),
      .forward_slot_i   (forward_context),
      .forward_dest_i   (forward_dest),
      .reader_free_i    (reader_free),
      .launch_o         (launch),
      .launch_view_o    (launch_view),
      .launch_pick_o    (launch_pick),
      .wipe_o           (wipe),
      .half_wipe_o      (half_wipe),
      .drop_o           (drop),
      .port_drop_o      (port_drop),
      .store_lost_o     (store_lost),
      .active_o         (cmd_active),
      .state_o          (cmd_state),
      .state_n_o        (cmd_state_n)
  );

  // ===========================================================================
  // ALU status register
  // ===========================================================================

  // The ALU's tags are registered here, and the launch decision in the
  // operand reader, so neither the candidate compares nor the other unit's
  // wires reach a store multiplexer, an operand-memory request or an output
  // in the same cycle.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      malu_chain_q <= '0;
    end else begin
      malu_chain_q <= malu_chain_i;
    end
  end

  // ===========================================================================
  // Result stores
  // ===========================================================================

  chain_read_t [StorePorts-1:0] store_read;
  chain_row_t  [StorePorts-1:0] store_row;
  chain_read_t [           1:0] reader_store_read;
  chain_read_t                  write_store_read;

  assign store_read = {alu_read_i, write_store_read, reader_store_read};
  assign alu_row_o  = store_row[StorePorts-1:3];

  pri_mont_front_store #(
      .Ports(StorePorts)
  ) u_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wipe_i           (wipe),
      .take_i           (store_take),
      .result_context_i (result_context),
      .result_row_i     (result_row),
      .result_row_data_i(result_row_data),
      .read_i           (store_read),
      .row_o            (store_row)
  );

  // ===========================================================================
  // Operand reader
  // ===========================================================================

  opmem_port_req_t                read_req;
  opmem_port_req_t                write_req;
  logic            [NumBanks-1:0] load_valid    [2];
  logic            [         1:0] load_context;
  operand_sel_e                   load_operand  [2];
  logic            [  IndexW-1:0] load_index    [2] [NumBanks];
  word_t                          load_data     [2] [NumBanks];
  logic            [         1:0] start;
  logic                           start_context;
  core_op_e                       start_op;
  word_count_t                    start_words;
  logic            [         2:0] read_state;
  logic            [         2:0] read_state_n;

  pri_mont_front_read u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .launch_i       (launch && !drop),
      .launch_view_i  (launch_view),
      .launch_pick_i  (launch_pick),
      .drop_i         (drop),
      .port_drop_i    (port_drop),
      .free_o         (reader_free),
      .busy_o         (reader_busy),
      .memory_o       (reader_memory),
      .pending_o      (reader_pending),
      .opmem_req_o    (read_req),
      .opmem_gnt_i    (opmem_gnt_i),
      .opmem_rsp_i    (opmem_rsp_i),
      .store_read_o   (reader_store_read),
      .store_row_i    (store_row[1:0]),
      .malu_read_o    (malu_read_o),
      .malu_row_i     (malu_row_i),
      .chain_i        (chain_o),
      .malu_chain_i   (malu_chain_q),
      .load_valid_o   (load_valid),
      .load_context_o (load_context),
      .load_operand_o (load_operand),
      .load_index_o   (load_index),
      .load_data_o    (load_data),
      .start_o        (start),
      .start_context_o(start_context),
      .start_op_o     (start_op),
      .start_words_o  (start_words),
      .fault_o        (read_fault),
      .tag_gone_o     (tag_gone),
      .state_o        (read_state),
      .state_n_o      (read_state_n)
  );

  // ===========================================================================
  // Write-back
  // ===========================================================================

  logic [1:0] write_state;
  logic [1:0] write_state_n;

  pri_mont_front_write u_write (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .drop_i           (drop),
      .port_drop_i      (port_drop),
      .clear_i          (clear),
      .push_i           (push),
      .row_i            (row_now),
      .last_i           (last_now),
      .push_dest_i      (push_dest),
      .push_words_i     (push_words),
      .first_i          (first_now),
      .take_i           (store_take),
      .take_context_i   (result_context),
      .take_row_i       (result_row),
      .store_read_o     (write_store_read),
      .store_row_i      (store_row[2]),
      .reader_memory_i  (reader_memory),
      .opmem_req_o      (write_req),
      .opmem_gnt_i      (opmem_gnt_i),
      .pending_o        (write_pending),
      .unwritten_o      (unwritten),
      .done_o           (write_done),
      .empty_o          (write_empty),
      .forward_valid_o  (forward_valid),
      .forward_context_o(forward_context),
      .forward_dest_o   (forward_dest),
      .state_o          (write_state),
      .state_n_o        (write_state_n)
  );

  // Memory rows of the reader go first, and the write-back takes every
  // cycle they leave free.
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      opmem_req_o[b] = reader_memory ? read_req[b] : write_req[b];
    end
  end

  // ===========================================================================
  // Halves
  // ===========================================================================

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
        .load_context_i  (load_context[h]),
        .load_operand_i  (load_operand[h]),
        .load_index_i    (load_index[h]),
        .load_data_i     (load_data[h]),
        .start_i         (start[h]),
        .start_context_i (start_context),
        .start_op_i      (start_op),
        .start_words_i   (start_words),
        .result_valid_o  (result_valid[h]),
        .result_context_o(result_context[h]),
        .result_index_o  (result_index[h]),
        .result_last_o   (result_last[h]),
        .last_context_o  (slot_last[2*h+:2]),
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

  assign read_pending_o = place_busy_o | reader_pending;
  assign idle_o         = !cmd_active && !reader_busy && write_empty;
  assign fault_o        = cmd_fault.valid ? cmd_fault : read_fault;
  assign clear_o        = clear;

  // ===========================================================================
  // State copies
  // ===========================================================================

  // The halves and the front end leave as two pairs
  localparam int unsigned FrontStateW = 7;

  logic [ FrontStateW-1:0] front_state;
  logic [ FrontStateW-1:0] front_state_n;
  logic [2*HalfStateW-1:0] halves_state;
  logic [2*HalfStateW-1:0] halves_state_n;

  assign front_state               = {write_state, read_state, cmd_state};
  assign front_state_n             = {write_state_n, read_state_n, cmd_state_n};
  assign halves_state              = {half_state[1], half_state[0]};
  assign halves_state_n            = {half_state_n[1], half_state_n[0]};

  assign state_chk_o.value         = StateChkW'(halves_state);
  assign state_chk_o.value_n       = StateChkW'(halves_state_n);
  assign front_state_chk_o.value   = StateChkW'(front_state);
  assign front_state_chk_o.value_n = {{(StateChkW - FrontStateW) {1'b1}}, front_state_n};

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

  // Refused bank since reset
  logic refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else if ((port_valid & ~opmem_gnt_i) != '0) begin
      refused_q <= 1'b1;
    end
  end
`endif

  `PRI_ASSERT(MontSlotOwner, !fault_o.valid || expect_fault)
  // No stored result is replaced before every command that names it copied it
  `PRI_ASSERT(MontStoreLive, !(store_lost || tag_gone) || expect_fault)
  // A sequencer that is halted withdraws its waiting command
  `PRI_ASSERT_HANDSHAKE(MontCmd, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, (rst_ni && !halt_i))
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_check
    `PRI_ASSERT(MontBankLane, !opmem_req_o[b].valid || opmem_req_o[b].addr[1:0] == 2'(unsigned'(b)))
    `PRI_ASSERT(MontPortShare, !(write_req[b].valid && read_req[b].valid))
  end
  `PRI_ASSERT(MontWipeQuiet, wipe |-> port_valid == '0)
  `PRI_ASSERT(MontWipeNoLoad, cmd_state == 2'd1 |-> !loading)
  // The result port holds a row only after the write-back fell behind a
  // refused bank (Montgomery Array specification, section 5.3)
  `PRI_ASSERT(MontHoldRefused, refused_q || (result_valid & ~result_ready) == '0)

endmodule
