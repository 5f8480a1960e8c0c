// =============================================================================
// pri_opmem_bank.sv : one operand-memory bank with arbitration
// =============================================================================

`include "pri_assert.svh"

module pri_opmem_bank
  import pri_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  opmem_req_t [NumRequesters-1:0] req_i,
    output logic       [NumRequesters-1:0] gnt_o,
    output opmem_rsp_t [NumRequesters-1:0] rsp_o,
    input  logic                           enable_i,
    input  logic                           compute_active_i,
    input  logic                           compute_window_i,
    input  logic                           clear_valid_i,
    input  logic       [    BankAddrW-1:0] clear_row_i,
    output logic                           clear_gnt_o,
    output logic                           parity_error_o,
    output logic                           parity_window_o,
    output logic                           window_fault_o,
    output logic                           window_fault_window_o
);

  // {secret tag, parity, data}. Parity covers the tag as well, so a flipped
  // tag is caught before it can let a key word out or block a public one.
  localparam int unsigned RamW = WordW + 2;

  typedef logic [NumRequesters-1:0] owner_t;

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  owner_t grant;
  owner_t out_of_window;
  logic   any_valid;
  logic   granted_fault;

  always_comb begin
    grant     = '0;
    any_valid = 1'b0;
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      if (req_i[r].valid && !any_valid && enable_i) begin
        grant[r] = 1'b1;
      end
      any_valid |= req_i[r].valid;
    end
  end

  assign gnt_o       = grant;
  assign clear_gnt_o = clear_valid_i && (!enable_i || !any_valid);

  // Compute side outside the computing window
  always_comb begin
    out_of_window = '0;
    for (int unsigned r = 0; r < NumCompute; r++) begin
      out_of_window[r] = !compute_active_i || (req_i[r].addr[OpmemAddrW-1] != compute_window_i);
    end
  end

  assign granted_fault = |(grant & out_of_window);

  // ===========================================================================
  // Winner mux
  // ===========================================================================

  logic        sel_write;
  logic        sel_key;
  logic        sel_parity;
  opmem_addr_t sel_addr;
  word_t       sel_wdata;
  owner_t      wdata_parity;

  // The array and the ALU give the parity formed where their result was
  // selected, which is stored as given, so a flip on their write-back path
  // is caught on read. Every other request's parity is formed beside the
  // arbitration and then selected, so the parity tree does not wait for
  // the grant.
  always_comb begin
    sel_write  = 1'b0;
    sel_parity = 1'b0;
    sel_addr   = '0;
    sel_wdata  = '0;
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      wdata_parity[r] = ((r == 32'(RQ_MONT)) || (r == 32'(RQ_MALU))) ?
          req_i[r].wparity : ^req_i[r].wdata;
      sel_write |= grant[r] && req_i[r].write;
      sel_parity |= grant[r] && wdata_parity[r];
      sel_addr |= grant[r] ? req_i[r].addr : '0;
      sel_wdata |= grant[r] ? req_i[r].wdata : '0;
    end
    sel_key = grant[RQ_KEY];
  end

  // ===========================================================================
  // RAM
  // ===========================================================================

  logic                 ram_req;
  logic                 ram_write;
  logic [BankAddrW-1:0] ram_addr;
  logic [     RamW-1:0] ram_wdata;
  logic [     RamW-1:0] ram_rdata;

  always_comb begin
    if (clear_gnt_o) begin
      ram_req   = 1'b1;
      ram_write = 1'b1;
      ram_addr  = clear_row_i;
      ram_wdata = '0;
    end else begin
      ram_req   = |grant && !granted_fault;
      ram_write = sel_write;
      ram_addr  = sel_addr[OpmemAddrW-1:2];
      ram_wdata = {sel_key, sel_key ^ sel_parity, sel_wdata};
    end
  end

  pri_ram_1p #(
      .Depth(BankWords),
      .Width(RamW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  // Stage 1 follows the SRAM cycle, stage 2 holds the registered read data
  owner_t read_owner_q;
  logic   read_zero_q;
  logic   read_window_q;
  owner_t rsp_owner_q;
  logic   rsp_parity_q;
  logic   rsp_secret_q;
  logic   rsp_window_q;
  word_t  rsp_data_q;
  logic   fault_q;
  logic   fault_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_owner_q   <= '0;
      read_zero_q    <= 1'b0;
      read_window_q  <= 1'b0;
      rsp_owner_q    <= '0;
      rsp_parity_q   <= 1'b0;
      rsp_secret_q   <= 1'b0;
      rsp_window_q   <= 1'b0;
      fault_q        <= 1'b0;
      fault_window_q <= 1'b0;
    end else begin
      read_owner_q   <= sel_write ? '0 : grant;
      read_zero_q    <= granted_fault;
      read_window_q  <= sel_addr[OpmemAddrW-1];
      rsp_owner_q    <= read_owner_q;
      rsp_parity_q   <= |read_owner_q && !read_zero_q && (^ram_rdata);
      rsp_secret_q   <= |read_owner_q && !read_zero_q && ram_rdata[WordW+1];
      rsp_window_q   <= read_window_q;
      fault_q        <= granted_fault;
      fault_window_q <= compute_window_i;
    end
  end

  // Read data is cleared on idle cycles so that secret words do not linger
  always_ff @(posedge clk_i) begin
    if (|read_owner_q && !read_zero_q) begin
      rsp_data_q <= ram_rdata[WordW-1:0];
    end else begin
      rsp_data_q <= '0;
    end
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  always_comb begin
    for (int unsigned r = 0; r < NumRequesters; r++) begin
      rsp_o[r].rvalid       = rsp_owner_q[r];
      rsp_o[r].rdata        = rsp_owner_q[r] ? rsp_data_q : '0;
      rsp_o[r].parity_error = rsp_owner_q[r] && rsp_parity_q;
      rsp_o[r].secret       = rsp_owner_q[r] && rsp_secret_q;
    end
  end

  assign parity_error_o        = rsp_parity_q;
  assign parity_window_o       = rsp_window_q;
  assign window_fault_o        = fault_q;
  assign window_fault_window_o = fault_window_q;

endmodule
