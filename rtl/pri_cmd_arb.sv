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

  // A queue entry is the command with its issuer on top
  localparam int unsigned EntryW = Width + 1;
  localparam int unsigned SliceW = 16;
  localparam int unsigned NumSlices = (EntryW + SliceW - 1) / SliceW;

  // The grant and the queue's empty flag have a kept copy for each slice of
  // 16 entry bits, so no select net of the output or of the queue writes
  // spans the whole command. Copy 0 also drives the handshake.
  (* keep *)logic [NumSlices-1:0] turn_q;
  (* keep *)logic [NumSlices-1:0] bypass_q;

  logic                 grant_d;
  logic [NumSlices-1:0] pick;
  logic                 select;
  logic                 full;
  logic                 empty;
  logic                 served;
  logic                 push;
  logic                 pop;
  logic                 take;

  // ===========================================================================
  // Grant
  // ===========================================================================

  // The grant holder is served when it offers a command, and the other
  // issuer when the holder offers none, so a command that finds the holder
  // idle loses no cycle here. Ready depends on the registered grant, the
  // queue count and the holder's valid, never on the unit's ready.
  always_comb begin
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      pick[slice] = turn_q[slice] ? valid_i[1] : !valid_i[0];
    end
  end

  assign select     = pick[0];
  assign ready_o[0] = !select && !full && !flush_i;
  assign ready_o[1] = select && !full && !flush_i;
  assign served     = |(valid_i & ready_o);

  // The grant moves to a waiting issuer when the holder has nothing to send
  // or has just been served, so two busy issuers alternate. At compute start
  // it goes to the issuer of the new job. Otherwise the previous job's last
  // holder would cost the first command a cycle, and private-key jobs would
  // take one cycle more after a job of the other sequencer.
  always_comb begin
    grant_d = turn_q[0];
    if (valid_i[!turn_q[0]] && (!valid_i[turn_q[0]] || served)) grant_d = !turn_q[0];
    if (start_i) grant_d = start_grant_i;
  end

  // ===========================================================================
  // Queue
  // ===========================================================================

  // A command served while the queue is empty goes straight to the unit and
  // is queued only when the unit refuses it. This saves a cycle on every
  // dependent command, and the unit's inputs gain one multiplexer level
  // after the issuers' command registers.
  logic [       1:0] count_q;
  logic [       1:0] count_d;
  logic [EntryW-1:0] head_q;
  logic [EntryW-1:0] tail_q;
  logic [EntryW-1:0] entry_in  [2];
  logic [EntryW-1:0] incoming;
  logic [EntryW-1:0] entry_out;

  assign empty       = bypass_q[0];
  assign full        = count_q[1];
  assign take        = valid_o && ready_i;
  assign push        = served && !(empty && ready_i);
  assign pop         = take && !empty;
  assign valid_o     = (!empty || served) && !flush_i;

  assign entry_in[0] = {1'b0, cmd_i[0]};
  assign entry_in[1] = {1'b1, cmd_i[1]};

  always_comb begin
    for (int unsigned index = 0; index < EntryW; index++) begin
      incoming[index]  = pick[index/SliceW] ? entry_in[1][index] : entry_in[0][index];
      entry_out[index] = bypass_q[index/SliceW] ? incoming[index] : head_q[index];
    end
  end

  assign cmd_o   = entry_out[Width-1:0];
  assign owner_o = entry_out[Width];

  always_comb begin
    count_d = count_q;
    if (flush_i) begin
      count_d = '0;
    end else if (push && !pop) begin
      count_d = count_q + 2'd1;
    end else if (pop && !push) begin
      count_d = count_q - 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q   <= '0;
      bypass_q <= '1;
      count_q  <= '0;
    end else begin
      turn_q   <= {NumSlices{grant_d}};
      bypass_q <= {NumSlices{count_d == '0}};
      count_q  <= count_d;
    end
  end

  // The head takes the incoming command in every cycle the queue is empty
  // and the next entry whenever the unit is ready, and the tail takes it
  // in every cycle the queue holds one entry. Each write that the count
  // does not cover is never read.
  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < EntryW; index++) begin
      if (bypass_q[index/SliceW] || ready_i) begin
        head_q[index] <= full ? tail_q[index] : incoming[index];
      end
    end
    if (count_q[0]) begin
      tail_q <= incoming;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(one_issuer_served, !(ready_o[0] && ready_o[1]))
  `PRI_ASSERT(start_when_drained, start_i |-> empty && (valid_i == '0))
  `PRI_ASSERT(copies_agree,
              (turn_q == {NumSlices{turn_q[0]}}) && (bypass_q == {NumSlices{count_q == '0}}))
  `PRI_ASSERT(count_in_range, count_q <= 2'd2)
  `PRI_ASSERT_HANDSHAKE(issue, valid_o, ready_i, cmd_o, clk_i, (rst_ni && !flush_i))

endmodule
