// =============================================================================
// pri_guard.sv : release gate, state compare and fault collection
// =============================================================================

`include "pri_assert.svh"

module pri_guard
  import pri_pkg::*;
#(
    parameter int unsigned NumUnits = 5,
    parameter int unsigned NumHalt  = 1
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Only the opcode and the window of the job are read
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t                            job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            compute_active_i,
    input fault_t                          compute_abort_i,
    input compute_done_t                   seq_done_i,
    input fault_t                          mont_fault_i,
    input opmem_fault_t                    opmem_fault_i,
    input state_chk_t    [NumStateChk-1:0] state_chk_i,
    input logic          [   NumUnits-1:0] units_idle_i,

    output logic          [NumHalt-1:0] halt_o,
    output compute_done_t               compute_done_o,
    output logic                        alarm_o
);

  typedef enum logic [1:0] {
    GD_IDLE = 2'd0,
    GD_RUN  = 2'd1,
    GD_HALT = 2'd2,
    GD_DONE = 2'd3
  } guard_state_e;

  // Halt is held this many cycles before the idle flags are trusted, so a
  // unit that has not yet seen halt cannot report a stale idle
  localparam int unsigned HaltSettle = 2;

  // ===========================================================================
  // Input stage
  // ===========================================================================

  // Every fault source and the sequencer's done are registered together, so
  // a fault and a done in the same cycle stay in the same cycle
  logic          [NumStateChk-1:0] mismatch_q;
  logic                            halt_split_q;
  logic                            active_q;
  logic                            parity_q;
  logic                            window_addr_q;
  fault_t                          mont_q;
  fault_t                          abort_q;
  compute_done_t                   seq_done_q;

  logic          [NumStateChk-1:0] mismatch;

  logic                            halt_split;
  (* keep *)logic          [    NumHalt-1:0] halt_copy_q;

  for (genvar source = 0; source < NumStateChk; source++) begin : g_compare
    assign mismatch[source] = (state_chk_i[source].value ^ state_chk_i[source].value_n) != '1;
  end

  // The halt copies share their next state, so copies that differ are a
  // flipped register, reported as a state mismatch
  assign halt_split = (|halt_copy_q) && !(&halt_copy_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_q    <= '0;
      halt_split_q  <= 1'b0;
      active_q      <= 1'b0;
      parity_q      <= 1'b0;
      window_addr_q <= 1'b0;
      mont_q        <= '0;
      abort_q       <= '0;
      seq_done_q    <= '0;
    end else begin
      mismatch_q    <= mismatch;
      halt_split_q  <= halt_split;
      active_q      <= compute_active_i;
      parity_q      <= opmem_fault_i.parity && (opmem_fault_i.window == job_i.window);
      window_addr_q <= opmem_fault_i.window_addr && (opmem_fault_i.window == job_i.window);
      mont_q        <= mont_fault_i;
      abort_q       <= compute_abort_i;
      seq_done_q    <= seq_done_i;
    end
  end

  // ===========================================================================
  // First fault
  // ===========================================================================

  logic    fault_any;
  status_e fault_status;

  logic    state_fault;

  assign state_fault = (|mismatch_q) || halt_split_q;
  assign fault_any   = state_fault || parity_q || window_addr_q || mont_q.valid || abort_q.valid;

  always_comb begin
    if (state_fault) fault_status = ST_STATE_MISMATCH;
    else if (parity_q) fault_status = ST_OPMEM_PARITY;
    else if (window_addr_q) fault_status = ST_WINDOW_ADDR;
    else if (mont_q.valid) fault_status = mont_q.status;
    else fault_status = abort_q.status;
  end

  // ===========================================================================
  // Release gate
  // ===========================================================================

  logic    needs_range;
  logic    needs_verify;
  logic    verify_first;
  status_e verify_status;
  status_e release_status;
  logic    range_passed;
  logic    verify_passed;

  // The sequencer reports the first failing check itself. The gate holds back
  // a result whose check flags are missing, with the status of the check that
  // comes first for the opcode. Unknown opcodes need both checks, so they can
  // never be released.
  always_comb begin
    needs_range   = 1'b1;
    needs_verify  = 1'b1;
    verify_first  = 1'b0;
    verify_status = ST_VERIFY_FAIL;
    case (job_i.opcode)
      OP_RSA_PUB, OP_MOD_MUL, OP_MOD_EXP, OP_MOD_INV, OP_MOD_RED: needs_verify = 1'b0;
      OP_RSA_CRT, OP_DH, OP_X25519:                               verify_status = ST_VERIFY_FAIL;
      OP_ECDSA_SIGN, OP_ECDH: begin
        verify_first  = 1'b1;
        verify_status = ST_CURVE_RECHECK;
      end
      OP_ECDSA_VERIFY: begin
        needs_range  = 1'b0;
        needs_verify = 1'b0;
      end
      default:                                                    ;
    endcase
  end

  assign range_passed  = !needs_range || (seq_done_q.range_checked && seq_done_q.range_ok);
  assign verify_passed = !needs_verify || (seq_done_q.verify_checked && seq_done_q.verify_ok);

  always_comb begin
    release_status = seq_done_q.status;
    if (seq_done_q.status == ST_OK) begin
      if (verify_first && !verify_passed) release_status = verify_status;
      else if (!range_passed) release_status = ST_RESULT_RANGE;
      else if (!verify_passed) release_status = verify_status;
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  guard_state_e                             state_q;
  guard_state_e                             state_d;
  status_e                                  captured_q;
  status_e                                  captured_d;
  logic          [$clog2(HaltSettle+1)-1:0] settle_q;
  logic          [$clog2(HaltSettle+1)-1:0] settle_d;
  compute_done_t                            done_d;
  compute_done_t                            done_q;
  logic                                     alarm_q;
  logic                                     in_job;
  logic                                     all_idle;

  assign in_job   = active_q && ((state_q == GD_IDLE) || (state_q == GD_RUN));
  assign all_idle = &units_idle_i;

  always_comb begin
    state_d       = state_q;
    captured_d    = captured_q;
    settle_d      = settle_q;
    done_d        = '0;
    done_d.status = ST_OK;

    case (state_q)
      GD_IDLE, GD_RUN: begin
        if (in_job) begin
          state_d = GD_RUN;
          if (fault_any) begin
            state_d    = GD_HALT;
            captured_d = fault_status;
            settle_d   = '0;
          end else if (seq_done_q.valid) begin
            state_d       = GD_DONE;
            done_d        = seq_done_q;
            done_d.status = release_status;
          end
        end else begin
          state_d = GD_IDLE;
        end
      end
      GD_HALT: begin
        if (settle_q != ($bits(settle_q))'(HaltSettle)) begin
          settle_d = settle_q + ($bits(settle_q))'(1'b1);
        end else if (all_idle) begin
          state_d       = GD_DONE;
          done_d.valid  = 1'b1;
          done_d.status = captured_q;
        end
      end
      GD_DONE: begin
        if (!compute_active_i) state_d = GD_IDLE;
      end
      default: state_d = GD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= GD_IDLE;
      captured_q <= ST_OK;
      settle_q   <= '0;
      done_q     <= '0;
      alarm_q    <= 1'b0;
    end else begin
      state_q    <= state_d;
      captured_q <= captured_d;
      settle_q   <= settle_d;
      done_q     <= done_d;
      alarm_q    <= alarm_q || state_fault;
    end
  end

  // Halt copies
  // Halt comes straight from a register, one copy for each group of units
  // that the top names, so that no single net reaches every unit. The copies
  // share their next state, and the keep attribute stops synthesis from
  // joining them into one flip-flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_copy_q <= '0;
    end else begin
      halt_copy_q <= {NumHalt{state_d == GD_HALT}};
    end
  end

  assign halt_o         = halt_copy_q;
  assign compute_done_o = done_q;
  assign alarm_o        = alarm_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_KNOWN(halt_known, halt_o)
  `PRI_ASSERT_KNOWN(done_known, compute_done_o)
  `PRI_ASSERT_KNOWN(alarm_known, alarm_o)
  `PRI_ASSERT(done_only_in_job, compute_done_o.valid |-> (state_q == GD_DONE))
  `PRI_ASSERT(done_is_single_pulse, compute_done_o.valid |=> !compute_done_o.valid)
  `PRI_ASSERT(halt_ends_with_done, $fell(halt_o[0]) |-> compute_done_o.valid)
  `PRI_ASSERT(halt_is_state, halt_copy_q == {NumHalt{state_q == GD_HALT}})
  `PRI_ASSERT(fault_done_after_idle, $fell(halt_o[0]) |-> $past(all_idle))

endmodule
