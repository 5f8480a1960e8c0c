// =============================================================================
// pri_cmd_arb.sv : registered two-issuer command port merge
// =============================================================================

`include "pri_assert.svh"

module pri_cmd_arb #(
    parameter int unsigned Width = 8
) (
    input logic clk_i,
    // Assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Issuers, 0 the exponentiation sequencer and 1 the point sequencer
    input  logic [1:0]            valid_i,
    output logic [1:0]            ready_o,
    input  logic [1:0][Width-1:0] cmd_i,

    // Drops every held command, for a halt
    input logic flush_i,

    // Compute start and the issuer of the new job
    input logic start_i,
    input logic start_grant_i,

    output logic             valid_o,
    input  logic             ready_i,
    output logic [Width-1:0] cmd_o,
    output logic             owner_o
);

  localparam int unsigned Depth = 2;

  // Ready depends only on the grant and the queue count, both registered, so
  // neither the other issuer's valid nor the unit's ready reaches an issuer in
  // the same cycle.
  logic grant_q;
  logic grant_d;
  logic full;
  logic empty;
  logic push;
  logic take;

  assign ready_o[0] = !grant_q && !full && !flush_i;
  assign ready_o[1] = grant_q && !full && !flush_i;
  assign push       = |(valid_i & ready_o);

  // The grant moves to a waiting issuer when the holder has nothing to send
  // or has just been served, so two busy issuers alternate. At compute start
  // it goes to the issuer of the new job. Otherwise the previous job's last
  // holder would cost the first command a cycle, and private-key jobs would
  // take one cycle more after a job of the other sequencer.
  always_comb begin
    grant_d = grant_q;
    if (valid_i[!grant_q] && (!valid_i[grant_q] || push)) grant_d = !grant_q;
    if (start_i) grant_d = start_grant_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= grant_d;
    end
  end

  assign take = valid_o && ready_i;

  pri_fifo #(
      .Width(Width + 1),
      .Depth(Depth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .push_i (push),
      .data_i ({grant_q, cmd_i[grant_q]}),
      .pop_i  (take),
      .data_o ({owner_o, cmd_o}),
      .empty_o(empty),
      .full_o (full),
      /* verilator lint_off PINCONNECTEMPTY */
      // Full alone gives the room
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign valid_o = !empty && !flush_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(one_issuer_served, !(ready_o[0] && ready_o[1]))
  `PRI_ASSERT(start_when_drained, start_i |-> empty && (valid_i == '0))
  `PRI_ASSERT_HANDSHAKE(issue, valid_o, ready_i, cmd_o, clk_i, (rst_ni && !flush_i))

endmodule
