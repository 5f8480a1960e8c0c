// =============================================================================
// pri_dma.sv : AXI4 manager for descriptors, operands and results
// =============================================================================

`include "pri_assert.svh"

module pri_dma
  import pri_pkg::*;
  import pri_dma_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the asynchronous reset
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic             cmd_valid_i,
    output logic             cmd_ready_o,
    input  dma_cmd_t         cmd_i,
    output dma_rsp_t         rsp_o,
    output desc_beat_t       desc_beat_o,
    input  logic       [1:0] cancel_i,
    output logic       [1:0] busy_o,

    output opmem_port_req_t opmem_req_o,
    input  opmem_port_gnt_t opmem_gnt_i,
    input  opmem_port_rsp_t opmem_rsp_i,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output state_chk_t state_chk_o
);

  // ===========================================================================
  // Command queues
  // ===========================================================================

  logic       cmd_hs;
  logic       is_read;
  read_cmd_t  read_in;
  write_cmd_t write_in;
  logic       read_empty;
  logic       read_full;
  logic       read_pop;
  read_cmd_t  read_head;
  logic       write_empty;
  logic       write_full;
  logic       write_pop;
  write_cmd_t write_head;

  logic       live_q;

  // Ready stays low in reset and for the first cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign cmd_ready_o = live_q && !read_full && !write_full;
  assign cmd_hs = cmd_valid_i && cmd_ready_o;
  assign is_read = (cmd_i.kind == DK_DESC) || (cmd_i.kind == DK_OPERAND);

  assign read_in = '{
          host_addr: cmd_i.host_addr,
          job: '{
              kind: cmd_i.kind,
              window: cmd_i.window,
              ring: cmd_i.ring,
              byte_len: clamp_len(cmd_i.byte_len),
              field_bits: cmd_i.field_bits,
              field_words: cmd_i.field_words,
              opmem_addr: cmd_i.opmem_addr
          }
      };

  assign write_in = '{
          kind: cmd_i.kind,
          window: cmd_i.window,
          ring: cmd_i.ring,
          host_addr: cmd_i.host_addr[AxiAddrW-1:4],
          byte_len: clamp_len(cmd_i.byte_len),
          field_words:
          (
          cmd_i.field_words > 8'(BufferWords)
          ) ?
          7'(BufferWords)
          : 7'(
          cmd_i.field_words
          ),
          opmem_addr: cmd_i.opmem_addr,
          record: cmd_i.record
      };

  pri_fifo #(
      .Width($bits(read_cmd_t)),
      .Depth(CmdQueueDepth)
  ) u_read_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (cmd_hs && is_read),
      .data_i (read_in),
      .pop_i  (read_pop),
      .data_o (read_head),
      .empty_o(read_empty),
      .full_o (read_full),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fullness is enough here
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  pri_fifo #(
      .Width($bits(write_cmd_t)),
      .Depth(CmdQueueDepth)
  ) u_write_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (cmd_hs && !is_read),
      .data_i (write_in),
      .pop_i  (write_pop),
      .data_o (write_head),
      .empty_o(write_empty),
      .full_o (write_full),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fullness is enough here
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Engines
  // ===========================================================================

  logic                  read_rsp_valid;
  dma_rsp_t              read_rsp;
  logic                  read_rsp_ack;
  logic                  write_rsp_valid;
  dma_rsp_t              write_rsp;
  logic                  write_rsp_ack;
  opmem_port_req_t       read_opmem_req;
  opmem_port_req_t       write_opmem_req;
  opmem_port_gnt_t       read_opmem_gnt;
  opmem_port_gnt_t       write_opmem_gnt;
  logic            [6:0] read_state;
  logic            [6:0] read_state_next;
  logic            [6:0] write_state;
  logic            [6:0] write_state_next;

  pri_dma_read u_read (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (!read_empty),
      .cmd_i       (read_head),
      .cmd_pop_o   (read_pop),
      .cancel_i    (cancel_i),
      .rsp_valid_o (read_rsp_valid),
      .rsp_o       (read_rsp),
      .rsp_ack_i   (read_rsp_ack),
      .desc_beat_o (desc_beat_o),
      .ar_valid_o  (axi_req_o.ar_valid),
      .ar_o        (axi_req_o.ar),
      .ar_ready_i  (axi_rsp_i.ar_ready),
      .r_valid_i   (axi_rsp_i.r_valid),
      .r_data_i    (axi_rsp_i.r_data),
      .r_error_i   (axi_rsp_i.r_resp[1]),
      .r_last_i    (axi_rsp_i.r_last),
      .r_ready_o   (axi_req_o.r_ready),
      .opmem_req_o (read_opmem_req),
      .opmem_gnt_i (read_opmem_gnt),
      .state_o     (read_state),
      .state_next_o(read_state_next)
  );

  pri_dma_write u_write (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (!write_empty),
      .cmd_i       (write_head),
      .cmd_pop_o   (write_pop),
      .cancel_i    (cancel_i),
      .rsp_valid_o (write_rsp_valid),
      .rsp_o       (write_rsp),
      .rsp_ack_i   (write_rsp_ack),
      .aw_valid_o  (axi_req_o.aw_valid),
      .aw_o        (axi_req_o.aw),
      .aw_ready_i  (axi_rsp_i.aw_ready),
      .w_valid_o   (axi_req_o.w_valid),
      .w_data_o    (axi_req_o.w_data),
      .w_strb_o    (axi_req_o.w_strb),
      .w_last_o    (axi_req_o.w_last),
      .w_ready_i   (axi_rsp_i.w_ready),
      .b_valid_i   (axi_rsp_i.b_valid),
      .b_error_i   (axi_rsp_i.b_resp[1]),
      .b_ready_o   (axi_req_o.b_ready),
      .opmem_req_o (write_opmem_req),
      .opmem_gnt_i (write_opmem_gnt),
      .opmem_rsp_i (opmem_rsp_i),
      .state_o     (write_state),
      .state_next_o(write_state_next)
  );

  // ===========================================================================
  // Operand-memory lanes
  // ===========================================================================

  // Result scans win a lane over operand writes, so a store never waits
  // behind a load of the other window
  for (genvar lane = 0; lane < NumBanks; lane++) begin : gen_lane
    assign opmem_req_o[lane] = write_opmem_req[lane].valid ? write_opmem_req[lane]
                                                           : read_opmem_req[lane];
    assign write_opmem_gnt[lane] = opmem_gnt_i[lane] && write_opmem_req[lane].valid;
    assign read_opmem_gnt[lane] = opmem_gnt_i[lane] && !write_opmem_req[lane].valid;
  end

  // ===========================================================================
  // Responses and busy
  // ===========================================================================

  dma_rsp_t                       rsp_q;
  logic     [1:0][BusyCountW-1:0] busy_count_q;
  logic     [1:0]                 accept;
  logic     [1:0]                 finish;

  assign write_rsp_ack = write_rsp_valid;
  assign read_rsp_ack  = read_rsp_valid && !write_rsp_valid;

  for (genvar window = 0; window < 2; window++) begin : gen_busy
    assign accept[window] = cmd_hs && (cmd_i.window == 1'(window));
    assign finish[window] = (write_rsp_ack && write_rsp.window == 1'(window))
                            || (read_rsp_ack && read_rsp.window == 1'(window));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_count_q[window] <= '0;
      end else if (accept[window] && !finish[window]) begin
        busy_count_q[window] <= busy_count_q[window] + 1'b1;
      end else if (finish[window] && !accept[window]) begin
        busy_count_q[window] <= busy_count_q[window] - 1'b1;
      end
    end

    assign busy_o[window] = (busy_count_q[window] != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (write_rsp_valid) begin
      rsp_q <= write_rsp;
    end else if (read_rsp_valid) begin
      rsp_q <= read_rsp;
    end else begin
      rsp_q <= '0;
    end
  end

  assign rsp_o = rsp_q;

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  logic [StateW-1:0] state;
  logic [StateW-1:0] state_next;

  (* keep *)logic [StateW-1:0] state_n_q;

  assign state      = {read_state, write_state};
  assign state_next = {read_state_next, write_state_next};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_n_q <= '1;
    end else begin
      state_n_q <= ~state_next;
    end
  end

  assign state_chk_o.value   = StateChkW'(state);
  assign state_chk_o.value_n = {{(StateChkW - StateW) {1'b1}}, state_n_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(busy_count_no_wrap, busy_count_q[0] != '1 && busy_count_q[1] != '1)
  `PRI_ASSERT(state_copy_matches, state_chk_o.value == ~state_chk_o.value_n)
  `PRI_ASSERT(operand_length_limit,
              (cmd_hs && cmd_i.kind != DK_DESC) |-> cmd_i.byte_len <= LenW'(MaxBytes))
  `PRI_ASSERT(result_field_limit,
              (cmd_hs && cmd_i.kind == DK_RESULT) |-> cmd_i.field_words <= 8'(BufferWords))
  `PRI_ASSERT(aligned_host_address, cmd_hs |-> cmd_i.host_addr[3:0] == 4'h0)
  `PRI_ASSERT_KNOWN(rsp_known, rsp_o.valid)
  `PRI_ASSERT_HANDSHAKE(cmd_handshake, cmd_valid_i, cmd_ready_o, cmd_i)
  `PRI_ASSERT_HANDSHAKE(r_handshake, axi_rsp_i.r_valid, axi_req_o.r_ready, {
                        axi_rsp_i.r_data, axi_rsp_i.r_resp, axi_rsp_i.r_last})
  `PRI_ASSERT_HANDSHAKE(b_handshake, axi_rsp_i.b_valid, axi_req_o.b_ready, axi_rsp_i.b_resp)
  `PRI_ASSERT(cancel_held_while_busy_0, (cancel_i[0] && busy_o[0]) |=> cancel_i[0])
  `PRI_ASSERT(cancel_held_while_busy_1, (cancel_i[1] && busy_o[1]) |=> cancel_i[1])
  `PRI_ASSERT(r_id_zero, axi_rsp_i.r_valid |-> axi_rsp_i.r_id == '0)
  `PRI_ASSERT(b_id_zero, axi_rsp_i.b_valid |-> axi_rsp_i.b_id == '0)

endmodule
