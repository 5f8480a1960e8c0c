// =============================================================================
// tb_fv_ring.sv : random stimulus for the ring proof harness
// =============================================================================

module tb_fv_ring
  import pri_pkg::*;
  import pri_ring_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic [31:0] starts_o,
    output logic [31:0] completions_o,
    output logic [31:0] index_resets_o
);

  // Stimulus obeys the harness assumptions, which are checked as assertions
  // in this build: SIZE is set once before the first enable, ENABLE holds two
  // cycles at least, RESET_INDEX comes only on a ring disabled for three
  // cycles that is not busy, and START never meets ABORT.
  ring_cfg_t   [NumRings-1:0] ring_cfg;
  ring_ctrl_t  [NumRings-1:0] ring_ctrl;
  global_cfg_t                global_cfg;
  logic                       engine_ready;
  slot_info_t  [NumSlots-1:0] slot_info;

  logic                       dma_ready;
  logic                       read_step;
  logic                       write_step;
  status_e                    dma_status;
  field_bits_t                dma_bits;
  logic        [       127:0] beat_data;
  logic                       key_ready;
  logic                       key_step;
  status_e                    key_status;
  logic                       fill_ready;
  logic                       fill_step;
  status_e                    fill_status;
  logic                       const_ready;
  logic                       const_step;
  status_e                    const_status;
  logic        [PoolLevelW-1:0] pool_level;
  logic                       compute_step;
  compute_done_t              compute_done;
  logic                       zeroize_step;

  fv_ring u_harness (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ring_cfg_i    (ring_cfg),
      .ring_ctrl_i   (ring_ctrl),
      .global_cfg_i  (global_cfg),
      .engine_ready_i(engine_ready),
      .slot_info_i   (slot_info),
      .dma_ready_i   (dma_ready),
      .read_step_i   (read_step),
      .write_step_i  (write_step),
      .dma_status_i  (dma_status),
      .dma_bits_i    (dma_bits),
      .beat_data_i   (beat_data),
      .key_ready_i   (key_ready),
      .key_step_i    (key_step),
      .key_status_i  (key_status),
      .fill_ready_i  (fill_ready),
      .fill_step_i   (fill_step),
      .fill_status_i (fill_status),
      .const_ready_i (const_ready),
      .const_step_i  (const_step),
      .const_status_i(const_status),
      .pool_level_i  (pool_level),
      .compute_step_i(compute_step),
      .compute_done_i(compute_done),
      .zeroize_step_i(zeroize_step)
  );

  // ===========================================================================
  // Random helpers
  // ===========================================================================

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic status_e some_status();
    return chance(90) ? ST_OK : status_e'(8'h10 + 8'($urandom % 8));
  endfunction

  // Descriptor of a supported opcode with aligned buffers, or random bytes
  function automatic descriptor_t some_descriptor();
    descriptor_t desc;
    desc = descriptor_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                          $urandom, $urandom});
    if (chance(70)) begin
      desc.opcode      = chance(50) ? OP_MOD_MUL : OP_RSA_PUB;
      desc.slot        = '0;
      desc.curve       = '0;
      desc.reserved0   = '0;
      desc.reserved7   = '0;
      desc.size_bits   = 13'd1024;
      desc.in0_addr    = {$urandom, $urandom} & ~64'hf;
      desc.in1_addr    = {$urandom, $urandom} & ~64'hf;
      desc.in2_addr    = {$urandom, $urandom} & ~64'hf;
      desc.result_addr = {$urandom, $urandom} & ~64'hf;
      desc.in0_len     = LenW'(1 + $urandom % 128);
      desc.in1_len     = LenW'(1 + $urandom % 128);
      desc.in2_len     = 32'd128;
      desc.result_len  = 32'd128;
    end
    return desc;
  endfunction

  // ===========================================================================
  // Registers and control pulses
  // ===========================================================================

  ring_status_t [NumRings-1:0] status;
  logic [NumRings-1:0][2:0] disabled_for_q;
  logic [NumRings-1:0][1:0] held_for_q;
  logic [NumRings-1:0] enable_q;
  logic [31:0] cycle_q;

  assign status = u_harness.ring_status;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q        <= '0;
      ring_cfg       <= '0;
      ring_ctrl      <= '0;
      global_cfg     <= '0;
      slot_info      <= '0;
      engine_ready   <= 1'b0;
      enable_q       <= '0;
      disabled_for_q <= '0;
      held_for_q     <= '0;
      for (int unsigned r = 0; r < NumRings; r++) begin
        ring_cfg[r].size_log2 <= 4'(RingSizeMin + $urandom % 3);
        ring_cfg[r].weight    <= 8'($urandom % 4);
        ring_cfg[r].sq_base   <= {$urandom, $urandom} & ~64'h3f;
        ring_cfg[r].cq_base   <= {$urandom, $urandom} & ~64'h3f;
      end
      global_cfg.watchdog_limit <= 32'd400 + 32'($urandom % 2000);
      global_cfg.width          <= 3'($urandom);
      global_cfg.grant          <= {$urandom, $urandom, $urandom, $urandom};
      for (int unsigned s = 0; s < NumSlots; s++) slot_info[s] <= slot_info_t'($urandom);
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (cycle_q > 32'd20 && chance(30)) engine_ready <= 1'b1;

      for (int unsigned r = 0; r < NumRings; r++) begin
        logic         enable_next;
        logic         write_ctrl;
        ring_index_t  mask;
        mask = ring_index_t'((1 << ring_cfg[r].size_log2) - 1);
        ring_ctrl[r] <= '0;

        // A CTRL write every so often, never twice within two cycles
        enable_next = ring_cfg[r].enable;
        write_ctrl  = held_for_q[r] == 2'd3 && chance(ring_cfg[r].enable ? 1 : 4);
        if (write_ctrl) enable_next = !ring_cfg[r].enable;
        ring_cfg[r].enable <= enable_next;
        held_for_q[r] <= write_ctrl ? 2'd0 : ((held_for_q[r] == 2'd3) ? 2'd3 : held_for_q[r] + 1'b1);
        disabled_for_q[r] <= enable_next ? 3'd0 :
            ((disabled_for_q[r] == 3'd7) ? 3'd7 : disabled_for_q[r] + 1'b1);
        if (write_ctrl && enable_next) ring_ctrl[r].start <= 1'b1;
        else if (ring_cfg[r].enable && chance(1) && !write_ctrl) ring_ctrl[r].abort_ring <= 1'b1;

        // Index reset of a ring disabled for three cycles and idle
        if (!enable_next && disabled_for_q[r] >= 3'd3 && !status[r].busy && chance(10)) begin
          ring_ctrl[r].reset_index <= 1'b1;
          ring_cfg[r].sq_tail      <= '0;
          ring_cfg[r].cq_head      <= '0;
        end else begin
          // Doorbells and completion heads that follow the records
          if (chance(5)) ring_cfg[r].sq_tail <= ring_index_t'($urandom) & mask;
          if (chance(20)) ring_cfg[r].cq_head <= status[r].cq_tail;
        end
      end
    end
  end

  // ===========================================================================
  // Unit and DMA choices
  // ===========================================================================

  descriptor_t desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
    end else if (u_harness.beat_q == 2'd0) begin
      desc_q <= some_descriptor();
    end
  end

  always_comb begin
    beat_data = desc_q[u_harness.beat_q*128+:128];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_ready    <= 1'b0;
      read_step    <= 1'b0;
      write_step   <= 1'b0;
      dma_status   <= ST_OK;
      dma_bits     <= '0;
      key_ready    <= 1'b0;
      key_step     <= 1'b0;
      key_status   <= ST_OK;
      fill_ready   <= 1'b0;
      fill_step    <= 1'b0;
      fill_status  <= ST_OK;
      const_ready  <= 1'b0;
      const_step   <= 1'b0;
      const_status <= ST_OK;
      pool_level   <= '0;
      compute_step <= 1'b0;
      compute_done <= '0;
      zeroize_step <= 1'b0;
    end else begin
      dma_ready    <= chance(80);
      read_step    <= chance(60);
      write_step   <= chance(60);
      dma_status   <= chance(97) ? ST_OK : ST_AXI_READ;
      dma_bits     <= field_bits_t'($urandom % 1025);
      key_ready    <= chance(70);
      key_step     <= chance(20);
      key_status   <= some_status();
      fill_ready   <= chance(70);
      fill_step    <= chance(20);
      fill_status  <= some_status();
      const_ready  <= chance(70);
      const_step   <= chance(20);
      const_status <= some_status();
      pool_level   <= PoolLevelW'($urandom % (PoolWords + 1));
      compute_step <= chance(5);
      compute_done <= compute_done_t'($urandom);
      compute_done.status <= some_status();
      zeroize_step <= chance(30);
    end
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starts_o       <= '0;
      completions_o  <= '0;
      index_resets_o <= '0;
    end else begin
      if (|u_harness.job_start) starts_o <= starts_o + 1'b1;
      if (u_harness.complete) completions_o <= completions_o + 1'b1;
      for (int unsigned r = 0; r < NumRings; r++) begin
        if (ring_ctrl[r].reset_index) index_resets_o <= index_resets_o + 1'b1;
      end
    end
  end

endmodule
