// =============================================================================
// pri_opmem.sv : operand memory, four banks and window clear
// =============================================================================

`include "pri_assert.svh"

module pri_opmem
  import pri_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  opmem_port_req_t [NumRequesters-1:0] req_i,
    output opmem_port_gnt_t [NumRequesters-1:0] gnt_o,
    output opmem_port_rsp_t [NumRequesters-1:0] rsp_o,
    input  logic                                compute_active_i,
    input  logic                                compute_window_i,
    input  logic                                zeroize_valid_i,
    input  logic                                zeroize_window_i,
    output logic                                zeroize_done_o,
    output logic                                sweep_done_o,
    output opmem_fault_t                        fault_o
);

  localparam int unsigned WindowRowW = BankAddrW - 1;

  typedef logic [BankAddrW-1:0] row_t;

  // ===========================================================================
  // Window clear engine
  // ===========================================================================

  // One engine serves both the reset sweep (rows 0 to 511 of every bank) and
  // a window zeroize (rows of one window). Each bank advances on its own,
  // because the engine only takes cycles that no requester wants.
  logic [NumBanks-1:0] clear_active_q;
  logic [NumBanks-1:0] clear_active_d;
  row_t [NumBanks-1:0] clear_row_q;
  row_t [NumBanks-1:0] clear_row_d;
  row_t                clear_last_q;
  row_t                clear_last_d;
  logic [NumBanks-1:0] clear_gnt;
  logic                sweep_done_q;
  logic                sweep_done_d;
  logic                zeroize_done_q;
  logic                zeroize_done_d;
  logic                pending_q;
  logic                pending_d;
  logic                pending_window_q;
  logic                pending_window_d;
  logic                clear_end;
  logic                zeroize_start;

  assign clear_end     = |clear_active_q && !(|clear_active_d);
  assign zeroize_start = !(|clear_active_q) && (pending_q || zeroize_valid_i);

  always_comb begin
    clear_active_d   = clear_active_q;
    clear_row_d      = clear_row_q;
    clear_last_d     = clear_last_q;
    pending_d        = pending_q;
    pending_window_d = pending_window_q;

    // Advance per bank
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (clear_gnt[b]) begin
        if (clear_row_q[b] == clear_last_q) begin
          clear_active_d[b] = 1'b0;
        end else begin
          clear_row_d[b] = clear_row_q[b] + row_t'(1'b1);
        end
      end
    end

    // Queue a request that arrives while the engine is busy
    if (zeroize_valid_i && |clear_active_q) begin
      pending_d        = 1'b1;
      pending_window_d = zeroize_window_i;
    end

    // Start
    if (zeroize_start) begin
      clear_active_d = '1;
      pending_d      = 1'b0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        clear_row_d[b] = {pending_q ? pending_window_q : zeroize_window_i, WindowRowW'(0)};
      end
      clear_last_d = {pending_q ? pending_window_q : zeroize_window_i, {WindowRowW{1'b1}}};
    end
  end

  assign sweep_done_d   = sweep_done_q || clear_end;
  assign zeroize_done_d = sweep_done_q && clear_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_active_q   <= '1;
      clear_row_q      <= '0;
      clear_last_q     <= '1;
      sweep_done_q     <= 1'b0;
      zeroize_done_q   <= 1'b0;
      pending_q        <= 1'b0;
      pending_window_q <= 1'b0;
    end else begin
      clear_active_q   <= clear_active_d;
      clear_row_q      <= clear_row_d;
      clear_last_q     <= clear_last_d;
      sweep_done_q     <= sweep_done_d;
      zeroize_done_q   <= zeroize_done_d;
      pending_q        <= pending_d;
      pending_window_q <= pending_window_d;
    end
  end

  assign sweep_done_o   = sweep_done_q;
  assign zeroize_done_o = zeroize_done_q;

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [NumBanks-1:0] parity_error;
  logic [NumBanks-1:0] parity_window;
  logic [NumBanks-1:0] window_fault;
  logic [NumBanks-1:0] window_fault_window;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    opmem_req_t [NumRequesters-1:0] bank_req;
    logic       [NumRequesters-1:0] bank_gnt;
    opmem_rsp_t [NumRequesters-1:0] bank_rsp;

    for (genvar r = 0; r < NumRequesters; r++) begin : g_lane
      assign bank_req[r] = req_i[r][b];
      assign gnt_o[r][b] = bank_gnt[r];
      assign rsp_o[r][b] = bank_rsp[r];
    end

    pri_opmem_bank u_bank (
        .clk_i                (clk_i),
        .rst_ni               (rst_ni),
        .req_i                (bank_req),
        .gnt_o                (bank_gnt),
        .rsp_o                (bank_rsp),
        .enable_i             (sweep_done_q),
        .compute_active_i     (compute_active_i),
        .compute_window_i     (compute_window_i),
        .clear_valid_i        (clear_active_q[b]),
        .clear_row_i          (clear_row_q[b]),
        .clear_gnt_o          (clear_gnt[b]),
        .parity_error_o       (parity_error[b]),
        .parity_window_o      (parity_window[b]),
        .window_fault_o       (window_fault[b]),
        .window_fault_window_o(window_fault_window[b])
    );
  end

  // ===========================================================================
  // Faults
  // ===========================================================================

  // A window fault names the computing window. A parity error in the same
  // cycle on the other window is still seen by its reader in rsp.parity_error.
  logic fault_window;

  always_comb begin
    fault_window = 1'b0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (parity_error[b]) begin
        fault_window = parity_window[b];
      end
    end
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (window_fault[b]) begin
        fault_window = window_fault_window[b];
      end
    end
  end

  assign fault_o.parity      = |parity_error;
  assign fault_o.window_addr = |window_fault;
  assign fault_o.window      = fault_window;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The assertion macros sample rst_ni in disable iff, which Verilator counts
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */

  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    logic [NumRequesters-1:0] bank_gnt;
    logic [   NumCompute-1:0] bank_valid;

    for (genvar r = 0; r < NumRequesters; r++) begin : g_req
      assign bank_gnt[r] = gnt_o[r][b];

      `PRI_ASSERT(lane_addresses_bank, req_i[r][b].valid |-> (int'(req_i[r][b].addr[1:0]) == b))
      `PRI_ASSERT(read_returns_in_two,
                  (gnt_o[r][b] && !req_i[r][b].write) |-> ##OpmemReadLat rsp_o[r][b].rvalid)
      `PRI_ASSERT(rvalid_follows_grant,
                  rsp_o[r][b].rvalid |-> $past(gnt_o[r][b] && !req_i[r][b].write, OpmemReadLat))
      `PRI_ASSERT(grant_is_for_valid, gnt_o[r][b] |-> req_i[r][b].valid)
    end

    for (genvar r = 0; r < NumCompute; r++) begin : g_compute
      assign bank_valid[r] = req_i[r][b].valid;

      if (r == 0) begin : g_first
        `PRI_ASSERT(compute_never_waits, (sweep_done_o && bank_valid[r]) |-> bank_gnt[r])
      end else begin : g_later
        `PRI_ASSERT(compute_never_waits,
                    (sweep_done_o && bank_valid[r] && !(|bank_valid[r-1:0])) |-> bank_gnt[r])
      end
    end

    `PRI_ASSERT(one_grant_per_bank, $onehot0(bank_gnt))
    `PRI_ASSERT(no_grant_in_sweep, !sweep_done_o |-> (bank_gnt == '0))
  end

  `PRI_ASSERT(sweep_done_stays, sweep_done_o |=> sweep_done_o)
  `PRI_ASSERT(one_zeroize_at_a_time,
              zeroize_valid_i |-> !pending_q && !(sweep_done_q && |clear_active_q))

endmodule
