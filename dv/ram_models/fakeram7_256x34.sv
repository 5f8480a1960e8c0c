// =============================================================================
// fakeram7_256x34.sv : simulation model of the 256x34 RAM macro
// =============================================================================

module fakeram7_256x34 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [33:0] wd_in,
    output logic [33:0] rd_out
);

  logic [33:0] mem[256];

  // Read data after a write is not relied on by the design, so the model
  // makes it unknown to expose any user that samples it.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
