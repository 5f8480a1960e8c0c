// =============================================================================
// pri_ring_watchdog.sv : per-job active cycle limit
// =============================================================================

`include "pri_assert.svh"

module pri_ring_watchdog (
    input logic clk_i,
    // Assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic        start_i,
    input  logic [31:0] limit_i,
    input  logic        active_i,
    output logic        expired_o
);

  logic        enabled_q;
  logic [31:0] last_q;
  logic [31:0] count_q;
  logic        fired_q;
  logic        hit;

  // The job expires in its limit-th active cycle. A limit of zero disables it.
  // The count starts at one, so the limit is compared as it is written.
  assign hit       = active_i && !fired_q && enabled_q && (count_q == last_q);
  assign expired_o = hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
      last_q    <= '0;
      count_q   <= '0;
      fired_q   <= 1'b0;
    end else if (start_i) begin
      enabled_q <= (limit_i != '0);
      last_q    <= limit_i;
      count_q   <= 32'd1;
      fired_q   <= 1'b0;
    end else begin
      if (active_i && !fired_q) count_q <= count_q + 1'b1;
      if (hit) fired_q <= 1'b1;
    end
  end

  `PRI_ASSERT(fires_once, expired_o |=> !expired_o)

endmodule
