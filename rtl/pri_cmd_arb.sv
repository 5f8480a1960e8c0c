// =============================================================================
// pri_cmd_arb.sv : two-issuer command port merge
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

  // The grant holder is served when it offers a command, and the other
  // issuer when the holder offers none, so a command that finds the holder
  // idle loses no cycle here. Ready depends on the registered grant, the
  // queue count and the holder's valid, never on the unit's ready.
  logic             grant_q;
  logic             grant_d;
  logic             select;
  logic             full;
  logic             empty;
  logic             served;
  logic             push;
  logic             pop;
  logic             take;
  logic             queue_owner;
  logic [Width-1:0] queue_cmd;

  assign select     = valid_i[grant_q] ? grant_q : !grant_q;
  assign ready_o[0] = !select && !full && !flush_i;
  assign ready_o[1] = select && !full && !flush_i;
  assign served     = |(valid_i & ready_o);

  // The grant moves to a waiting issuer when the holder has nothing to send
  // or has just been served, so two busy issuers alternate. At compute start
  // it goes to the issuer of the new job. Otherwise the previous job's last
  // holder would cost the first command a cycle, and private-key jobs would
  // take one cycle more after a job of the other sequencer.
  always_comb begin
    grant_d = grant_q;
    if (valid_i[!grant_q] && (!valid_i[grant_q] || served)) grant_d = !grant_q;
    if (start_i) grant_d = start_grant_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= grant_d;
    end
  end

  // Queue bypass
  // A command served while the queue is empty goes straight to the unit and
  // is queued only when the unit refuses it. This saves a cycle on every
  // dependent command, and the unit's inputs gain one multiplexer level
  // after the issuers' command registers.
  assign take    = valid_o && ready_i;
  assign push    = served && !(empty && ready_i);
  assign pop     = take && !empty;
  assign valid_o = (!empty || served) && !flush_i;
  assign cmd_o   = empty ? cmd_i[select] : queue_cmd;
  assign owner_o = empty ? select : queue_owner;

  pri_fifo #(
      .Width(Width + 1),
      .Depth(Depth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .push_i (push),
      .data_i ({select, cmd_i[select]}),
      .pop_i  (pop),
      .data_o ({queue_owner, queue_cmd}),
      .empty_o(empty),
      .full_o (full),
      /* verilator lint_off PINCONNECTEMPTY */
      // Full alone gives the room
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(one_issuer_served, !(ready_o[0] && ready_o[1]))
  `PRI_ASSERT(start_when_drained, start_i |-> empty && (valid_i == '0))
  `PRI_ASSERT_HANDSHAKE(issue, valid_o, ready_i, cmd_o, clk_i, (rst_ni && !flush_i))

endmodule
