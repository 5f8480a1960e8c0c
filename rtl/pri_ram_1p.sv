// =============================================================================
// pri_ram_1p.sv : one-port RAM wrapper, macros or flops
// =============================================================================

module pri_ram_1p #(
    parameter  int unsigned Depth = 512,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             write_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // Synthesis defines PRI_USE_MACROS and gets macros for every array above
  // 4,096 bits. Lint and the unit tests may leave it out and run a plain
  // array with the same read timing.
`ifdef PRI_USE_MACROS
  localparam int unsigned FlopBitsMax = 4096;
  localparam bit UseMacros = (Depth * Width > FlopBitsMax);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flop

    // =========================================================================
    // Flop array
    // =========================================================================

    // Entries are rounded up to a power of two so that every address reads a
    // defined word in simulation and in the netlist alike.
    logic [Width-1:0] mem_q   [2**AddrW];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && write_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !write_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

`ifdef PRI_USE_MACROS
  if (UseMacros) begin : g_macro

    // =========================================================================
    // Macro array
    // =========================================================================

    // Arrays are tiled from fakeram7_256x34. Two columns hold a 65-bit key
    // word or a 66-bit bank word with no write mask, in less area than a
    // 64-bit macro with the side bits in flops.
    localparam int unsigned MacroDepth = 256;
    localparam int unsigned MacroWidth = 34;
    localparam int unsigned MacroAddrW = 8;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Columns * MacroWidth;

    logic [      PadW-1:0] wdata_pad;
    logic [      PadW-1:0] row_rdata  [Rows];
    logic [MacroAddrW-1:0] macro_addr;

    assign wdata_pad = PadW'(wdata_i);

    if (AddrW >= MacroAddrW) begin : g_addr_trim
      assign macro_addr = addr_i[MacroAddrW-1:0];
    end else begin : g_addr_pad
      assign macro_addr = MacroAddrW'(addr_i);
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_en;
      if (Rows > 1) begin : g_select
        assign row_en = req_i && (RowW'(addr_i >> MacroAddrW) == RowW'(row));
      end else begin : g_only
        assign row_en = req_i;
      end

      for (genvar column = 0; column < Columns; column++) begin : g_col
        fakeram7_256x34 u_macro (
            .clk    (clk_i),
            .ce_in  (row_en),
            .we_in  (write_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[column*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
        );
      end
    end

    // Read row for the output mux. The pad bits of the last column are
    // written as zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PadW-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    if (Rows > 1) begin : g_row_mux
      logic [RowW-1:0] row_sel;
      logic [RowW-1:0] row_sel_q;

      assign row_sel = RowW'(addr_i >> MacroAddrW);

      always_ff @(posedge clk_i) begin
        if (req_i && !write_i) begin
          row_sel_q <= row_sel;
        end
      end

      assign rdata_pad = row_rdata[row_sel_q];
    end else begin : g_one_row
      assign rdata_pad = row_rdata[0];
    end

    assign rdata_o = rdata_pad[Width-1:0];

  end
`endif

endmodule
