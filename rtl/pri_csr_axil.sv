// =============================================================================
// pri_csr_axil.sv : AXI4-Lite subordinate for the register file
// =============================================================================

`include "pri_assert.svh"

module pri_csr_axil
  import pri_pkg::*;
(
    input logic clk_i,
    // The reset gates the channel readies and disables the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  axil_req_t axil_req_i,
    output axil_rsp_t axil_rsp_o,

    // Register file write, one cycle
    output logic                 write_o,
    output logic [AxilAddrW-1:0] write_addr_o,
    output logic [AxilDataW-1:0] write_data_o,
    output logic [          3:0] write_strb_o,
    input  logic                 write_error_i,

    // Register file read, data in the same cycle
    output logic                 read_o,
    output logic [AxilAddrW-1:0] read_addr_o,
    input  logic [AxilDataW-1:0] read_data_i,
    input  logic                 read_error_i
);

  // ===========================================================================
  // Write channels
  // ===========================================================================

  // AW and W are taken independently into their own holding registers. The
  // write is performed once both are held and the previous response has
  // been taken.
  logic                 aw_held_q;
  logic [AxilAddrW-1:0] aw_addr_q;
  logic                 w_held_q;
  logic [AxilDataW-1:0] w_data_q;
  logic [          3:0] w_strb_q;
  logic                 b_valid_q;
  logic [          1:0] b_resp_q;
  logic                 aw_take;
  logic                 w_take;

  assign aw_take      = axil_req_i.aw_valid && !aw_held_q;
  assign w_take       = axil_req_i.w_valid && !w_held_q;
  assign write_o      = aw_held_q && w_held_q && !b_valid_q;
  assign write_addr_o = aw_addr_q;
  assign write_data_o = w_data_q;
  assign write_strb_o = w_strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
      b_resp_q  <= AxiRespOkay;
    end else begin
      if (aw_take) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= axil_req_i.aw_addr;
      end
      if (w_take) begin
        w_held_q <= 1'b1;
        w_data_q <= axil_req_i.w_data;
        w_strb_q <= axil_req_i.w_strb;
      end
      if (write_o) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= write_error_i ? AxiRespSlverr : AxiRespOkay;
      end else if (b_valid_q && axil_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Read channels
  // ===========================================================================

  logic                 ar_held_q;
  logic [AxilAddrW-1:0] ar_addr_q;
  logic                 r_valid_q;
  logic [AxilDataW-1:0] r_data_q;
  logic [          1:0] r_resp_q;
  logic                 ar_take;

  assign ar_take     = axil_req_i.ar_valid && !ar_held_q && !r_valid_q;
  assign read_o      = ar_held_q;
  assign read_addr_o = ar_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= AxiRespOkay;
    end else begin
      if (ar_take) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= axil_req_i.ar_addr;
      end
      if (ar_held_q) begin
        ar_held_q <= 1'b0;
        r_valid_q <= 1'b1;
        r_data_q  <= read_error_i ? '0 : read_data_i;
        r_resp_q  <= read_error_i ? AxiRespSlverr : AxiRespOkay;
      end else if (r_valid_q && axil_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Response port
  // ===========================================================================

  // Ready is gated by the reset itself, so no channel accepts a transfer
  // while the register file is in reset and an access in the first cycle
  // after release is taken at once
  always_comb begin
    axil_rsp_o          = '0;
    axil_rsp_o.aw_ready = rst_ni && !aw_held_q;
    axil_rsp_o.w_ready  = rst_ni && !w_held_q;
    axil_rsp_o.b_valid  = b_valid_q;
    axil_rsp_o.b_resp   = b_resp_q;
    axil_rsp_o.ar_ready = rst_ni && !ar_held_q && !r_valid_q;
    axil_rsp_o.r_valid  = r_valid_q;
    axil_rsp_o.r_data   = r_data_q;
    axil_rsp_o.r_resp   = r_resp_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(b_channel, axil_rsp_o.b_valid, axil_req_i.b_ready, axil_rsp_o.b_resp)
  `PRI_ASSERT_HANDSHAKE(r_channel, axil_rsp_o.r_valid, axil_req_i.r_ready, {axil_rsp_o.r_data,
                                                                            axil_rsp_o.r_resp})
  `PRI_ASSERT(one_write_at_a_time, write_o |-> !b_valid_q)
  `PRI_ASSERT(one_read_at_a_time, read_o |-> !r_valid_q)

endmodule
