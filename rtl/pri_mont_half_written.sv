// =============================================================================
// pri_mont_half_written.sv : written columns of the last passes
// =============================================================================

`include "pri_assert.svh"

module pri_mont_half_written
  import pri_mont_pkg::*;
#(
    parameter int unsigned BlockDigits = 4,
    parameter int unsigned Lanes       = 8,
    parameter int unsigned CycleW      = 7
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wipe_i,
    // pass of the sequencer
    input  logic              mn_phase_i,
    input  logic              mn_pass_i,
    input  logic              first_block_i,
    input  logic              last_block_i,
    input  logic [CycleW-1:0] cycle_i,
    input  logic [CycleW-1:0] ahead_i,
    input  logic [CycleW-1:0] pass_cycles_i,
    input  logic [CycleW-1:0] operand_cycles_i,
    input  logic              b_ready_i,
    input  logic              ahead_a_ready_i,
    // grants and the tail after the last operand cycle
    input  logic              a_grant_i,
    input  logic [CycleW-1:0] a_cycle_i,
    input  logic              mn_grant_i,
    input  logic              tail_start_i,
    output logic              ahead_ok_o,
    output logic              columns_ready_o
);

  localparam int unsigned K = BlockDigits;
  localparam int unsigned Groups = Lanes / BlockDigits;
  localparam int unsigned ReadsPerBlock = K / Groups;
  // A pass cycle can read the columns of a cycle issued this many cycles
  // before it, through the write bypass of the running sum
  localparam int unsigned ReadyLat = column_latency(2 * K + 2, 3);

  logic [ReadyLat-2:0] a_pulse_q;
  logic [ReadyLat-2:0] mn_pulse_q;
  logic [  CycleW-1:0] a_written_q;
  logic [  CycleW-1:0] mn_written_q;
  logic [  CycleW-1:0] tail_left_q;
  logic                tail_mn_q;
  logic                a_tail;
  logic                mn_tail;

  assign a_tail  = tail_left_q != '0 && !tail_mn_q;
  assign mn_tail = tail_left_q != '0 && tail_mn_q;

  // ===========================================================================
  // Tail and written counts
  // ===========================================================================

  // Tail cycles follow the last operand cycle back to back, as if issued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_left_q <= '0;
      tail_mn_q   <= 1'b0;
    end else if (wipe_i) begin
      tail_left_q <= '0;
      tail_mn_q   <= 1'b0;
    end else if (tail_start_i) begin
      tail_left_q <= pass_cycles_i - operand_cycles_i;
      tail_mn_q   <= mn_grant_i;
    end else if (tail_left_q != '0) begin
      tail_left_q <= tail_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_pulse_q    <= '0;
      mn_pulse_q   <= '0;
      a_written_q  <= '0;
      mn_written_q <= '0;
    end else if (wipe_i) begin
      a_pulse_q    <= '0;
      mn_pulse_q   <= '0;
      a_written_q  <= '0;
      mn_written_q <= '0;
    end else begin
      a_pulse_q  <= (ReadyLat - 1)'({a_pulse_q, a_grant_i || a_tail});
      mn_pulse_q <= (ReadyLat - 1)'({mn_pulse_q, mn_grant_i || mn_tail});
      if (a_grant_i && a_cycle_i == '0) begin
        a_written_q <= '0;
      end else if (a_pulse_q[ReadyLat-2]) begin
        a_written_q <= a_written_q + 1'b1;
      end
      if (mn_grant_i && cycle_i == '0) begin
        mn_written_q <= '0;
      end else if (mn_pulse_q[ReadyLat-2]) begin
        mn_written_q <= mn_written_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Readiness
  // ===========================================================================

  // The next A pass reads words Groups*c up, which the M*N pass wrote from
  // its column K more, in cycle c + K/Groups, or in the last cycle of the
  // pass if that comes first. The two compares stand side by side rather
  // than behind the lesser of the two counts, to keep the requests shallow.
  logic mn_written_all;

  assign mn_written_all = mn_written_q >= pass_cycles_i;

  always_comb begin
    logic mn_written_row;
    mn_written_row = (CycleW + 1)'(mn_written_q) >= (CycleW + 1)'(32'(cycle_i) + ReadsPerBlock + 1);
    // Once the next A pass has begun, every A cycle of this block is written
    if (mn_phase_i) begin
      columns_ready_o = a_written_q > cycle_i || ahead_i != '0;
    end else begin
      columns_ready_o = first_block_i || mn_written_all || mn_written_row;
    end
  end

  // The next block's A cycles that give its low columns issue during the M*N
  // pass as soon as the columns they read are written, so that its quotient
  // starts before the M*N pass ends. They go ahead of the M*N cycles of their
  // own context, and the rest of the A pass follows the M*N pass.
  always_comb begin
    logic mn_written_row;
    mn_written_row = (CycleW + 1)'(mn_written_q) >= (CycleW + 1)'(32'(ahead_i) + ReadsPerBlock + 1);
    ahead_ok_o = mn_pass_i && !last_block_i && b_ready_i && ahead_a_ready_i &&
        32'(ahead_i) <= (K - 1) / Groups && ahead_i < operand_cycles_i &&
        (mn_written_all || mn_written_row);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(SeqPassStartDrained, !(a_grant_i && a_cycle_i == '0) || a_pulse_q == '0)
  `PRI_ASSERT(SeqMnStartDrained, !(mn_grant_i && mn_pass_i && cycle_i == '0) || mn_pulse_q == '0)
  // The M*N cycles stop checking the A columns once the next A pass begins
  `PRI_ASSERT(SeqAheadWritten,
              !(a_grant_i && ahead_ok_o && ahead_i == '0) || a_written_q == pass_cycles_i)

endmodule
