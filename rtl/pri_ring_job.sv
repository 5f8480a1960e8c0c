// =============================================================================
// pri_ring_job.sv : load, compute and store of one window's job
// =============================================================================

`include "pri_assert.svh"

module pri_ring_job
  import pri_pkg::*;
  import pri_ring_pkg::*;
  import pri_ecc_pkg::*;
#(
    parameter logic Window = 1'b0
) (
    input logic clk_i,
    // Assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Job start from the scheduler
    input logic        start_i,
    input ring_id_t    start_ring_i,
    input ring_entry_t start_entry_i,

    // Settings and slot state
    input logic       [           2:0]               width_i,
    input logic       [          31:0]               watchdog_limit_i,
    input logic       [  NumSlots-1:0][NumRings-1:0] grant_i,
    input slot_info_t [  NumSlots-1:0]               slot_info_i,
    input logic                                      abort_i,
    input logic                                      compute_turn_i,
    input logic                                      store_turn_i,
    input logic       [PoolLevelW-1:0]               pool_level_i,

    // DMA
    output logic     cmd_valid_o,
    output dma_cmd_t cmd_o,
    input  logic     cmd_grant_i,
    // The ring field is not needed, rsp_i is already routed by window
    /* verilator lint_off UNUSEDSIGNAL */
    input  dma_rsp_t rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     dma_cancel_o,
    input  logic     dma_busy_i,

    // Key transfer
    output logic          key_valid_o,
    input  logic          key_ready_i,
    output key_xfer_req_t key_o,
    input  unit_done_t    key_done_i,
    output logic          key_cancel_o,

    // Random-word fill
    output logic       fill_valid_o,
    input  logic       fill_ready_i,
    output fill_req_t  fill_o,
    input  unit_done_t fill_done_i,
    output logic       fill_cancel_o,

    // Curve constants
    output logic       const_valid_o,
    input  logic       const_ready_i,
    output const_req_t const_o,
    input  unit_done_t const_done_i,
    output logic       const_cancel_o,

    // Compute
    output logic          compute_start_o,
    output job_t          compute_job_o,
    output logic          compute_active_o,
    output fault_t        compute_abort_o,
    // Check flags are consumed by the guard's release gate
    /* verilator lint_off UNUSEDSIGNAL */
    input  compute_done_t compute_done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Window zeroize
    output logic zeroize_valid_o,
    input  logic zeroize_done_i,

    // Completion ring of the job's ring
    input logic        [63:0] cq_base_i,
    input ring_index_t        cq_tail_i,
    input logic               phase_i,

    output logic        complete_o,
    output status_e     complete_status_o,
    output logic        complete_failed_o,
    output ring_id_t    ring_o,
    output ring_index_t index_o,
    output logic        load_exit_o,
    output logic        compute_exit_o,
    output logic        store_exit_o,
    output job_state_e  state_o,
    output job_state_e  state_d_o
);

  // ===========================================================================
  // Job registers
  // ===========================================================================

  job_state_e state_d, state_q;
  ring_id_t                      ring_q;
  ring_entry_t                   entry_q;
  // Only the fields the load and store stages need are read
  /* verilator lint_off UNUSEDSIGNAL */
  op_info_t                      info;
  op_info_t                      info_q;
  /* verilator lint_on UNUSEDSIGNAL */
  size_bits_t                    bits;
  word_count_t                   words_q;
  logic        [            2:0] width_q;
  logic                          step_q;
  status_e                       slot_status_q;
  status_e                       status_q;
  status_e                       cause_q;
  logic                          cause_valid_q;
  field_bits_t [            2:0] in_bits;
  logic                          start_pulse_q;
  logic                          abort_sent_q;
  logic        [CycleCountW-1:0] cycles_q;
  logic                          sent_q;
  logic                          rsp_seen_q;
  status_e                       rsp_status_q;
  logic                          cancel_q;
  logic                          zero_sent_q;
  logic        [           63:0] record_addr_q;
  localparam int unsigned RecordUpperLsb = RingIndexW + 4;
  localparam int unsigned RecordHighLsb = RecordUpperLsb + (64 - RecordUpperLsb) / 2;

  logic [RingIndexW:0] record_low;
  logic                record_carry_q;
  logic                record_carry_high_q;
  logic                record_phase_q;

  // The opcode's table entry is registered with the entry, to keep its
  // decode off the command and stage paths
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) info_q <= '0;
    else if ((state_q == JS_IDLE) && start_i) info_q <= op_info(start_entry_i.opcode);
  end

  assign info = info_q;
  assign bits = job_bits(info.uses_curve, entry_q.curve, entry_q.size_bits);

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  logic active;
  logic expired;

  logic result_state;
  logic wipe_state;

  assign result_state = (state_q == JS_RESULT) || (state_q == JS_RESULT_HIGH);
  assign wipe_state = (state_q == JS_WIPE) || (state_q == JS_WIPE_HIGH);
  assign active = (state_q == JS_VALIDATE) || (state_q == JS_LOAD) || (state_q == JS_COMPUTE) ||
                  (result_state && !rsp_seen_q);

  pri_ring_watchdog u_watchdog (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (start_i),
      .limit_i  (watchdog_limit_i),
      .active_i (active),
      .expired_o(expired)
  );

  // ===========================================================================
  // Validation against the slot
  // ===========================================================================

  slot_info_t       slot;
  status_e          slot_status;
  logic       [2:0] width_clamped;
  logic       [2:0] width_limit;

  assign slot = slot_info_i[entry_q.slot];

  always_comb begin
    slot_status = ST_OK;
    if (info.uses_slot) begin
      if (!slot.loaded) slot_status = ST_SLOT_EMPTY;
      else if (!grant_i[entry_q.slot][ring_q]) slot_status = ST_SLOT_UNGRANTED;
      else if ((slot.key_type != info.key_type) ||
               (info.uses_curve ? (slot.curve != curve_e'(entry_q.curve)) :
                                  (slot.size_bits != entry_q.size_bits))) begin
        slot_status = ST_SLOT_TYPE;
      end
    end
  end

  always_comb begin
    if (width_i < 3'(WidthMin)) width_clamped = 3'(WidthMin);
    else if (width_i > 3'(WidthMax)) width_clamped = 3'(WidthMax);
    else width_clamped = width_i;
    width_limit = info.uses_curve ? curve_max_width(curve_e'(entry_q.curve)) : max_width(words_q);
  end

  // ===========================================================================
  // Load
  // ===========================================================================

  logic     load_cmd_valid;
  dma_cmd_t operand_cmd;
  logic     load_complete;
  logic     drain_complete;
  status_e  load_status;
  logic     operand_rsp;

  assign operand_rsp = rsp_i.valid && (rsp_i.kind == DK_OPERAND);

  pri_ring_load #(
      .Window(Window)
  ) u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (state_q == JS_IDLE),
      .prepare_i     (state_q == JS_VALIDATE),
      .load_i        (state_q == JS_LOAD),
      .drain_i       (state_q == JS_DRAIN),
      .ring_i        (ring_q),
      .entry_i       (entry_q),
      .info_i        (info),
      .bits_i        (bits),
      .words_i       (words_q),
      .pool_level_i  (pool_level_i),
      .cmd_valid_o   (load_cmd_valid),
      .cmd_o         (operand_cmd),
      .cmd_grant_i   (cmd_grant_i && (state_q == JS_LOAD)),
      .operand_rsp_i (operand_rsp),
      .rsp_status_i  (rsp_i.status),
      .rsp_bits_i    (rsp_i.bits),
      .dma_busy_i    (dma_busy_i),
      .key_valid_o   (key_valid_o),
      .key_ready_i   (key_ready_i),
      .key_o         (key_o),
      .key_done_i    (key_done_i),
      .key_cancel_o  (key_cancel_o),
      .fill_valid_o  (fill_valid_o),
      .fill_ready_i  (fill_ready_i),
      .fill_o        (fill_o),
      .fill_done_i   (fill_done_i),
      .fill_cancel_o (fill_cancel_o),
      .const_valid_o (const_valid_o),
      .const_ready_i (const_ready_i),
      .const_o       (const_o),
      .const_done_i  (const_done_i),
      .const_cancel_o(const_cancel_o),
      .complete_o    (load_complete),
      .drained_o     (drain_complete),
      .status_o      (load_status),
      .in_bits_o     (in_bits)
  );

  // ===========================================================================
  // Store commands
  // ===========================================================================

  dma_cmd_t            result_cmd;
  dma_cmd_t            record_cmd;
  record_t             record;

  // A signature is written as r from register 3, then s from register 4 at
  // result_addr + F. A result is wiped by writing it again from no words at
  // all, which sends zero octets over the same bytes.
  logic     [    63:0] result_high_q;
  logic                result_carry_q;
  logic     [LenW-1:0] result_len;

  assign result_len = info.uses_curve ? LenW'(curve_result_octets(
      entry_q.opcode, curve_e'(entry_q.curve)
  )) : bytes_of(
      bits
  );

  // The result regions depend only on the descriptor, so their addresses are
  // registered before the store, off the command path. The padded sizes are
  // registered in the first cycle of validation and the operand-memory
  // offset in the second. The host address of the second half of a pair
  // takes its low word in the first cycle and its high word in the second,
  // and its operand-memory address follows during the load. Every job that
  // writes a result passes both cycles and the load.
  opmem_addr_t                   result_opmem;
  opmem_addr_t                   result_opmem_q;
  opmem_addr_t                   result_high_opmem_q;
  logic        [WindowAddrW-1:0] prime_pad_q;

  assign result_opmem = {Window, result_offset(entry_q.opcode, bits)};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_high_q       <= '0;
      result_carry_q      <= 1'b0;
      result_opmem_q      <= '0;
      result_high_opmem_q <= '0;
      prime_pad_q         <= '0;
    end else if (state_q == JS_VALIDATE) begin
      prime_pad_q <= WindowAddrW'(pad4(prime_words_of(bits)));
      if (!step_q) begin
        {result_carry_q, result_high_q[31:0]} <= 33'(entry_q.result_addr[31:0]) +
            33'(pair_octets(curve_e'(entry_q.curve)));
      end else begin
        result_high_q[63:32] <= entry_q.result_addr[63:32] + 32'(result_carry_q);
        result_opmem_q <= {
          Window, result_offset_padded(entry_q.opcode, WindowAddrW'(pad4(words_q)), prime_pad_q)
        };
      end
    end else if (state_q == JS_LOAD) begin
      result_high_opmem_q <= result_opmem_q + opmem_addr_t'(pad4(words_q));
    end
  end

  always_comb begin
    result_cmd             = '0;
    result_cmd.kind        = DK_RESULT;
    result_cmd.window      = Window;
    result_cmd.ring        = ring_q;
    result_cmd.host_addr   = entry_q.result_addr;
    result_cmd.byte_len    = result_len;
    result_cmd.field_bits  = field_bits_t'(bits);
    result_cmd.field_words = 8'(words_q);
    result_cmd.opmem_addr  = result_opmem_q;
    if (info.result_pair) begin
      result_cmd.byte_len = LenW'(pair_octets(curve_e'(entry_q.curve)));
      if ((state_q == JS_RESULT_HIGH) || (state_q == JS_WIPE_HIGH)) begin
        result_cmd.host_addr  = result_high_q;
        result_cmd.opmem_addr = result_high_opmem_q;
      end
    end
    if (wipe_state) result_cmd.field_words = '0;
  end

  always_comb begin
    record               = '0;
    record.tag           = entry_q.tag;
    record.index         = 16'(entry_q.index);
    record.status        = status_q;
    record.phase         = record_phase_q;
    record.cycles        = cycles_q;
    record.ring          = 8'(ring_q);

    record_cmd           = '0;
    record_cmd.kind      = DK_RECORD;
    record_cmd.window    = Window;
    record_cmd.ring      = ring_q;
    record_cmd.host_addr = record_addr_q;
    record_cmd.byte_len  = RecordBytes;
    record_cmd.record    = record;
  end

  always_comb begin
    cmd_valid_o = 1'b0;
    cmd_o       = operand_cmd;
    if (state_q == JS_LOAD) begin
      cmd_valid_o = load_cmd_valid;
    end else if ((state_q == JS_RESULT) || (state_q == JS_RESULT_HIGH)) begin
      cmd_valid_o = !sent_q && !expired;
      cmd_o       = result_cmd;
    end else if (wipe_state) begin
      cmd_valid_o = !sent_q;
      cmd_o       = result_cmd;
    end else if (state_q == JS_RECORD) begin
      cmd_valid_o = !sent_q && !record_carry_q && !record_carry_high_q;
      cmd_o       = record_cmd;
    end
  end

  assign dma_cancel_o = (state_q == JS_DRAIN) || (result_state && cancel_q);

  // ===========================================================================
  // Job sequence
  // ===========================================================================

  logic    stop;
  status_e stop_status;
  logic    result_rsp;
  logic    record_rsp;
  logic    result_end;
  status_e result_status;
  logic    result_kept;

  assign stop        = abort_i || expired;
  assign stop_status = abort_i ? ST_ABORTED : ST_WATCHDOG;
  assign result_rsp  = rsp_i.valid && (rsp_i.kind == DK_RESULT);
  assign record_rsp  = rsp_i.valid && (rsp_i.kind == DK_RECORD);

  // Outcome of a result write, once its response is in and a cancelled write
  // has drained
  assign result_end  = rsp_seen_q && (!cancel_q || !dma_busy_i);

  always_comb begin
    if ((rsp_status_q != ST_OK) && (rsp_status_q != ST_ABORTED)) result_status = rsp_status_q;
    else if (cancel_q) result_status = ST_WATCHDOG;
    else result_status = rsp_status_q;
  end

  // The write unit decides on its zero rewrite once its last burst has been
  // answered, and answers ST_ABORTED when the cancel came before that. A
  // write answered ST_OK under a cancel was left in host memory, so the job
  // wipes it itself before the record.
  assign result_kept = cancel_q && (rsp_status_q == ST_OK);

  always_comb begin
    state_d        = state_q;
    load_exit_o    = 1'b0;
    compute_exit_o = 1'b0;
    store_exit_o   = 1'b0;

    case (state_q)
      JS_IDLE: if (start_i) state_d = JS_VALIDATE;

      JS_VALIDATE: begin
        if (stop) begin
          state_d     = JS_WAIT_COMPUTE;
          load_exit_o = 1'b1;
        end else if (step_q) begin
          if ((entry_q.status != ST_OK) || (slot_status_q != ST_OK)) begin
            state_d     = JS_WAIT_COMPUTE;
            load_exit_o = 1'b1;
          end else begin
            state_d = JS_LOAD;
          end
        end
      end

      JS_LOAD: begin
        if (stop) state_d = JS_DRAIN;
        else if (load_complete) begin
          state_d     = JS_WAIT_COMPUTE;
          load_exit_o = 1'b1;
        end
      end

      JS_DRAIN: begin
        if (drain_complete) begin
          state_d     = JS_WAIT_COMPUTE;
          load_exit_o = 1'b1;
        end
      end

      JS_WAIT_COMPUTE: begin
        if (compute_turn_i) begin
          if ((status_q == ST_OK) && !abort_i) state_d = JS_COMPUTE;
          else begin
            state_d        = JS_WAIT_STORE;
            compute_exit_o = 1'b1;
          end
        end
      end

      JS_COMPUTE: begin
        if (compute_done_i.valid) begin
          state_d        = JS_WAIT_STORE;
          compute_exit_o = 1'b1;
        end
      end

      JS_WAIT_STORE: begin
        if (store_turn_i) begin
          if ((status_q == ST_OK) && info.result) state_d = JS_RESULT;
          else state_d = JS_RECORD_ADDR;
        end
      end

      JS_RESULT: begin
        if (!sent_q && expired) state_d = JS_RECORD_ADDR;
        else if (result_end) begin
          if (result_kept) state_d = JS_WIPE;
          else if (info.result_pair && (result_status == ST_OK)) state_d = JS_RESULT_HIGH;
          else state_d = JS_RECORD_ADDR;
        end
      end

      // Both halves are wiped when s was left in host memory
      JS_RESULT_HIGH: begin
        if (!sent_q && expired) state_d = JS_WIPE;
        else if (result_end) begin
          if (result_kept) state_d = JS_WIPE_HIGH;
          else if (result_status == ST_OK) state_d = JS_RECORD_ADDR;
          else state_d = JS_WIPE;
        end
      end

      JS_WIPE_HIGH: if (rsp_seen_q) state_d = JS_WIPE;

      JS_WIPE: if (rsp_seen_q) state_d = JS_RECORD_ADDR;

      JS_RECORD_ADDR: state_d = JS_RECORD;

      JS_RECORD: if (record_rsp) state_d = JS_ZEROIZE;

      JS_ZEROIZE: begin
        if (zeroize_done_i && zero_sent_q) begin
          state_d      = JS_IDLE;
          store_exit_o = 1'b1;
        end
      end

      default: state_d = JS_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= JS_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ===========================================================================
  // Job context
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q        <= '0;
      entry_q       <= '0;
      words_q       <= word_count_t'(MinWords);
      width_q       <= 3'(WidthMin);
      step_q        <= 1'b0;
      slot_status_q <= ST_OK;
      status_q      <= ST_OK;
    end else begin
      case (state_q)
        JS_IDLE: begin
          if (start_i) begin
            ring_q   <= start_ring_i;
            entry_q  <= start_entry_i;
            step_q   <= 1'b0;
            status_q <= ST_OK;
          end
        end

        // Two cycles: size and slot checks, then the width bound
        JS_VALIDATE: begin
          step_q        <= 1'b1;
          words_q       <= words_of(bits);
          slot_status_q <= slot_status;
          if (step_q) begin
            width_q <= (width_clamped < width_limit) ? width_clamped : width_limit;
          end
          if (stop) status_q <= stop_status;
          else if (step_q && (entry_q.status != ST_OK)) status_q <= entry_q.status;
          else if (step_q) status_q <= slot_status_q;
        end

        JS_LOAD: begin
          if (stop) status_q <= stop_status;
          else if (load_complete) status_q <= load_status;
        end

        // A computed job has passed its checks and is stored even if its
        // ring is aborted while it waits for the store stage
        JS_WAIT_COMPUTE: begin
          if (abort_i && (status_q == ST_OK)) status_q <= ST_ABORTED;
        end

        JS_COMPUTE: begin
          if (compute_done_i.valid) begin
            if (cause_valid_q) status_q <= cause_q;
            else if (stop) status_q <= stop_status;
            else status_q <= compute_done_i.status;
          end
        end

        JS_RESULT, JS_RESULT_HIGH: begin
          if (!sent_q && expired) status_q <= ST_WATCHDOG;
          else if (result_end) status_q <= result_status;
        end

        JS_DRAIN, JS_WAIT_STORE, JS_WIPE, JS_WIPE_HIGH, JS_RECORD_ADDR, JS_RECORD, JS_ZEROIZE: ;
        default:                                                                               ;
      endcase
    end
  end

  // ===========================================================================
  // Compute and store progress
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_pulse_q       <= 1'b0;
      abort_sent_q        <= 1'b0;
      cause_valid_q       <= 1'b0;
      cause_q             <= ST_OK;
      cycles_q            <= '0;
      sent_q              <= 1'b0;
      rsp_seen_q          <= 1'b0;
      rsp_status_q        <= ST_OK;
      cancel_q            <= 1'b0;
      zero_sent_q         <= 1'b0;
      record_addr_q       <= '0;
      record_carry_q      <= 1'b0;
      record_carry_high_q <= 1'b0;
      record_phase_q      <= 1'b0;
    end else begin
      start_pulse_q <= (state_q == JS_WAIT_COMPUTE) && (state_d == JS_COMPUTE);

      if (state_q == JS_IDLE) begin
        cycles_q      <= '0;
        abort_sent_q  <= 1'b0;
        cause_valid_q <= 1'b0;
      end else if (state_q == JS_COMPUTE) begin
        cycles_q <= cycles_q + 1'b1;
        if (stop && !cause_valid_q && !compute_done_i.valid) begin
          cause_valid_q <= 1'b1;
          cause_q       <= stop_status;
          abort_sent_q  <= 1'b1;
        end
      end

      if (state_q != state_d) begin
        sent_q     <= 1'b0;
        rsp_seen_q <= 1'b0;
        cancel_q   <= 1'b0;
      end else begin
        if (cmd_valid_o && cmd_grant_i) sent_q <= 1'b1;
        if (result_rsp || record_rsp) rsp_seen_q <= 1'b1;
        if (result_state && sent_q && expired) cancel_q <= 1'b1;
      end

      // The status is read only while rsp_seen_q is set, so it is taken on
      // every response, without waiting for the next state.
      if (result_rsp || record_rsp) rsp_status_q <= rsp_i.status;

      zero_sent_q <= (state_q == JS_ZEROIZE) && (zero_sent_q || zeroize_valid_o);

      if (state_q == JS_RECORD_ADDR) begin
        record_addr_q <= {cq_base_i[63:RecordUpperLsb], record_low[RingIndexW-1:0], cq_base_i[3:0]};
        record_carry_q <= record_low[RingIndexW];
        record_carry_high_q <= 1'b0;
        record_phase_q <= phase_i;
      end
      if (state_q == JS_RECORD && record_carry_q) begin
        {record_carry_high_q, record_addr_q[RecordHighLsb-1:RecordUpperLsb]} <=
            {1'b0, record_addr_q[RecordHighLsb-1:RecordUpperLsb]} + 1'b1;
        record_carry_q <= 1'b0;
      end
      if (state_q == JS_RECORD && record_carry_high_q) begin
        record_addr_q[63:RecordHighLsb] <= record_addr_q[63:RecordHighLsb] + 1'b1;
        record_carry_high_q             <= 1'b0;
      end
    end
  end

  assign zeroize_valid_o = (state_q == JS_ZEROIZE) && !zero_sent_q;

  // Record address
  // The index adds into bits 15:4. A carry out of them is added to the upper
  // bits in JS_RECORD, one half a cycle, while the command is held back, so
  // no long carry chain starts at the register inputs.
  assign record_low      = {1'b0, cq_base_i[RingIndexW+3:4]} + {1'b0, cq_tail_i};

  // ===========================================================================
  // Compute port
  // ===========================================================================

  always_comb begin
    compute_job_o           = '0;
    compute_job_o.ring      = ring_q;
    compute_job_o.index     = entry_q.index;
    compute_job_o.tag       = entry_q.tag;
    compute_job_o.opcode    = opcode_e'(entry_q.opcode);
    compute_job_o.curve     = curve_e'(entry_q.curve);
    compute_job_o.slot      = entry_q.slot;
    compute_job_o.size_bits = bits;
    compute_job_o.words     = words_q;
    compute_job_o.width     = width_q;
    compute_job_o.window    = Window;
    compute_job_o.in0_bits  = in_bits[0];
    compute_job_o.in1_bits  = in_bits[1];
    compute_job_o.in2_bits  = in_bits[2];
  end

  assign compute_start_o = start_pulse_q;
  assign compute_active_o = (state_q == JS_COMPUTE);
  assign compute_abort_o.valid  = (state_q == JS_COMPUTE) && stop && !abort_sent_q &&
                                  !compute_done_i.valid;
  assign compute_abort_o.status = stop_status;

  // ===========================================================================
  // Completion
  // ===========================================================================

  assign complete_o = (state_q == JS_RECORD) && record_rsp;
  assign complete_status_o = status_q;
  assign complete_failed_o = rsp_i.status != ST_OK;
  assign ring_o = ring_q;
  assign index_o = entry_q.index;
  assign state_o = state_q;
  assign state_d_o = state_d;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(result_opmem_current,
              (result_state || wipe_state) |-> (result_opmem_q == result_opmem))
  `PRI_ASSERT(
      result_high_opmem_current,
      (state_q == JS_RESULT_HIGH) |-> (result_high_opmem_q == result_opmem + opmem_addr_t'(pad4(
      words_q))))
  `PRI_ASSERT(
      result_high_current,
      (state_q == JS_RESULT_HIGH) |-> (result_high_q == entry_q.result_addr + 64'(pair_octets(
      curve_e'(entry_q.curve)))))
  `PRI_ASSERT(start_only_when_idle, start_i |-> state_q == JS_IDLE)
  `PRI_ASSERT(info_matches_entry, info_q == op_info(entry_q.opcode))
  `PRI_ASSERT(result_rsp_expected, result_rsp |-> (result_state || wipe_state) && sent_q)
  `PRI_ASSERT(record_rsp_expected, record_rsp |-> (state_q == JS_RECORD) && sent_q)
  `PRI_ASSERT(done_only_in_compute, compute_done_i.valid |-> state_q == JS_COMPUTE)
  `PRI_ASSERT(no_load_cmd_outside_load,
              (cmd_valid_o && (cmd_o.kind == DK_OPERAND)) |-> state_q == JS_LOAD)
  `PRI_ASSERT(failed_job_no_result, result_state |-> status_q == ST_OK)
  `PRI_ASSERT(wipe_only_after_failure, wipe_state |-> status_q != ST_OK)
  `PRI_ASSERT(no_cancel_during_wipe, wipe_state |-> !dma_cancel_o)
  `PRI_ASSERT(high_wipe_of_pair, (state_q == JS_WIPE_HIGH) |-> info.result_pair)

  // Result halves answered ST_OK and not wiped since, kept for checking only
`ifndef PRI_NO_ASSERT
  logic [1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (state_q == JS_IDLE) begin
      written_q <= '0;
    end else if (result_rsp) begin
      if ((state_q == JS_RESULT) && (rsp_i.status == ST_OK)) written_q[0] <= 1'b1;
      if ((state_q == JS_RESULT_HIGH) && (rsp_i.status == ST_OK)) written_q[1] <= 1'b1;
      if (state_q == JS_WIPE) written_q[0] <= 1'b0;
      if (state_q == JS_WIPE_HIGH) written_q[1] <= 1'b0;
    end
  end

  `PRI_ASSERT(
      failed_job_leaves_no_result,
      (cmd_valid_o && (cmd_o.kind == DK_RECORD) && (status_q != ST_OK)) |-> (written_q == '0))
`endif

endmodule
