// =============================================================================
// guard_halt_wrap.sv : revised guard with the release guard's ports
// =============================================================================

// The state pairs that the release guard does not have are tied to one
// consistent value. The guard compares a pair only with itself, so every
// consistent value gives the same compare, and the point sequencer's
// equivalence proof shows that its new pairs stay consistent.
module guard_halt_wrap
  import pri_pkg::*;
#(
    parameter int unsigned NumUnits    = 5,
    parameter int unsigned NumHalt     = 8,
    parameter int unsigned ReleaseChks = 12
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  job_t                                 job_i,
    input  logic                                 compute_active_i,
    input  fault_t                               compute_abort_i,
    input  compute_done_t                        seq_done_i,
    input  fault_t                               mont_fault_i,
    input  opmem_fault_t                         opmem_fault_i,
    input  state_chk_t    [ReleaseChks-1:0]      state_chk_i,
    input  logic          [   NumUnits-1:0]      units_idle_i,
    output logic          [    NumHalt-1:0]      halt_o,
    output compute_done_t                        compute_done_o,
    output logic                                 alarm_o
);

  state_chk_t [NumStateChk-1:0] state_chk;

  for (genvar source = 0; source < NumStateChk; source++) begin : g_pairs
    if (source < ReleaseChks) begin : g_release
      assign state_chk[source] = state_chk_i[source];
    end else begin : g_new
      assign state_chk[source] = '{value: '0, value_n: '1};
    end
  end

  pri_guard #(
      .NumUnits(NumUnits),
      .NumHalt (NumHalt)
  ) u_guard (
      .clk_i,
      .rst_ni,
      .job_i,
      .compute_active_i,
      .compute_abort_i,
      .seq_done_i,
      .mont_fault_i,
      .opmem_fault_i,
      .state_chk_i   (state_chk),
      .units_idle_i,
      .halt_o,
      .compute_done_o,
      .alarm_o
  );

endmodule
