// =============================================================================
// reset_x_tb.sv : netlist leaves reset with known control outputs
// =============================================================================

`timescale 1ns / 1ps

module reset_x_tb;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned RunCycles = 1200;
  localparam int unsigned NumRings = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ===========================================================================
  // Netlist
  // ===========================================================================

  // Every input is held idle, and the state starts unknown
  logic                s_axil_awready;
  logic                s_axil_wready;
  logic                s_axil_bvalid;
  logic [         1:0] s_axil_bresp;
  logic                s_axil_arready;
  logic                s_axil_rvalid;
  logic [        31:0] s_axil_rdata;
  logic [         1:0] s_axil_rresp;
  logic                m_axi_awvalid;
  logic [         3:0] m_axi_awid;
  logic [        63:0] m_axi_awaddr;
  logic [         7:0] m_axi_awlen;
  logic [         2:0] m_axi_awsize;
  logic [         1:0] m_axi_awburst;
  logic [         3:0] m_axi_awcache;
  logic [         2:0] m_axi_awprot;
  logic                m_axi_wvalid;
  logic [       127:0] m_axi_wdata;
  logic [        15:0] m_axi_wstrb;
  logic                m_axi_wlast;
  logic                m_axi_bready;
  logic                m_axi_arvalid;
  logic [         3:0] m_axi_arid;
  logic [        63:0] m_axi_araddr;
  logic [         7:0] m_axi_arlen;
  logic [         2:0] m_axi_arsize;
  logic [         1:0] m_axi_arburst;
  logic [         3:0] m_axi_arcache;
  logic [         2:0] m_axi_arprot;
  logic                m_axi_rready;
  logic                key_ready_o;
  logic                ent_ready_o;
  logic [NumRings-1:0] irq_ring_o;
  logic                irq_error_o;

  primrose_pka u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .s_axil_awvalid   (1'b0),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (12'h0),
      .s_axil_awprot    (3'h0),
      .s_axil_wvalid    (1'b0),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (32'h0),
      .s_axil_wstrb     (4'h0),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (1'b0),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (1'b0),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (12'h0),
      .s_axil_arprot    (3'h0),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (1'b0),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (1'b0),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (1'b0),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (1'b0),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (4'h0),
      .m_axi_bresp      (2'h0),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (1'b0),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_rvalid     (1'b0),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (4'h0),
      .m_axi_rdata      (128'h0),
      .m_axi_rresp      (2'h0),
      .m_axi_rlast      (1'b0),
      .key_valid_i      (1'b0),
      .key_ready_o      (key_ready_o),
      .key_data_i       (64'h0),
      .key_slot_i       (4'h0),
      .key_last_i       (1'b0),
      .ent_valid_i      (1'b0),
      .ent_ready_o      (ent_ready_o),
      .ent_data_i       (64'h0),
      .ent_health_fail_i(1'b0),
      .irq_ring_o       (irq_ring_o),
      .irq_error_o      (irq_error_o)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  logic [23:0] control;

  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    key_ready_o,
    ent_ready_o,
    irq_ring_o,
    irq_error_o,
    s_axil_bresp[0],
    s_axil_rresp[0]
  };

  // Checked on the falling edge, half a cycle after the registers move
  int unsigned unknown_cycles = 0;
  int unsigned checked_cycles = 0;

  task automatic check_known(string phase, int unsigned cycle);
    checked_cycles++;
    if ($isunknown(control)) begin
      unknown_cycles++;
      if (unknown_cycles <= 10) begin
        $display("unknown control output %s cycle %0d: %b", phase, cycle, control);
      end
    end
  endtask

  initial begin
    // Reset from the first edge, with every register unknown
    repeat (2) @(negedge clk);
    for (int unsigned cycle = 2; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      check_known("in reset", cycle);
    end
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
    end

    if (unknown_cycles != 0) begin
      $error("FAIL gate-reset-x: control outputs unknown in %0d of %0d cycles", unknown_cycles,
             checked_cycles);
    end else begin
      $display("PASS gate-reset-x: %0d control outputs known in %0d cycles in and after reset",
               $bits(control), checked_cycles);
    end
    $finish;
  end

endmodule
