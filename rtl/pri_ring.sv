// =============================================================================
// pri_ring.sv : submission rings, scheduler and job pipeline
// =============================================================================

`include "pri_assert.svh"

module pri_ring
  import pri_pkg::*;
  import pri_ring_pkg::*;
  import pri_ecc_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Registers
    input  ring_cfg_t    [NumRings-1:0] ring_cfg_i,
    input  ring_ctrl_t   [NumRings-1:0] ring_ctrl_i,
    output ring_status_t [NumRings-1:0] ring_status_o,
    output logic         [NumRings-1:0] ring_event_o,
    output err_event_t                  err_event_o,
    input  global_cfg_t                 global_cfg_i,
    input  logic                        engine_ready_i,
    input  slot_info_t   [NumSlots-1:0] slot_info_i,

    // DMA
    output logic             dma_cmd_valid_o,
    input  logic             dma_cmd_ready_i,
    output dma_cmd_t         dma_cmd_o,
    input  dma_rsp_t         dma_rsp_i,
    input  desc_beat_t       desc_beat_i,
    output logic       [1:0] dma_cancel_o,
    input  logic       [1:0] dma_busy_i,

    // Key transfer
    output logic          key_xfer_valid_o,
    input  logic          key_xfer_ready_i,
    output key_xfer_req_t key_xfer_o,
    input  unit_done_t    key_xfer_done_i,
    output logic          key_xfer_cancel_o,

    // Random-word fill
    output logic                        fill_valid_o,
    input  logic                        fill_ready_i,
    output fill_req_t                   fill_o,
    input  unit_done_t                  fill_done_i,
    output logic                        fill_cancel_o,
    input  logic       [PoolLevelW-1:0] pool_level_i,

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
    output logic          compute_window_o,
    output fault_t        compute_abort_o,
    input  compute_done_t compute_done_i,

    // Window zeroize
    output logic zeroize_valid_o,
    output logic zeroize_window_o,
    input  logic zeroize_done_i,

    output state_chk_t state_chk_o
);

  localparam int unsigned NumJobs = 2;

  // ===========================================================================
  // Per-ring state
  // ===========================================================================

  ring_index_t [NumRings-1:0] sq_head_d, sq_head_q;
  ring_index_t [NumRings-1:0] cq_tail_d, cq_tail_q;
  logic [NumRings-1:0] phase_d, phase_q;
  logic [NumRings-1:0] stopped_d, stopped_q;
  logic [NumRings-1:0][1:0] inflight_d, inflight_q;
  logic        [  NumRings-1:0]      cq_free_q;
  logic        [  NumRings-1:0][3:0] cq_free_next;
  ring_index_t [  NumRings-1:0]      cq_head_q;
  ring_index_t [  NumRings-1:0]      cq_used_keep;
  ring_index_t [  NumRings-1:0]      cq_used_done;
  logic        [  NumRings-1:0]      ring_done;
  ring_index_t [  NumRings-1:0]      mask;
  logic        [  NumRings-1:0]      fetch_busy;

  // Fetch units
  logic        [  NumRings-1:0]      fetch_req_valid;
  dma_cmd_t    [  NumRings-1:0]      fetch_req;
  logic        [  NumRings-1:0]      fetch_grant;
  logic        [  NumRings-1:0]      head_valid;
  ring_entry_t [  NumRings-1:0]      head;
  logic        [  NumRings-1:0]      pop;

  // Scheduler
  logic        [  NumRings-1:0]      ring_ready;
  logic        [  NumRings-1:0]      ring_halted;
  logic        [  NumRings-1:0]      ring_abort;
  logic        [  NumRings-1:0]      enable_q;
  logic        [  NumRings-1:0][5:0] need;
  logic        [  NumRings-1:0][7:0] weight;
  logic        [PoolLevelW-1:0]      pool_level_q;
  logic                              allow;
  logic                              sched_start;
  logic                              start;
  ring_id_t                          start_ring;
  logic        [  NumRings-1:0]      start_pick;
  logic                              pick_live;
  ring_entry_t                       start_entry;
  logic        [           6:0]      sched_chk;
  logic        [           6:0]      sched_chk_d;

  // Job controllers, indexed by window
  logic load_turn_d, load_turn_q;
  logic compute_turn_d, compute_turn_q;
  logic store_turn_d, store_turn_q;

  logic          [NumJobs-1:0] job_start;
  logic          [NumJobs-1:0] job_abort;
  logic          [NumJobs-1:0] job_cmd_valid;
  dma_cmd_t      [NumJobs-1:0] job_cmd;
  logic          [NumJobs-1:0] job_cmd_grant;
  dma_rsp_t      [NumJobs-1:0] job_rsp;
  logic          [NumJobs-1:0] job_key_valid;
  key_xfer_req_t [NumJobs-1:0] job_key;
  unit_done_t    [NumJobs-1:0] job_key_done;
  logic          [NumJobs-1:0] job_key_cancel;
  logic          [NumJobs-1:0] job_fill_valid;
  fill_req_t     [NumJobs-1:0] job_fill;
  unit_done_t    [NumJobs-1:0] job_fill_done;
  logic          [NumJobs-1:0] job_fill_cancel;
  logic          [NumJobs-1:0] job_const_valid;
  const_req_t    [NumJobs-1:0] job_const;
  unit_done_t    [NumJobs-1:0] job_const_done;
  logic          [NumJobs-1:0] job_const_cancel;
  logic          [NumJobs-1:0] job_compute_start;
  job_t          [NumJobs-1:0] job_compute;
  logic          [NumJobs-1:0] job_compute_active;
  fault_t        [NumJobs-1:0] job_compute_abort;
  compute_done_t [NumJobs-1:0] job_compute_done;
  logic          [NumJobs-1:0] job_zeroize_valid;
  logic          [NumJobs-1:0] job_zeroize_done;
  logic          [NumJobs-1:0] job_complete;
  status_e       [NumJobs-1:0] job_status;
  logic          [NumJobs-1:0] job_failed;
  ring_id_t      [NumJobs-1:0] job_ring;
  ring_index_t   [NumJobs-1:0] job_index;
  logic          [NumJobs-1:0] job_load_exit;
  logic          [NumJobs-1:0] job_compute_exit;
  logic          [NumJobs-1:0] job_store_exit;
  job_state_e    [NumJobs-1:0] job_state;
  job_state_e    [NumJobs-1:0] job_state_d;

  // ===========================================================================
  // Descriptor prefetch
  // ===========================================================================

  for (genvar r = 0; r < NumRings; r++) begin : g_fetch
    logic rsp_valid;
    logic beat_mine;

    // The size may change only while the ring is disabled, so its index
    // mask is registered.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask[r] <= '0;
      end else begin
        mask[r] <= ring_index_t'((1 << ring_cfg_i[r].size_log2) - 1);
      end
    end

    assign rsp_valid    = dma_rsp_i.valid && (dma_rsp_i.kind == DK_DESC) &&
                          (dma_rsp_i.ring == ring_id_t'(r));
    assign beat_mine = desc_beat_i.valid && (desc_beat_i.ring == ring_id_t'(r));
    assign pop[r] = allow && start_pick[r] && !ring_abort[r];

    pri_ring_fetch #(
        .Ring(ring_id_t'(r))
    ) u_fetch (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .sq_base_i     (ring_cfg_i[r].sq_base),
        .size_log2_i   (ring_cfg_i[r].size_log2),
        .enable_i      (ring_cfg_i[r].enable),
        .sq_tail_i     (ring_cfg_i[r].sq_tail),
        .stopped_i     (stopped_q[r]),
        .abort_i       (ring_ctrl_i[r].abort_ring),
        .reset_index_i (ring_ctrl_i[r].reset_index),
        .sq_head_i     (sq_head_q[r]),
        .engine_ready_i(engine_ready_i),
        .req_valid_o   (fetch_req_valid[r]),
        .req_o         (fetch_req[r]),
        .grant_i       (fetch_grant[r]),
        .beat_valid_i  (beat_mine),
        .beat_i        (desc_beat_i.beat),
        .beat_data_i   (desc_beat_i.data),
        .rsp_valid_i   (rsp_valid),
        .rsp_status_i  (dma_rsp_i.status),
        .pop_i         (pop[r]),
        .head_valid_o  (head_valid[r]),
        .head_o        (head[r]),
        .busy_o        (fetch_busy[r])
    );
  end

  // ===========================================================================
  // Scheduler
  // ===========================================================================

  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      ring_halted[r] = !enable_q[r] || stopped_q[r] || ring_ctrl_i[r].abort_ring;
      ring_abort[r]  = ring_ctrl_i[r].abort_ring;
      ring_ready[r]  = enable_q[r] && !stopped_q[r] && head_valid[r] && cq_free_q[r];
      need[r]        = head[r].need;
      weight[r]      = ring_cfg_i[r].weight;
    end
  end

  // The scheduler takes ENABLE a cycle late, as if the register write came a
  // cycle later, and an abort cancels its pick instead of entering the
  // rotation, to keep the register inputs off the rotation. The prefetch
  // flushes at once and an abort stops the ring in its own cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumRings; r++) begin
        enable_q[r] <= ring_cfg_i[r].enable;
      end
    end
  end

  // A job enters only the window whose turn it is, once its last job has
  // been stored and the window zeroized.
  assign allow = engine_ready_i && (job_state[load_turn_q] == JS_IDLE);

  // Pool level, registered at the input to keep the port off the start path.
  // The copy lags by one cycle. Words are taken from the pool only by the
  // fill of the loading job, which has been accepted before they go and
  // holds the load turn until long after, so a lagging copy can only be
  // below the pool and never lets a job start without its words.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pool_level_q <= '0;
    else pool_level_q <= pool_level_i;
  end

  pri_ring_sched u_sched (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ready_i     (ring_ready),
      .halted_i    (ring_halted),
      .need_i      (need),
      .weight_i    (weight),
      .pool_level_i(pool_level_q),
      .allow_i     (allow),
      .start_o     (sched_start),
      .start_ring_o(start_ring),
      .pick_o      (start_pick),
      .chk_o       (sched_chk),
      .chk_d_o     (sched_chk_d)
  );

  // An abort cancels the pick of its ring
  assign pick_live = |(start_pick & ~ring_abort);
  assign start     = allow && pick_live;

  always_comb begin
    start_entry = '0;
    for (int unsigned r = 0; r < NumRings; r++) begin
      if (start_pick[r]) start_entry = start_entry | head[r];
    end
  end

  // ===========================================================================
  // Job controllers
  // ===========================================================================

  for (genvar w = 0; w < NumJobs; w++) begin : g_job
    localparam logic ThisWindow = (w == 1);

    assign job_start[w] = start && (load_turn_q == ThisWindow);

    // One-hot copy of the job's ring, so an abort reaches the job through
    // one AND-OR and not a select by the encoded ring
    logic [NumRings-1:0] ring_pick_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) ring_pick_q <= NumRings'(1);
      else if (job_start[w]) ring_pick_q <= start_pick;
    end

    assign job_abort[w] = |(ring_abort & ring_pick_q);

    `PRI_ASSERT(ring_pick_matches, ring_pick_q == (NumRings'(1) << job_ring[w]))

    always_comb begin
      job_rsp[w] = dma_rsp_i;
      job_rsp[w].valid = dma_rsp_i.valid && (dma_rsp_i.kind != DK_DESC) &&
                         (dma_rsp_i.window == ThisWindow);

      job_key_done[w] = key_xfer_done_i;
      job_key_done[w].valid = key_xfer_done_i.valid && (load_turn_q == ThisWindow);
      job_fill_done[w] = fill_done_i;
      job_fill_done[w].valid = fill_done_i.valid && (load_turn_q == ThisWindow);
      job_const_done[w] = const_done_i;
      job_const_done[w].valid = const_done_i.valid && (load_turn_q == ThisWindow);

      job_compute_done[w] = compute_done_i;
      job_compute_done[w].valid = compute_done_i.valid && (compute_turn_q == ThisWindow);

      job_zeroize_done[w] = zeroize_done_i && (store_turn_q == ThisWindow);
    end

    pri_ring_job #(
        .Window(ThisWindow)
    ) u_job (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .start_i          (job_start[w]),
        .start_ring_i     (start_ring),
        .start_entry_i    (start_entry),
        .width_i          (global_cfg_i.width),
        .watchdog_limit_i (global_cfg_i.watchdog_limit),
        .grant_i          (global_cfg_i.grant),
        .slot_info_i      (slot_info_i),
        .abort_i          (job_abort[w]),
        .compute_turn_i   (compute_turn_q == ThisWindow),
        .store_turn_i     (store_turn_q == ThisWindow),
        .pool_level_i     (pool_level_q),
        .cmd_valid_o      (job_cmd_valid[w]),
        .cmd_o            (job_cmd[w]),
        .cmd_grant_i      (job_cmd_grant[w]),
        .rsp_i            (job_rsp[w]),
        .dma_cancel_o     (dma_cancel_o[w]),
        .dma_busy_i       (dma_busy_i[w]),
        .key_valid_o      (job_key_valid[w]),
        .key_ready_i      (key_xfer_ready_i && (load_turn_q == ThisWindow)),
        .key_o            (job_key[w]),
        .key_done_i       (job_key_done[w]),
        .key_cancel_o     (job_key_cancel[w]),
        .fill_valid_o     (job_fill_valid[w]),
        .fill_ready_i     (fill_ready_i && (load_turn_q == ThisWindow)),
        .fill_o           (job_fill[w]),
        .fill_done_i      (job_fill_done[w]),
        .fill_cancel_o    (job_fill_cancel[w]),
        .const_valid_o    (job_const_valid[w]),
        .const_ready_i    (const_ready_i && (load_turn_q == ThisWindow)),
        .const_o          (job_const[w]),
        .const_done_i     (job_const_done[w]),
        .const_cancel_o   (job_const_cancel[w]),
        .compute_start_o  (job_compute_start[w]),
        .compute_job_o    (job_compute[w]),
        .compute_active_o (job_compute_active[w]),
        .compute_abort_o  (job_compute_abort[w]),
        .compute_done_i   (job_compute_done[w]),
        .zeroize_valid_o  (job_zeroize_valid[w]),
        .zeroize_done_i   (job_zeroize_done[w]),
        .cq_base_i        (ring_cfg_i[job_ring[w]].cq_base),
        .cq_tail_i        (cq_tail_q[job_ring[w]]),
        .phase_i          (phase_q[job_ring[w]]),
        .complete_o       (job_complete[w]),
        .complete_status_o(job_status[w]),
        .complete_failed_o(job_failed[w]),
        .ring_o           (job_ring[w]),
        .index_o          (job_index[w]),
        .load_exit_o      (job_load_exit[w]),
        .compute_exit_o   (job_compute_exit[w]),
        .store_exit_o     (job_store_exit[w]),
        .state_o          (job_state[w]),
        .state_d_o        (job_state_d[w])
    );
  end

  // ===========================================================================
  // Stage turns
  // ===========================================================================

  assign load_turn_d    = load_turn_q ^ job_load_exit[load_turn_q];
  assign compute_turn_d = compute_turn_q ^ job_compute_exit[compute_turn_q];
  assign store_turn_d   = store_turn_q ^ job_store_exit[store_turn_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_turn_q    <= 1'b0;
      compute_turn_q <= 1'b0;
      store_turn_q   <= 1'b0;
    end else begin
      load_turn_q    <= load_turn_d;
      compute_turn_q <= compute_turn_d;
      store_turn_q   <= store_turn_d;
    end
  end

  // ===========================================================================
  // Shared unit ports
  // ===========================================================================

  assign key_xfer_valid_o  = job_key_valid[load_turn_q];
  assign key_xfer_o        = job_key[load_turn_q];
  assign key_xfer_cancel_o = job_key_cancel[load_turn_q];
  assign fill_valid_o      = job_fill_valid[load_turn_q];
  assign fill_o            = job_fill[load_turn_q];
  assign fill_cancel_o     = job_fill_cancel[load_turn_q];
  assign const_valid_o     = job_const_valid[load_turn_q];
  assign const_o           = job_const[load_turn_q];
  assign const_cancel_o    = job_const_cancel[load_turn_q];

  assign compute_start_o   = job_compute_start[compute_turn_q];
  assign compute_job_o     = job_compute[compute_turn_q];
  assign compute_active_o  = job_compute_active[compute_turn_q];
  assign compute_window_o  = compute_turn_q;
  assign compute_abort_o   = job_compute_abort[compute_turn_q];

  assign zeroize_valid_o   = job_zeroize_valid[store_turn_q];
  assign zeroize_window_o  = store_turn_q;

  // ===========================================================================
  // DMA command arbiter
  // ===========================================================================

  // The store-stage job goes first, then the loading job, then descriptor
  // fetches in round-robin order. The winner is captured in the output
  // register, so the command stays stable while the DMA holds off.
  logic                    out_valid_q;
  dma_cmd_t                out_q;
  logic                    out_load;
  ring_id_t                fetch_ptr_q;
  logic     [NumRings-1:0] fetch_at_or_after;
  logic     [NumRings-1:0] fetch_candidates;
  logic     [NumRings-1:0] fetch_pick;
  logic                    fetch_below;
  logic                    fetch_found;
  ring_id_t                fetch_ring;
  dma_cmd_t                fetch_cmd;
  logic                    first_job;

  assign out_load  = !out_valid_q || dma_cmd_ready_i;
  assign first_job = store_turn_q;

  // First requesting ring at or after the pointer, one-hot, so the grant
  // and the command select need no encoded ring
  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      fetch_at_or_after[r] = (ring_id_t'(r) >= fetch_ptr_q);
    end
    fetch_found = |fetch_req_valid;
    fetch_candidates = (|(fetch_req_valid & fetch_at_or_after)) ?
        (fetch_req_valid & fetch_at_or_after) : fetch_req_valid;
    fetch_below = 1'b0;
    fetch_ring = '0;
    fetch_cmd = '0;
    for (int unsigned r = 0; r < NumRings; r++) begin
      fetch_pick[r] = fetch_candidates[r] && !fetch_below;
      fetch_below   = fetch_below || fetch_candidates[r];
      if (fetch_pick[r]) begin
        fetch_ring = ring_id_t'(r);
        fetch_cmd  = fetch_cmd | fetch_req[r];
      end
    end
  end

  always_comb begin
    job_cmd_grant = '0;
    fetch_grant   = '0;
    if (out_load) begin
      if (job_cmd_valid[first_job]) job_cmd_grant[first_job] = 1'b1;
      else if (job_cmd_valid[!first_job]) job_cmd_grant[!first_job] = 1'b1;
      else fetch_grant = fetch_pick;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
      fetch_ptr_q <= '0;
    end else if (out_load) begin
      out_valid_q <= (job_cmd_grant != '0) || (fetch_grant != '0);
      if (job_cmd_grant[first_job]) out_q <= job_cmd[first_job];
      else if (job_cmd_grant[!first_job]) out_q <= job_cmd[!first_job];
      else if (fetch_found) begin
        out_q       <= fetch_cmd;
        fetch_ptr_q <= fetch_ring + 1'b1;
      end
    end
  end

  assign dma_cmd_valid_o = out_valid_q;
  assign dma_cmd_o       = out_q;

  // ===========================================================================
  // Ring indices, stop and completion accounting
  // ===========================================================================

  logic     complete;
  logic     complete_failed;
  status_e  complete_status;
  ring_id_t complete_ring;

  assign complete        = job_complete[store_turn_q];
  assign complete_status = job_status[store_turn_q];
  assign complete_failed = job_failed[store_turn_q];
  assign complete_ring   = job_ring[store_turn_q];

  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      sq_head_d[r]  = sq_head_q[r];
      cq_tail_d[r]  = cq_tail_q[r];
      phase_d[r]    = phase_q[r];
      stopped_d[r]  = stopped_q[r];
      inflight_d[r] = inflight_q[r];

      if (pop[r]) sq_head_d[r] = (sq_head_q[r] + 1'b1) & mask[r];

      if (complete && (complete_ring == ring_id_t'(r))) begin
        cq_tail_d[r] = (cq_tail_q[r] + 1'b1) & mask[r];
        if (cq_tail_d[r] == '0) phase_d[r] = !phase_q[r];
      end

      case ({
        pop[r], complete && (complete_ring == ring_id_t'(r))
      })
        2'b10:   inflight_d[r] = inflight_q[r] + 1'b1;
        2'b01:   inflight_d[r] = inflight_q[r] - 1'b1;
        default: inflight_d[r] = inflight_q[r];
      endcase

      if (ring_ctrl_i[r].start) stopped_d[r] = 1'b0;
      if (ring_ctrl_i[r].abort_ring) stopped_d[r] = 1'b1;

      if (ring_ctrl_i[r].reset_index) begin
        sq_head_d[r] = '0;
        cq_tail_d[r] = '0;
        phase_d[r]   = 1'b1;
      end
    end
  end

  // Free completion entry
  // Entries in use plus jobs in flight must leave one entry free, so a full
  // completion ring is told apart from an empty one. The outcomes of a start
  // and of a completion are computed ahead from the registers and selected
  // late, which keeps the scheduler and the response ports off the adders.
  // An index reset clears the flag for one cycle, while the ring is stopped.
  // The completion head is taken a cycle late, which only frees entries
  // later, because software moves it forward alone.
  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      cq_used_keep[r] = ((cq_tail_q[r] - cq_head_q[r]) & mask[r]) + ring_index_t'(inflight_q[r]);
      cq_used_done[r] = ((cq_tail_q[r] + 1'b1 - cq_head_q[r]) & mask[r]) +
          ring_index_t'(inflight_q[r]) - 1'b1;
      cq_free_next[r][0] = cq_used_keep[r] < mask[r];
      cq_free_next[r][1] = (cq_used_keep[r] + 1'b1) < mask[r];
      cq_free_next[r][2] = cq_used_done[r] < mask[r];
      cq_free_next[r][3] = (cq_used_done[r] + 1'b1) < mask[r];
      ring_done[r] = complete && (complete_ring == ring_id_t'(r));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_head_q  <= '0;
      cq_tail_q  <= '0;
      phase_q    <= '1;
      stopped_q  <= '0;
      inflight_q <= '0;
      cq_free_q  <= '0;
      cq_head_q  <= '0;
    end else begin
      sq_head_q  <= sq_head_d;
      cq_tail_q  <= cq_tail_d;
      phase_q    <= phase_d;
      stopped_q  <= stopped_d;
      inflight_q <= inflight_d;
      for (int unsigned r = 0; r < NumRings; r++) begin
        cq_free_q[r] <= !ring_ctrl_i[r].reset_index && cq_free_next[r][{ring_done[r], pop[r]}];
        cq_head_q[r] <= ring_cfg_i[r].cq_head;
      end
    end
  end

  for (genvar r = 0; r < NumRings; r++) begin : g_status
    assign ring_status_o[r].sq_head = sq_head_q[r];
    assign ring_status_o[r].cq_tail = cq_tail_q[r];
    assign ring_status_o[r].stopped = stopped_q[r];
    assign ring_status_o[r].busy    = (inflight_q[r] != '0) || fetch_busy[r];
    assign ring_status_o[r].phase   = phase_q[r];
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_event_o <= '0;
      err_event_o  <= '0;
    end else begin
      ring_event_o <= '0;
      if (complete) ring_event_o[complete_ring] <= 1'b1;
      err_event_o.valid <= complete && (complete_failed || (complete_status >= ST_ZERO_MODULUS));
      err_event_o.ring <= complete_ring;
      err_event_o.index <= job_index[store_turn_q];
      err_event_o.status <= complete_status;
      err_event_o.record_failed <= complete_failed;
    end
  end

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  localparam int unsigned ChkUsed = 2 * 4 + 3 + 7;

  logic [StateChkW-1:0] chk_value;
  logic [StateChkW-1:0] chk_next;
  (* keep *)logic [StateChkW-1:0] chk_value_n_q;

  assign chk_value = {
    {(StateChkW - ChkUsed) {1'b0}},
    job_state[1],
    job_state[0],
    load_turn_q,
    compute_turn_q,
    store_turn_q,
    sched_chk
  };
  assign chk_next = {
    {(StateChkW - ChkUsed) {1'b0}},
    job_state_d[1],
    job_state_d[0],
    load_turn_d,
    compute_turn_d,
    store_turn_d,
    sched_chk_d
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_value_n_q <= '1;
    end else begin
      chk_value_n_q <= ~chk_next;
    end
  end

  assign state_chk_o.value   = chk_value;
  assign state_chk_o.value_n = chk_value_n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef PRI_NO_ASSERT
  // Expected completion index per ring, kept for checking only
  ring_index_t [NumRings-1:0] expect_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_done_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NumRings; r++) begin
        if (pop[r] && (inflight_q[r] == '0) &&
            !(complete && (complete_ring == ring_id_t'(r)))) begin
          expect_done_q[r] <= head[r].index;
        end else if (complete && (complete_ring == ring_id_t'(r))) begin
          expect_done_q[r] <= (job_index[store_turn_q] + 1'b1) & mask[r];
        end
      end
    end
  end
`endif

  `PRI_ASSERT_HANDSHAKE(dma_cmd, dma_cmd_valid_o, dma_cmd_ready_i, dma_cmd_o)
  `PRI_ASSERT_HANDSHAKE(key_xfer, key_xfer_valid_o, key_xfer_ready_i, key_xfer_o)
  `PRI_ASSERT_HANDSHAKE(fill, fill_valid_o, fill_ready_i, fill_o)
  `PRI_ASSERT_HANDSHAKE(const_req, const_valid_o, const_ready_i, const_o)

  for (genvar r = 0; r < NumRings; r++) begin : g_ring_assert
    `PRI_ASSERT(start_index_is_head, pop[r] |-> head[r].index == sq_head_q[r])
    `PRI_ASSERT(head_moves_only_on_start,
                (sq_head_d[r] != sq_head_q[r]) |-> pop[r] || ring_ctrl_i[r].reset_index)
    `PRI_ASSERT(completion_in_order,
                (complete && (complete_ring == ring_id_t'(r))) |->
                job_index[store_turn_q] == expect_done_q[r])
    `PRI_ASSERT(inflight_bound, inflight_q[r] <= 2'(NumJobs))
    `PRI_ASSERT(no_start_when_halted, pop[r] |-> !ring_halted[r])
  end

  for (genvar w = 0; w < NumJobs; w++) begin : g_window_assert
    localparam logic ThisWindow = (w == 1);

    `PRI_ASSERT(window_free_at_start, job_start[w] |-> job_state[w] == JS_IDLE)
    `PRI_ASSERT(
        load_only_in_turn,
        (job_state[w] inside {JS_VALIDATE, JS_LOAD, JS_DRAIN}) |-> load_turn_q == ThisWindow)
    `PRI_ASSERT(compute_only_in_turn, (job_state[w] == JS_COMPUTE) |-> compute_turn_q == ThisWindow)
    `PRI_ASSERT(store_only_in_turn,
                (job_state[w] inside {JS_RESULT, JS_RESULT_HIGH, JS_WIPE, JS_WIPE_HIGH, JS_RECORD_ADDR,
                 JS_RECORD, JS_ZEROIZE}) |->
                store_turn_q == ThisWindow)
    `PRI_ASSERT(operand_cmd_for_loading_window,
                (dma_cmd_valid_o && (dma_cmd_o.kind == DK_OPERAND) && (dma_cmd_o.window == ThisWindow))
                |-> job_state[w] inside {JS_LOAD, JS_DRAIN})
  end

  `PRI_ASSERT(pick_only_with_start, (allow && (|start_pick)) == sched_start)
  `PRI_ASSERT(pick_is_start_ring, sched_start |-> (start_pick == (NumRings'(1) << start_ring)))
  `PRI_ASSERT(start_with_pool_words,
              (start && (need[start_ring] != '0)) |-> (need[start_ring] <= pool_level_i))
  `PRI_ASSERT(fill_with_pool_words, $rose(fill_valid_o) |-> (fill_o.count <= pool_level_i))
  `PRI_ASSERT(compute_window_matches, compute_active_o |-> compute_job_o.window == compute_window_o)
  `PRI_ASSERT(one_zeroize_at_a_time, zeroize_valid_o |-> job_state[!store_turn_q] != JS_ZEROIZE)
  `PRI_ASSERT(start_pulse_with_active, compute_start_o |-> compute_active_o)
  `PRI_ASSERT(state_copy_matches, state_chk_o.value == ~state_chk_o.value_n)

endmodule
