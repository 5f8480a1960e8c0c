// =============================================================================
// fv_ring.sv : ring manager job accounting proof harness
// =============================================================================

`include "pri_assert.svh"

module fv_ring
  import pri_pkg::*;
  import pri_ring_pkg::*;
  import pri_ecc_pkg::*;
(
    input logic clk_i,
    // The assertions also sample the reset synchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Registers
    input ring_cfg_t   [NumRings-1:0] ring_cfg_i,
    input ring_ctrl_t  [NumRings-1:0] ring_ctrl_i,
    input global_cfg_t                global_cfg_i,
    input logic                       engine_ready_i,
    input slot_info_t  [NumSlots-1:0] slot_info_i,

    // DMA model choices
    input logic               dma_ready_i,
    input logic               read_step_i,
    input logic               write_step_i,
    input status_e            dma_status_i,
    input field_bits_t        dma_bits_i,
    input logic       [127:0] beat_data_i,

    // Key, fill, constant, compute and zeroize model choices
    input logic                           key_ready_i,
    input logic                           key_step_i,
    input status_e                        key_status_i,
    input logic                           fill_ready_i,
    input logic                           fill_step_i,
    input status_e                        fill_status_i,
    input logic                           const_ready_i,
    input logic                           const_step_i,
    input status_e                        const_status_i,
    input logic          [PoolLevelW-1:0] pool_level_i,
    input logic                           compute_step_i,
    input compute_done_t                  compute_done_i,
    input logic                           zeroize_step_i
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned NumJobs = 2;

  typedef struct packed {
    dma_kind_e kind;
    logic      window;
    ring_id_t  ring;
  } dma_entry_t;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  ring_status_t  [NumRings-1:0] ring_status;
  logic                         dma_cmd_valid;
  logic                         dma_cmd_ready;
  dma_rsp_t                     dma_rsp;
  desc_beat_t                   desc_beat;
  logic          [         1:0] dma_busy;
  logic                         key_valid;
  logic                         key_ready;
  unit_done_t                   key_done;
  logic                         fill_valid;
  logic                         fill_ready;
  unit_done_t                   fill_done;
  logic                         const_valid;
  logic                         const_ready;
  unit_done_t                   const_done;
  logic                         compute_start;
  compute_done_t                compute_done;
  logic                         zeroize_valid;
  logic                         zeroize_done;

  // Outputs the job accounting does not observe, beyond the command kind
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [NumRings-1:0] ring_event;
  err_event_t                   err_event;
  dma_cmd_t                     dma_cmd;
  logic          [         1:0] dma_cancel;
  key_xfer_req_t                key_req;
  logic                         key_cancel;
  fill_req_t                    fill_req;
  logic                         fill_cancel;
  const_req_t                   const_req;
  logic                         const_cancel;
  job_t                         compute_job;
  logic                         compute_active;
  logic                         compute_window;
  fault_t                       compute_abort;
  logic                         zeroize_window;
  state_chk_t                   state_chk;
  /* verilator lint_on UNUSEDSIGNAL */

  pri_ring u_ring (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ring_cfg_i       (ring_cfg_i),
      .ring_ctrl_i      (ring_ctrl_i),
      .ring_status_o    (ring_status),
      .ring_event_o     (ring_event),
      .err_event_o      (err_event),
      .global_cfg_i     (global_cfg_i),
      .engine_ready_i   (engine_ready_i),
      .slot_info_i      (slot_info_i),
      .dma_cmd_valid_o  (dma_cmd_valid),
      .dma_cmd_ready_i  (dma_cmd_ready),
      .dma_cmd_o        (dma_cmd),
      .dma_rsp_i        (dma_rsp),
      .desc_beat_i      (desc_beat),
      .dma_cancel_o     (dma_cancel),
      .dma_busy_i       (dma_busy),
      .key_xfer_valid_o (key_valid),
      .key_xfer_ready_i (key_ready),
      .key_xfer_o       (key_req),
      .key_xfer_done_i  (key_done),
      .key_xfer_cancel_o(key_cancel),
      .fill_valid_o     (fill_valid),
      .fill_ready_i     (fill_ready),
      .fill_o           (fill_req),
      .fill_done_i      (fill_done),
      .fill_cancel_o    (fill_cancel),
      .pool_level_i     (pool_level_i),
      .const_valid_o    (const_valid),
      .const_ready_i    (const_ready),
      .const_o          (const_req),
      .const_done_i     (const_done),
      .const_cancel_o   (const_cancel),
      .compute_start_o  (compute_start),
      .compute_job_o    (compute_job),
      .compute_active_o (compute_active),
      .compute_window_o (compute_window),
      .compute_abort_o  (compute_abort),
      .compute_done_i   (compute_done),
      .zeroize_valid_o  (zeroize_valid),
      .zeroize_window_o (zeroize_window),
      .zeroize_done_i   (zeroize_done),
      .state_chk_o      (state_chk)
  );

  // ===========================================================================
  // DMA model
  // ===========================================================================

  // Reads and writes run in two in-order queues. A descriptor read returns
  // four beats and then its response. At most one response per cycle, reads
  // first.
  dma_entry_t            read_queue_q  [QueueDepth];
  dma_entry_t            write_queue_q [QueueDepth];
  logic       [QueueW:0] read_count_q;
  logic       [QueueW:0] write_count_q;
  logic       [     1:0] beat_q;
  logic                  accept;
  logic                  is_read;
  logic                  read_rsp;
  logic                  write_rsp;
  logic                  beat_done_q;
  dma_entry_t            read_head;
  dma_entry_t            write_head;

  assign read_head = read_queue_q[0];
  assign write_head = write_queue_q[0];
  assign is_read = (dma_cmd.kind == DK_DESC) || (dma_cmd.kind == DK_OPERAND);

  assign dma_cmd_ready = dma_ready_i &&
      (is_read ? (read_count_q < (QueueW + 1)'(QueueDepth)) :
                 (write_count_q < (QueueW + 1)'(QueueDepth)));
  assign accept = dma_cmd_valid && dma_cmd_ready;

  always_comb begin
    read_rsp  = 1'b0;
    write_rsp = 1'b0;
    desc_beat = '0;
    if (read_step_i && read_count_q != '0) begin
      if (read_head.kind == DK_DESC && !beat_done_q) begin
        desc_beat.valid = 1'b1;
        desc_beat.ring  = read_head.ring;
        desc_beat.beat  = beat_q;
        desc_beat.data  = beat_data_i;
      end else begin
        read_rsp = 1'b1;
      end
    end
    if (!read_rsp && write_step_i && write_count_q != '0) write_rsp = 1'b1;

    dma_rsp        = '0;
    dma_rsp.status = dma_status_i;
    dma_rsp.bits   = dma_bits_i;
    if (read_rsp) begin
      dma_rsp.valid  = 1'b1;
      dma_rsp.kind   = read_head.kind;
      dma_rsp.window = read_head.window;
      dma_rsp.ring   = read_head.ring;
    end else if (write_rsp) begin
      dma_rsp.valid  = 1'b1;
      dma_rsp.kind   = write_head.kind;
      dma_rsp.window = write_head.window;
      dma_rsp.ring   = write_head.ring;
    end
  end

  dma_entry_t            read_queue_d  [QueueDepth];
  dma_entry_t            write_queue_d [QueueDepth];
  logic       [QueueW:0] read_count_d;
  logic       [QueueW:0] write_count_d;

  always_comb begin
    dma_entry_t entry;
    read_queue_d  = read_queue_q;
    write_queue_d = write_queue_q;
    read_count_d  = read_count_q;
    write_count_d = write_count_q;

    if (read_rsp) begin
      for (int unsigned i = 0; i + 1 < QueueDepth; i++) read_queue_d[i] = read_queue_d[i+1];
      read_count_d = read_count_d - 1'b1;
    end
    if (write_rsp) begin
      for (int unsigned i = 0; i + 1 < QueueDepth; i++) write_queue_d[i] = write_queue_d[i+1];
      write_count_d = write_count_d - 1'b1;
    end

    entry        = '0;
    entry.kind   = dma_cmd.kind;
    entry.window = dma_cmd.window;
    entry.ring   = dma_cmd.ring;
    if (accept && is_read) begin
      read_queue_d[read_count_d[QueueW-1:0]] = entry;
      read_count_d                           = read_count_d + 1'b1;
    end
    if (accept && !is_read) begin
      write_queue_d[write_count_d[QueueW-1:0]] = entry;
      write_count_d                            = write_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_queue_q  <= '{default: dma_entry_t'('0)};
      write_queue_q <= '{default: dma_entry_t'('0)};
      read_count_q  <= '0;
      write_count_q <= '0;
      beat_q        <= '0;
      beat_done_q   <= 1'b0;
    end else begin
      read_queue_q  <= read_queue_d;
      write_queue_q <= write_queue_d;
      read_count_q  <= read_count_d;
      write_count_q <= write_count_d;
      if (desc_beat.valid) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == 2'd3) beat_done_q <= 1'b1;
      end
      if (read_rsp) begin
        beat_q      <= '0;
        beat_done_q <= 1'b0;
      end
    end
  end

  always_comb begin
    dma_busy = '0;
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (32'(i) < 32'(read_count_q) && read_queue_q[i].kind != DK_DESC) begin
        dma_busy[read_queue_q[i].window] = 1'b1;
      end
      if (32'(i) < 32'(write_count_q)) begin
        dma_busy[write_queue_q[i].window] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Key, fill, constant, compute and zeroize models
  // ===========================================================================

  // Each unit takes one request at a time and ends it with one done pulse
  logic key_busy_q;
  logic fill_busy_q;
  logic const_busy_q;
  logic compute_busy_q;
  logic zeroize_busy_q;

  assign key_ready  = key_ready_i && !key_busy_q;
  assign fill_ready = fill_ready_i && !fill_busy_q;
  assign const_ready = const_ready_i && !const_busy_q;

  always_comb begin
    key_done           = '0;
    key_done.valid     = key_busy_q && key_step_i;
    key_done.status    = key_status_i;
    fill_done          = '0;
    fill_done.valid    = fill_busy_q && fill_step_i;
    fill_done.status   = fill_status_i;
    const_done         = '0;
    const_done.valid   = const_busy_q && const_step_i;
    const_done.status  = const_status_i;
    compute_done       = compute_done_i;
    compute_done.valid = compute_busy_q && compute_step_i;
    zeroize_done       = zeroize_busy_q && zeroize_step_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_busy_q     <= 1'b0;
      fill_busy_q    <= 1'b0;
      const_busy_q   <= 1'b0;
      compute_busy_q <= 1'b0;
      zeroize_busy_q <= 1'b0;
    end else begin
      if (key_valid && key_ready) key_busy_q <= 1'b1;
      else if (key_done.valid) key_busy_q <= 1'b0;
      if (fill_valid && fill_ready) fill_busy_q <= 1'b1;
      else if (fill_done.valid) fill_busy_q <= 1'b0;
      if (const_valid && const_ready) const_busy_q <= 1'b1;
      else if (const_done.valid) const_busy_q <= 1'b0;
      if (compute_start) compute_busy_q <= 1'b1;
      else if (compute_done.valid) compute_busy_q <= 1'b0;
      if (zeroize_valid) zeroize_busy_q <= 1'b1;
      else if (zeroize_done) zeroize_busy_q <= 1'b0;
    end
  end
  // ===========================================================================
  // Job accounting
  // ===========================================================================

  // Shadow indices count starts and completions per ring from reset or a
  // RESET_INDEX; each window holds the ring and index of the job it took.
  ring_index_t [NumRings-1:0] start_index_q;
  ring_index_t [NumRings-1:0] done_index_q;
  logic        [ NumJobs-1:0] held_q;
  ring_id_t    [ NumJobs-1:0] held_ring_q;
  ring_index_t [ NumJobs-1:0] held_index_q;

  logic        [NumRings-1:0] pop;
  ring_entry_t [NumRings-1:0] head;
  ring_index_t [NumRings-1:0] mask;
  logic        [ NumJobs-1:0] job_start;
  ring_id_t                   start_ring;
  logic                       complete;
  ring_id_t                   complete_ring;
  logic                       store_window;
  ring_index_t [ NumJobs-1:0] job_index;
  ring_id_t    [ NumJobs-1:0] job_ring;
  job_state_e  [ NumJobs-1:0] job_state;
  ring_index_t [NumRings-1:0] sq_head;
  logic        [NumRings-1:0][1:0] inflight;
  logic                       load_turn;
  logic                       compute_turn;

  assign pop           = u_ring.pop;
  assign head          = u_ring.head;
  assign mask          = u_ring.mask;
  assign job_start     = u_ring.job_start;
  assign start_ring    = u_ring.start_ring;
  assign complete      = u_ring.complete;
  assign complete_ring = u_ring.complete_ring;
  assign store_window  = u_ring.store_turn_q;
  assign job_index     = u_ring.job_index;
  assign job_ring      = u_ring.job_ring;
  assign job_state     = u_ring.job_state;
  assign sq_head       = u_ring.sq_head_q;
  assign inflight      = u_ring.inflight_q;
  assign load_turn     = u_ring.load_turn_q;
  assign compute_turn  = u_ring.compute_turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_index_q <= '0;
      done_index_q  <= '0;
      held_q        <= '0;
      held_ring_q   <= '0;
      held_index_q  <= '0;
    end else begin
      for (int unsigned r = 0; r < NumRings; r++) begin
        if (pop[r]) start_index_q[r] <= (start_index_q[r] + 1'b1) & mask[r];
        if (complete && complete_ring == ring_id_t'(r)) begin
          done_index_q[r] <= (done_index_q[r] + 1'b1) & mask[r];
        end
        if (ring_ctrl_i[r].reset_index) begin
          start_index_q[r] <= '0;
          done_index_q[r]  <= '0;
        end
      end
      if (complete) held_q[store_window] <= 1'b0;
      for (int unsigned w = 0; w < NumJobs; w++) begin
        if (job_start[w]) begin
          held_q[w]       <= 1'b1;
          held_ring_q[w]  <= start_ring;
          held_index_q[w] <= head[start_ring].index;
        end
      end
    end
  end

  // Index k places after a ring position, wrapped to the ring size. A step
  // of zero is not masked, because a position of a ring whose size was just
  // lowered may lie above the new mask until RESET_INDEX.
  function automatic ring_index_t index_after(ring_index_t index, logic [1:0] steps,
                                              ring_index_t ring_mask);
    return (steps == '0) ? index : (index + ring_index_t'(steps)) & ring_mask;
  endfunction

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic start_in_order;
  logic start_window_free;
  logic complete_held;
  logic complete_in_order;
  logic windows_in_order;

  always_comb begin
    start_in_order = 1'b1;
    for (int unsigned r = 0; r < NumRings; r++) begin
      if (pop[r] && head[r].index != start_index_q[r]) start_in_order = 1'b0;
    end
    start_window_free = 1'b1;
    for (int unsigned w = 0; w < NumJobs; w++) begin
      if (job_start[w] && held_q[w]) start_window_free = 1'b0;
    end
  end

  assign complete_held = !complete || (held_q[store_window] &&
      held_ring_q[store_window] == complete_ring &&
      held_index_q[store_window] == job_index[store_window]);
  assign complete_in_order = !complete || (job_index[store_window] == done_index_q[complete_ring]);
  // One start per cycle, into one window
  assign windows_in_order = !(job_start[0] && job_start[1]);

  // ===========================================================================
  // Environment assumptions
  // ===========================================================================

  logic [NumRings-1:0]      enable_q;
  logic [NumRings-1:0]      enable_held_q;
  logic [NumRings-1:0][3:0] size_q;
  logic                     size_seen_q;
  logic [NumRings-1:0]      size_dirty_q;
  logic                     engine_ready_q;
  logic [NumRings-1:0]      size_changed;
  logic [NumRings-1:0]      cfg_ok;

  // The register port takes at most one write every two cycles, so ENABLE
  // holds each value for two cycles at least. SIZE is taken as changed in
  // the first cycle after reset, when the harness has not seen it yet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= '0;
      enable_held_q  <= '0;
      size_q         <= '0;
      size_seen_q    <= 1'b0;
      size_dirty_q   <= '0;
      engine_ready_q <= 1'b0;
    end else begin
      engine_ready_q <= engine_ready_q || engine_ready_i;
      size_seen_q    <= 1'b1;
      for (int unsigned r = 0; r < NumRings; r++) begin
        enable_q[r]      <= ring_cfg_i[r].enable;
        enable_held_q[r] <= ring_cfg_i[r].enable == enable_q[r];
        size_q[r]        <= ring_cfg_i[r].size_log2;
        if (ring_ctrl_i[r].reset_index) size_dirty_q[r] <= 1'b0;
        else if (size_seen_q && size_changed[r]) size_dirty_q[r] <= 1'b1;
      end
    end
  end

  // Size in range and indices masked to it. SIZE changes only on a
  // disabled, idle ring, which is enabled again only after a RESET_INDEX.
  // RESET_INDEX comes only on a ring that was disabled in the cycle before
  // too and is idle, and no START with ABORT in the same cycle.
  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      size_changed[r] = ring_cfg_i[r].size_log2 != size_q[r];
      cfg_ok[r] = ring_cfg_i[r].size_log2 >= 4'(RingSizeMin) &&
          ring_cfg_i[r].size_log2 <= 4'(RingSizeMax) &&
          (ring_cfg_i[r].sq_tail & ~mask[r]) == '0 &&
          (ring_cfg_i[r].cq_head & ~mask[r]) == '0 &&
          (!size_changed[r] ||
           (!ring_cfg_i[r].enable && !enable_q[r] && !ring_status[r].busy)) &&
          (!ring_cfg_i[r].enable || !size_dirty_q[r]) &&
          (enable_held_q[r] || ring_cfg_i[r].enable == enable_q[r]) &&
          (!ring_ctrl_i[r].reset_index ||
           (!ring_cfg_i[r].enable && !enable_q[r] && !ring_status[r].busy)) &&
          !(ring_ctrl_i[r].start && ring_ctrl_i[r].abort_ring);
    end
  end

  // ===========================================================================
  // Inductive invariants
  // ===========================================================================

  // The induction step also starts from unreachable states. The invariants
  // below tie the harness copies to the design's rings, prefetch buffers and
  // windows, as every run from reset keeps them, so the step starts only
  // from states in which these relations hold.

  // Windows
  // The store turn points at the older of two jobs, and the load and compute
  // turns lie as many windows beyond it as jobs have passed that stage.
  logic [NumJobs-1:0] occupied;
  logic [NumJobs-1:0] in_load;
  logic [NumJobs-1:0] past_load;
  logic [NumJobs-1:0] past_compute;
  logic [NumJobs-1:0] in_store;
  logic               windows_ok;
  logic               turns_ok;
  logic               order_ok;

  always_comb begin
    for (int unsigned w = 0; w < NumJobs; w++) begin
      occupied[w] = job_state[w] != JS_IDLE;
      in_load[w] = job_state[w] inside {JS_VALIDATE, JS_LOAD, JS_DRAIN};
      past_compute[w] = job_state[w] inside {JS_WAIT_STORE, JS_RESULT, JS_RESULT_HIGH, JS_WIPE,
                                             JS_WIPE_HIGH, JS_RECORD_ADDR, JS_RECORD, JS_ZEROIZE};
      past_load[w] = past_compute[w] || (job_state[w] inside {JS_WAIT_COMPUTE, JS_COMPUTE});
      in_store[w] = past_compute[w] && (job_state[w] != JS_WAIT_STORE);
    end
  end

  always_comb begin
    windows_ok = 1'b1;
    for (int unsigned w = 0; w < NumJobs; w++) begin
      if (job_state[w] > JS_WIPE_HIGH) windows_ok = 1'b0;
      if (held_q[w] != (occupied[w] && job_state[w] != JS_ZEROIZE)) windows_ok = 1'b0;
      if (held_q[w] && (held_ring_q[w] != job_ring[w] || held_index_q[w] != job_index[w])) begin
        windows_ok = 1'b0;
      end
      if (in_load[w] && load_turn != (w == 1)) windows_ok = 1'b0;
      if (job_state[w] == JS_COMPUTE && compute_turn != (w == 1)) windows_ok = 1'b0;
      if (in_store[w] && store_window != (w == 1)) windows_ok = 1'b0;
    end
  end

  assign turns_ok = load_turn == (store_window ^ past_load[0] ^ past_load[1]) &&
      compute_turn == (store_window ^ past_compute[0] ^ past_compute[1]);

  assign order_ok = (!occupied[!store_window] || occupied[store_window]) &&
      (!past_load[!store_window] || past_load[store_window]) &&
      (!past_compute[!store_window] || past_compute[store_window]);

  // Rings
  // Per ring, the jobs in flight are those the windows hold, the older one
  // at the completion index, and the prefetch buffer holds the next indices
  // from the submission head on.
  logic [NumRings-1:0] ring_ok;
  logic [NumRings-1:0] fetch_ok;
  logic [NumRings-1:0] pop_flush_q;
  logic [NumRings-1:0] fetch_flush;

  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      logic [1:0] count;
      logic       older;
      logic       younger;
      count = '0;
      for (int unsigned w = 0; w < NumJobs; w++) begin
        if (held_q[w] && held_ring_q[w] == ring_id_t'(r)) count = count + 1'b1;
      end
      older = held_q[store_window] && held_ring_q[store_window] == ring_id_t'(r);
      younger = held_q[!store_window] && held_ring_q[!store_window] == ring_id_t'(r);
      ring_ok[r] = mask[r] == ring_index_t'((1 << size_q[r]) - 1) &&
          enable_q[r] == u_ring.enable_q[r] &&
          start_index_q[r] == sq_head[r] &&
          inflight[r] == count &&
          start_index_q[r] == index_after(done_index_q[r], count, mask[r]) &&
          (!older || held_index_q[store_window] == done_index_q[r]) &&
          (!younger ||
           held_index_q[!store_window] == index_after(done_index_q[r], 2'(older), mask[r])) &&
          (!size_dirty_q[r] || count == '0);
    end
  end

  for (genvar r = 0; r < NumRings; r++) begin : g_fetch_inv
    fetch_state_e state;
    logic [1:0]   count;
    logic         arrived;
    logic         discard;
    ring_index_t  fetch_index;
    ring_index_t  inflight_index;
    ring_index_t  entry_index [PrefetchDepth];

    assign state = u_ring.g_fetch[r].u_fetch.state_q;
    assign count = u_ring.g_fetch[r].u_fetch.count_q;
    assign arrived = u_ring.g_fetch[r].u_fetch.arrived_q;
    assign discard = u_ring.g_fetch[r].u_fetch.discard_q;
    assign fetch_index = u_ring.g_fetch[r].u_fetch.fetch_index_q;
    assign inflight_index = u_ring.g_fetch[r].u_fetch.inflight_index_q;
    assign entry_index[0] = u_ring.g_fetch[r].u_fetch.entry_q[0].index;
    assign entry_index[1] = u_ring.g_fetch[r].u_fetch.entry_q[1].index;
    assign fetch_flush[r] = u_ring.g_fetch[r].u_fetch.flush;

    // A start in the cycle that ENABLE falls leaves the fetch index one
    // behind the head for a cycle, until the next flush reloads it.
    always_comb begin
      fetch_ok[r] = count <= 2'd2 && (2'(count) + 2'(arrived)) <= 2'd2 &&
          (count == '0 || entry_index[0] == sq_head[r]) &&
          (count != 2'd2 || entry_index[1] == index_after(sq_head[r], 2'd1, mask[r])) &&
          (!arrived || (state == FS_IDLE &&
                        inflight_index == index_after(sq_head[r], count, mask[r]))) &&
          (enable_q[r] || (count == '0 && !arrived)) &&
          (!size_dirty_q[r] || (count == '0 && !arrived && (state != FS_WAIT || discard)));
      case (state)
        FS_IDLE: begin
          if (discard) fetch_ok[r] = 1'b0;
          if (!pop_flush_q[r] &&
              fetch_index != index_after(sq_head[r], count + 2'(arrived), mask[r])) begin
            fetch_ok[r] = 1'b0;
          end
        end
        FS_ADDR, FS_REQUEST: begin
          if (count > 2'd1 || discard || inflight_index != fetch_index ||
              fetch_index != index_after(sq_head[r], count, mask[r])) begin
            fetch_ok[r] = 1'b0;
          end
        end
        default: begin
          if (count > 2'd1) fetch_ok[r] = 1'b0;
          if (discard && (count != '0 || (!pop_flush_q[r] && fetch_index != sq_head[r]))) begin
            fetch_ok[r] = 1'b0;
          end
          if (!discard && (inflight_index != index_after(sq_head[r], count, mask[r]) ||
                           fetch_index != index_after(inflight_index, 2'd1, mask[r]))) begin
            fetch_ok[r] = 1'b0;
          end
        end
      endcase
      if (pop_flush_q[r] && (count != '0 || arrived || enable_q[r] || enable_held_q[r] ||
                             !(state == FS_IDLE || (state == FS_WAIT && discard)))) begin
        fetch_ok[r] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pop_flush_q <= '0;
    else pop_flush_q <= pop & fetch_flush;
  end

`ifdef FORMAL
  // The solver starts from this declared value, so reset is held in step 0
  /* verilator lint_off PROCASSINIT */
  logic initial_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk_i) initial_q <= 1'b0;

  always_comb begin
    if (initial_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  RingCfg :
  assume property (@(posedge clk_i) !rst_ni || &cfg_ok);
  RingEngineReady :
  assume property (@(posedge clk_i) !rst_ni || !engine_ready_q || engine_ready_i);
  RingPool :
  assume property (@(posedge clk_i) !rst_ni || pool_level_i <= PoolLevelW'(PoolWords));

  RingStartInOrder :
  assert property (@(posedge clk_i) !rst_ni || start_in_order);
  RingStartWindowFree :
  assert property (@(posedge clk_i) !rst_ni || start_window_free);
  RingOneStart :
  assert property (@(posedge clk_i) !rst_ni || windows_in_order);
  RingCompleteHeld :
  assert property (@(posedge clk_i) !rst_ni || complete_held);
  RingCompleteInOrder :
  assert property (@(posedge clk_i) !rst_ni || complete_in_order);

  RingInvWindows :
  assert property (@(posedge clk_i) !rst_ni || windows_ok);
  RingInvTurns :
  assert property (@(posedge clk_i) !rst_ni || turns_ok);
  RingInvOrder :
  assert property (@(posedge clk_i) !rst_ni || order_ok);
  RingInvRings :
  assert property (@(posedge clk_i) !rst_ni || &ring_ok);
  RingInvFetch :
  assert property (@(posedge clk_i) !rst_ni || &fetch_ok);

  RingCompleteCover :
  cover property (@(posedge clk_i) rst_ni && complete);
`else
  `PRI_ASSUME(RingCfg, &cfg_ok)
  `PRI_ASSUME(RingEngineReady, engine_ready_q |-> engine_ready_i)
  `PRI_ASSUME(RingPool, pool_level_i <= PoolLevelW'(PoolWords))

  `PRI_ASSERT(RingStartInOrder, |pop |-> start_in_order)
  `PRI_ASSERT(RingStartWindowFree, |job_start |-> start_window_free)
  `PRI_ASSERT(RingOneStart, windows_in_order)
  `PRI_ASSERT(RingCompleteHeld, complete |-> complete_held)
  `PRI_ASSERT(RingCompleteInOrder, complete |-> complete_in_order)

  `PRI_ASSERT(RingInvWindows, windows_ok)
  `PRI_ASSERT(RingInvTurns, turns_ok)
  `PRI_ASSERT(RingInvOrder, order_ok)
  `PRI_ASSERT(RingInvRings, &ring_ok)
  `PRI_ASSERT(RingInvFetch, &fetch_ok)

  `PRI_COVER(RingCompleteCover, complete)
`endif

endmodule
