// =============================================================================
// pri_ecc_writer.sv : curve-constant writer into operand memory
// =============================================================================

module pri_ecc_writer
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  logic                           clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           req_valid_i,
    output logic                           req_ready_o,
    input  const_req_t                     req_i,
    input  logic                           cancel_i,
    output unit_done_t                     done_o,
    output curve_e                         table_curve_o,
    input  curve_info_t                    table_info_i,
    output const_e                         table_const_o,
    output logic            [    RowW-1:0] table_row_o,
    input  word_t           [NumBanks-1:0] table_data_i,
    output opmem_port_req_t                opmem_req_o,
    input  opmem_port_gnt_t                opmem_gnt_i,
    output state_chk_t                     state_chk_o
);

  `include "pri_assert.svh"

  typedef enum logic [1:0] {
    WS_IDLE  = 2'd0,
    WS_WRITE = 2'd1,
    WS_DONE  = 2'd2
  } writer_state_e;

  writer_state_e                state_q;
  writer_state_e                state_d;
  status_e                      status_q;
  status_e                      status_d;
  curve_e                       curve_q;
  logic          [    RowW-1:0] last_row_q;
  const_e                       const_q;
  logic          [    RowW-1:0] row_q;
  opmem_addr_t                  addr_q;
  logic          [NumBanks-1:0] pending_q;
  logic          [NumBanks-1:0] pending_d;
  logic          [NumBanks-1:0] pending_next;
  word_t         [NumBanks-1:0] rows_q       [2];
  logic                         front_q;

  logic                         accept;
  logic                         row_done;
  logic                         last_row;
  const_e                       next_const;
  logic          [    RowW-1:0] next_row;

  assign req_ready_o   = (state_q == WS_IDLE);
  assign accept        = req_valid_i && req_ready_o;

  // ===========================================================================
  // Table read
  // ===========================================================================

  // The table is read for the row after the one on the port, so a row's data
  // is in flops before its requests go out. It is loaded every cycle into the
  // row buffer behind the port, and a finished row only flips the buffer
  // select. The grant, which arrives late from the arbiter, then enables the
  // row pointers alone and not the data.
  assign row_done      = (pending_d == '0);
  assign last_row      = (const_q == const_e'(NumConsts - 1)) && (row_q == last_row_q);
  assign next_row      = (row_q == last_row_q) ? '0 : row_q + RowW'(1);
  assign next_const    = (row_q == last_row_q) ? const_e'(const_q + ConstW'(1)) : const_q;

  assign table_curve_o = curve_q;
  assign table_const_o = next_const;
  assign table_row_o   = next_row;

  // An idle writer takes the request's curve information and the first row
  // of its K_P from a table of its own, which synthesis reduces to one
  // constant per curve. The late curve field of the request then stays off
  // the full decode of the shared table, which reads the registered curve.
  word_t       [NumBanks-1:0] first_row;
  curve_info_t                request_info;
  curve_info_t                first_row_info;

  pri_ecc_curves u_first (
      .info_curve_i(req_i.curve),
      .info_o      (request_info),
      .row_curve_i (req_i.curve),
      .row_info_o  (first_row_info),
      .row_const_i (K_P),
      .row_index_i ('0),
      .row_o       (first_row)
  );

  // ===========================================================================
  // Sequence
  // ===========================================================================

  assign pending_d = pending_q & ~opmem_gnt_i;

  always_comb begin
    state_d  = state_q;
    status_d = status_q;
    unique case (state_q)
      WS_IDLE: begin
        if (accept) begin
          if (request_info.known) begin
            status_d = ST_OK;
            state_d  = WS_WRITE;
          end else begin
            status_d = ST_BAD_CURVE;
            state_d  = WS_DONE;
          end
        end
      end
      WS_WRITE: begin
        if (cancel_i) begin
          status_d = ST_ABORTED;
          state_d  = WS_DONE;
        end else if (row_done && last_row) begin
          state_d = WS_DONE;
        end
      end
      WS_DONE: state_d = WS_IDLE;
      default: state_d = WS_IDLE;
    endcase
  end

  always_comb begin
    if (accept && request_info.known) begin
      pending_next = '1;
    end else if ((state_q == WS_WRITE) && (cancel_i || (row_done && last_row))) begin
      pending_next = '0;
    end else if ((state_q == WS_WRITE) && row_done) begin
      pending_next = '1;
    end else begin
      pending_next = pending_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= WS_IDLE;
      status_q  <= ST_OK;
      pending_q <= '0;
    end else begin
      state_q   <= state_d;
      status_q  <= status_d;
      pending_q <= pending_next;
    end
  end

  curve_e                 curve_d;
  logic        [RowW-1:0] last_row_d;
  const_e                 const_d;
  logic        [RowW-1:0] row_d;
  opmem_addr_t            addr_d;

  always_comb begin
    curve_d    = curve_q;
    last_row_d = last_row_q;
    const_d    = const_q;
    row_d      = row_q;
    addr_d     = addr_q;
    if (accept) begin
      curve_d    = req_i.curve;
      last_row_d = RowW'((request_info.words - word_count_t'(1)) >> 2);
      const_d    = K_P;
      row_d      = '0;
      addr_d     = req_i.dest;
    end else if ((state_q == WS_WRITE) && row_done) begin
      const_d = next_const;
      row_d   = next_row;
      addr_d  = addr_q + opmem_addr_t'(NumBanks);
    end
  end

  always_ff @(posedge clk_i) begin
    curve_q    <= curve_d;
    last_row_q <= last_row_d;
    const_q    <= const_d;
    row_q      <= row_d;
    addr_q     <= addr_d;
  end

  // Row buffers
  always_ff @(posedge clk_i) begin
    if (state_q == WS_IDLE) begin
      rows_q[0] <= first_row;
      rows_q[1] <= first_row;
    end else begin
      rows_q[!front_q] <= table_data_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_q <= 1'b0;
    end else if (state_q == WS_IDLE) begin
      front_q <= 1'b0;
    end else if ((state_q == WS_WRITE) && row_done) begin
      front_q <= !front_q;
    end
  end

  // ===========================================================================
  // Operand memory port
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      opmem_req_o[lane].valid   = (state_q == WS_WRITE) && pending_q[lane] && !cancel_i;
      opmem_req_o[lane].write   = 1'b1;
      opmem_req_o[lane].addr    = addr_q | opmem_addr_t'(lane);
      opmem_req_o[lane].wdata   = rows_q[front_q][lane];
      opmem_req_o[lane].wparity = 1'b0;
    end
  end

  assign done_o.valid  = (state_q == WS_DONE);
  assign done_o.status = status_q;

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  // The row pointers have no reset and are read only outside WS_IDLE, so
  // they enter the copy masked by the state
  localparam int unsigned PointerBits = $bits(
      curve_e
  ) + 2 * RowW + $bits(
      const_e
  ) + $bits(
      opmem_addr_t
  );
  localparam int unsigned StateBits = $bits(
      writer_state_e
  ) + $bits(
      status_e
  ) + NumBanks + 1 + PointerBits;

  logic [PointerBits-1:0] pointers;
  logic [PointerBits-1:0] pointers_d;
  logic                   front_d;

  assign pointers   = (state_q == WS_IDLE) ? '0 : {curve_q, last_row_q, const_q, row_q, addr_q};
  assign pointers_d = (state_d == WS_IDLE) ? '0 : {curve_d, last_row_d, const_d, row_d, addr_d};

  always_comb begin
    front_d = front_q;
    if (state_q == WS_IDLE) begin
      front_d = 1'b0;
    end else if ((state_q == WS_WRITE) && row_done) begin
      front_d = !front_q;
    end
  end

  pri_ecc_copy #(
      .Bits      (StateBits),
      .FoldStaged(1'b1)
  ) u_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i({state_q, status_q, pending_q, front_q, pointers}),
      .next_i ({state_d, status_d, pending_next, front_d, pointers_d}),
      .chk_o  (state_chk_o)
  );

  logic unused_info;
  assign unused_info = ^{table_info_i, request_info.weierstrass, request_info.a_minus3,
                         request_info.ladder_top, first_row_info};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(req_handshake, req_valid_i, req_ready_o, req_i)
  `PRI_ASSERT(dest_aligned, accept |-> req_i.dest[1:0] == 2'b00)
  for (genvar lane = 0; lane < NumBanks; lane++) begin : g_lane_check
    `PRI_ASSERT(lane_bank, opmem_req_o[lane].valid |-> (opmem_req_o[lane].addr[1:0] == 2'(lane)))
  end

endmodule
