// =============================================================================
// tb_pri_csr.sv : register file test through AXI4-Lite
// =============================================================================

module tb_pri_csr;
  import pri_pkg::*;

  localparam longint unsigned CycleBound = 200000;
  localparam int unsigned TransferBound = 200;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                        clk;
  logic                        rst_n;
  axil_req_t                   axil_req;
  axil_rsp_t                   axil_rsp;
  ring_cfg_t    [NumRings-1:0] ring_cfg;
  ring_ctrl_t   [NumRings-1:0] ring_ctrl;
  ring_status_t [NumRings-1:0] ring_status;
  logic         [NumRings-1:0] ring_event;
  err_event_t                  err_event;
  global_cfg_t                 global_cfg;
  logic         [NumSlots-1:0] slot_clear;
  slot_info_t   [NumSlots-1:0] slot_info;
  logic                        key_load_error;
  logic                        guard_alarm;
  logic                        engine_ready;
  logic         [NumRings-1:0] irq_ring;
  logic                        irq_error;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pri_csr dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .axil_req_i      (axil_req),
      .axil_rsp_o      (axil_rsp),
      .ring_cfg_o      (ring_cfg),
      .ring_ctrl_o     (ring_ctrl),
      .ring_status_i   (ring_status),
      .ring_event_i    (ring_event),
      .err_event_i     (err_event),
      .global_cfg_o    (global_cfg),
      .slot_clear_o    (slot_clear),
      .slot_info_i     (slot_info),
      .key_load_error_i(key_load_error),
      .guard_alarm_i   (guard_alarm),
      .engine_ready_i  (engine_ready),
      .irq_ring_o      (irq_ring),
      .irq_error_o     (irq_error)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint unsigned cycle;
  int              errors;
  int unsigned     seed;
  int unsigned     stall_percent;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleBound) begin
      $display("FAIL csr_registers: cycle watchdog expired at %0d cycles", cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 30) $display("  error at cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit stall();
    return ($urandom % 100) < stall_percent;
  endfunction

  // Control pulses seen from the register file
  int                  starts      [NumRings];
  int                  aborts      [NumRings];
  int                  index_resets[NumRings];
  logic [NumSlots-1:0] slot_clears;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NumRings; r++) begin
        if (ring_ctrl[r].start) starts[r]++;
        if (ring_ctrl[r].abort_ring) aborts[r]++;
        if (ring_ctrl[r].reset_index) index_resets[r]++;
      end
      slot_clears |= slot_clear;
    end
  end

  // ===========================================================================
  // Bus driver
  // ===========================================================================

  // AW and W go out independently, each after its own random delay
  task automatic axil_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                            output logic [1:0] resp);
    longint unsigned start;
    bit              aw_done;
    bit              w_done;
    int              aw_delay;
    int              w_delay;
    aw_done  = 0;
    w_done   = 0;
    aw_delay = $urandom % 4;
    w_delay  = $urandom % 4;
    start    = cycle;
    while (!aw_done || !w_done) begin
      axil_req.aw_valid <= !aw_done && (aw_delay == 0);
      axil_req.aw_addr  <= addr;
      axil_req.w_valid  <= !w_done && (w_delay == 0);
      axil_req.w_data   <= data;
      axil_req.w_strb   <= strb;
      @(posedge clk);
      if (axil_req.aw_valid && axil_rsp.aw_ready) aw_done = 1;
      if (axil_req.w_valid && axil_rsp.w_ready) w_done = 1;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      if (cycle - start > TransferBound) begin
        error($sformatf("write to %h not accepted", addr));
        break;
      end
    end
    axil_req.aw_valid <= 1'b0;
    axil_req.w_valid  <= 1'b0;
    start = cycle;
    forever begin
      axil_req.b_ready <= !stall();
      @(posedge clk);
      if (axil_rsp.b_valid && axil_req.b_ready) break;
      if (cycle - start > TransferBound) begin
        error($sformatf("no write response for %h", addr));
        break;
      end
    end
    resp = axil_rsp.b_resp;
    axil_req.b_ready <= 1'b0;
  endtask

  task automatic axil_read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    longint unsigned start;
    start = cycle;
    axil_req.ar_valid <= 1'b1;
    axil_req.ar_addr  <= addr;
    forever begin
      @(posedge clk);
      if (axil_rsp.ar_ready) break;
      if (cycle - start > TransferBound) begin
        error($sformatf("read of %h not accepted", addr));
        break;
      end
    end
    axil_req.ar_valid <= 1'b0;
    start = cycle;
    forever begin
      axil_req.r_ready <= !stall();
      @(posedge clk);
      if (axil_rsp.r_valid && axil_req.r_ready) break;
      if (cycle - start > TransferBound) begin
        error($sformatf("no read data for %h", addr));
        break;
      end
    end
    data = axil_rsp.r_data;
    resp = axil_rsp.r_resp;
    axil_req.r_ready <= 1'b0;
  endtask

  task automatic write_ok(logic [11:0] addr, logic [31:0] data);
    logic [1:0] resp;
    axil_write(addr, data, 4'hf, resp);
    if (resp != AxiRespOkay) error($sformatf("write %h answered %0d", addr, resp));
    // Let the pulse monitors see the write's effects
    @(posedge clk);
  endtask

  task automatic check_read(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    if (resp != AxiRespOkay) error($sformatf("read %s (%h) answered %0d", what, addr, resp));
    if (data !== expected) begin
      error($sformatf("%s (%h) reads %h, expected %h", what, addr, data, expected));
    end
  endtask

  function automatic logic [11:0] ring_reg(int ring, logic [5:0] offset);
    return RegRingBase + 12'(ring * RingStride) + 12'(offset);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_values();
    check_read(RegId, 32'h5052_4b41, "ID");
    check_read(RegVersion, 32'h0001_0000, "VERSION");
    check_read(RegStatus, 32'h0, "STATUS before the sweeps");
    check_read(RegIrqStatus, 32'h0, "IRQ_STATUS");
    check_read(RegIrqEnable, 32'h0, "IRQ_ENABLE");
    check_read(RegWatchdog, 32'h0, "WATCHDOG");
    check_read(RegWidth, 32'h6, "WIDTH");
    check_read(RegSlotStatus, 32'h0, "SLOT_STATUS");
    check_read(RegSlotClear, 32'h0, "SLOT_CLEAR");
    check_read(RegErrInfo, 32'h0, "ERR_INFO");
    check_read(RegErrCount, 32'h0, "ERR_COUNT");
    check_read(RegKeyStatus, 32'h0, "KEY_STATUS");
    for (int k = 0; k < NumSlots; k++) check_read(RegSlotGrant + 12'(4 * k), 0, "SLOT_GRANT");
    for (int r = 0; r < NumRings; r++) begin
      check_read(ring_reg(r, RrSqBaseLo), 0, "SQ_BASE_LO");
      check_read(ring_reg(r, RrSqBaseHi), 0, "SQ_BASE_HI");
      check_read(ring_reg(r, RrCqBaseLo), 0, "CQ_BASE_LO");
      check_read(ring_reg(r, RrCqBaseHi), 0, "CQ_BASE_HI");
      check_read(ring_reg(r, RrSize), 2, "SIZE");
      check_read(ring_reg(r, RrCtrl), 0, "CTRL");
      check_read(ring_reg(r, RrWeight), 1, "WEIGHT");
      check_read(ring_reg(r, RrSqTail), 0, "SQ_TAIL");
      check_read(ring_reg(r, RrSqHead), 0, "SQ_HEAD");
      check_read(ring_reg(r, RrCqTail), 0, "CQ_TAIL");
      check_read(ring_reg(r, RrCqHead), 0, "CQ_HEAD");
      check_read(ring_reg(r, RrStatus), 0, "ring STATUS");
    end
    if (global_cfg.width != 3'd6 || global_cfg.watchdog_limit != 0 || global_cfg.grant != 0) begin
      error("global settings differ from reset values");
    end
    if (irq_ring != 0 || irq_error) error("interrupt raised after reset");
  endtask

  task automatic test_access();
    logic [1:0] resp;
    int r;
    logic [11:0] unmapped[11] = '{
        12'h00c,
        12'h034,
        12'h03c,
        12'h080,
        12'h0fc,
        12'h130,
        12'h2fc,
        12'h300,
        12'hffc,
        12'h002,
        12'h105
    };

    // Read-write registers and their masks
    write_ok(RegWatchdog, 32'hdead_beef);
    check_read(RegWatchdog, 32'hdead_beef, "WATCHDOG");
    if (global_cfg.watchdog_limit != 32'hdead_beef) error("watchdog limit not driven");
    write_ok(RegWidth, 32'hffff_fff5);
    check_read(RegWidth, 32'h5, "WIDTH");
    if (global_cfg.width != 3'd5) error("width not driven");
    write_ok(RegSlotGrant + 12'(4 * 5), 32'h1234_56a5);
    check_read(RegSlotGrant + 12'(4 * 5), 32'ha5, "SLOT_GRANT[5]");
    if (global_cfg.grant[5] != 8'ha5) error("grant not driven");

    r = 3;
    write_ok(ring_reg(r, RrSqBaseLo), 32'h8765_43ff);
    check_read(ring_reg(r, RrSqBaseLo), 32'h8765_43c0, "SQ_BASE_LO");
    write_ok(ring_reg(r, RrSqBaseHi), 32'h0000_0012);
    write_ok(ring_reg(r, RrCqBaseLo), 32'h0000_107f);
    write_ok(ring_reg(r, RrCqBaseHi), 32'hffff_0000);
    check_read(ring_reg(r, RrCqBaseLo), 32'h0000_1040, "CQ_BASE_LO");
    if (ring_cfg[r].sq_base != 64'h12_8765_43c0 || ring_cfg[r].cq_base != 64'hffff_0000_0000_1040)
    begin
      error("ring bases not driven");
    end
    write_ok(ring_reg(r, RrWeight), 32'h0000_0109);
    check_read(ring_reg(r, RrWeight), 32'h09, "WEIGHT");

    // SIZE is clamped to 2..12 and ignored while the ring is enabled
    write_ok(ring_reg(r, RrSize), 0);
    check_read(ring_reg(r, RrSize), 2, "SIZE clamped low");
    write_ok(ring_reg(r, RrSize), 13);
    check_read(ring_reg(r, RrSize), 12, "SIZE clamped high");
    write_ok(ring_reg(r, RrSize), 32'h8000_0003);
    check_read(ring_reg(r, RrSize), 12, "SIZE clamped high bit");
    write_ok(ring_reg(r, RrSize), 3);
    check_read(ring_reg(r, RrSize), 3, "SIZE");

    // Doorbell and completion head are masked to the ring size
    write_ok(ring_reg(r, RrSqTail), 32'h0000_0ffd);
    check_read(ring_reg(r, RrSqTail), 32'h5, "SQ_TAIL masked");
    write_ok(ring_reg(r, RrCqHead), 32'h0000_000e);
    check_read(ring_reg(r, RrCqHead), 32'h6, "CQ_HEAD masked");
    if (ring_cfg[r].sq_tail != 5 || ring_cfg[r].cq_head != 6) error("indices not driven");

    // CTRL: ENABLE reads back, ABORT and RESET_INDEX read zero
    write_ok(ring_reg(r, RrCtrl), 32'h3);
    check_read(ring_reg(r, RrCtrl), 32'h1, "CTRL");
    if (starts[r] != 1 || aborts[r] != 1) error("start and abort pulses missing");
    if (!ring_cfg[r].enable) error("enable not driven");
    write_ok(ring_reg(r, RrSize), 5);
    check_read(ring_reg(r, RrSize), 3, "SIZE written while enabled");
    write_ok(ring_reg(r, RrCtrl), 32'h4);  // disables, RESET_INDEX ignored while enabled
    if (index_resets[r] != 0) error("index reset of an enabled ring");
    ring_status[r].busy = 1'b1;
    write_ok(ring_reg(r, RrCtrl), 32'h4);
    if (index_resets[r] != 0) error("index reset of a busy ring");
    ring_status[r].busy = 1'b0;
    write_ok(ring_reg(r, RrCtrl), 32'h4);
    if (index_resets[r] != 1) error("index reset missing");
    check_read(ring_reg(r, RrSqTail), 0, "SQ_TAIL after index reset");
    check_read(ring_reg(r, RrCqHead), 0, "CQ_HEAD after index reset");
    check_read(ring_reg(r, RrCtrl), 0, "CTRL after disable");
    if (starts[r] != 1) error("start pulse without ENABLE");

    // Read-only registers ignore writes
    write_ok(RegId, 0);
    check_read(RegId, IdValue, "ID after write");
    ring_status[r].sq_head = 12'h123;
    ring_status[r].cq_tail = 12'h456;
    ring_status[r].phase   = 1'b1;
    ring_status[r].stopped = 1'b1;
    write_ok(ring_reg(r, RrSqHead), 0);
    check_read(ring_reg(r, RrSqHead), 32'h123, "SQ_HEAD");
    check_read(ring_reg(r, RrCqTail), 32'h456, "CQ_TAIL");
    check_read(ring_reg(r, RrStatus), 32'ha, "ring STATUS");
    engine_ready = 1'b1;
    check_read(RegStatus, 32'h1, "STATUS ready");
    slot_info[3].loaded  = 1'b1;
    slot_info[15].loaded = 1'b1;
    check_read(RegSlotStatus, 32'h8008, "SLOT_STATUS");

    // SLOT_CLEAR pulses and reads zero
    slot_clears = '0;
    write_ok(RegSlotClear, 32'hffff_8001);
    check_read(RegSlotClear, 0, "SLOT_CLEAR");
    if (slot_clears != 16'h8001) error($sformatf("slot clears %h", slot_clears));

    // Unmapped addresses, misaligned addresses and partial strobes
    foreach (unmapped[i]) begin
      logic [31:0] data;
      axil_read(unmapped[i], data, resp);
      if (resp != AxiRespSlverr || data != 0)
        error($sformatf("read of %h not SLVERR", unmapped[i]));
      axil_write(unmapped[i], 32'hffff_ffff, 4'hf, resp);
      if (resp != AxiRespSlverr) error($sformatf("write of %h not SLVERR", unmapped[i]));
    end
    axil_write(RegWatchdog, 32'h1, 4'h7, resp);
    if (resp != AxiRespSlverr) error("partial strobe not SLVERR");
    axil_write(ring_reg(r, RrWeight), 32'h1, 4'h1, resp);
    if (resp != AxiRespSlverr) error("partial strobe not SLVERR");
    check_read(RegWatchdog, 32'hdead_beef, "WATCHDOG after partial write");
    check_read(ring_reg(r, RrWeight), 32'h09, "WEIGHT after partial write");
  endtask

  task automatic test_interrupts();
    logic [31:0] data;
    logic [ 1:0] resp;

    write_ok(RegIrqEnable, 32'h7ff);
    check_read(RegIrqEnable, 32'h7ff, "IRQ_ENABLE");

    // Completion events of two rings
    @(posedge clk);
    ring_event <= 8'h81;
    @(posedge clk);
    ring_event <= 8'h00;
    @(posedge clk);
    check_read(RegIrqStatus, 32'h81, "IRQ_STATUS after events");
    if (irq_ring != 8'h81) error("ring interrupts not raised");
    write_ok(RegIrqStatus, 32'h01);
    check_read(RegIrqStatus, 32'h80, "IRQ_STATUS after clear");

    // Input error: logged, no JOB_FAULT. Fault: JOB_FAULT and the error line.
    @(posedge clk);
    err_event <= '{
        valid: 1'b1,
        ring: 3'd5,
        index: 12'habc,
        status: ST_SLOT_EMPTY,
        record_failed: 1'b0
    };
    @(posedge clk);
    err_event <= '0;
    check_read(RegErrInfo, 32'h8abc_051a, "ERR_INFO input error");
    check_read(RegIrqStatus, 32'h80, "IRQ_STATUS after input error");
    if (irq_error) error("input error raised the error interrupt");
    @(posedge clk);
    err_event <= '{
        valid: 1'b1,
        ring: 3'd2,
        index: 12'h007,
        status: ST_AXI_WRITE,
        record_failed: 1'b0
    };
    @(posedge clk);
    err_event <= '{
        valid: 1'b1,
        ring: 3'd1,
        index: 12'h001,
        status: ST_OK,
        record_failed: 1'b1
    };
    @(posedge clk);
    err_event <= '0;
    check_read(RegErrInfo, 32'h8001_0900, "ERR_INFO record failure");
    check_read(RegErrCount, 3, "ERR_COUNT");
    check_read(RegIrqStatus, 32'h180, "IRQ_STATUS after fault");
    if (!irq_error) error("fault did not raise the error interrupt");
    write_ok(RegErrCount, 32'h0);
    check_read(RegErrCount, 0, "ERR_COUNT after write");
    write_ok(RegIrqStatus, 32'h100);
    if (irq_error) error("error interrupt after clear");

    // Key-load errors count and saturate
    for (int i = 0; i < 300; i++) begin
      @(posedge clk);
      key_load_error <= 1'b1;
      @(posedge clk);
      key_load_error <= 1'b0;
    end
    check_read(RegKeyStatus, 32'hff, "KEY_STATUS saturated");
    check_read(RegIrqStatus, 32'h280, "IRQ_STATUS key error");
    write_ok(RegKeyStatus, 32'h1234);
    check_read(RegKeyStatus, 0, "KEY_STATUS after write");

    // ALARM is set on the rising edge, STATUS shows the level
    guard_alarm = 1'b1;
    check_read(RegStatus, 32'h3, "STATUS alarm");
    check_read(RegIrqStatus, 32'h680, "IRQ_STATUS alarm");
    write_ok(RegIrqStatus, 32'h600);
    check_read(RegIrqStatus, 32'h080, "IRQ_STATUS alarm cleared");

    // A set in the cycle of the clearing write wins
    fork
      write_ok(RegIrqStatus, 32'h80);
      begin
        forever begin
          @(negedge clk);
          if (dut.write && dut.write_addr == RegIrqStatus) break;
        end
        ring_event = 8'h80;
        @(negedge clk);
        ring_event = 8'h00;
      end
    join
    check_read(RegIrqStatus, 32'h080, "IRQ_STATUS set and clear in one cycle");

    // Interrupt enables gate the outputs
    write_ok(RegIrqEnable, 32'h000);
    if (irq_ring != 0 || irq_error) error("disabled interrupt raised");
    axil_read(RegIrqStatus, data, resp);
    if (data != 32'h080) error("enable changed the status");
  endtask

  // Both halves of a write, with no response taken
  task automatic offer_write(logic [11:0] addr, logic [31:0] data);
    longint unsigned start;
    bit              aw_done;
    bit              w_done;
    aw_done = 0;
    w_done  = 0;
    start   = cycle;
    axil_req.aw_addr <= addr;
    axil_req.w_data  <= data;
    axil_req.w_strb  <= 4'hf;
    while (!aw_done || !w_done) begin
      axil_req.aw_valid <= !aw_done;
      axil_req.w_valid  <= !w_done;
      @(posedge clk);
      if (axil_req.aw_valid && axil_rsp.aw_ready) aw_done = 1;
      if (axil_req.w_valid && axil_rsp.w_ready) w_done = 1;
      if (cycle - start > TransferBound) begin
        error($sformatf("write of %h not accepted", addr));
        break;
      end
    end
    axil_req.aw_valid <= 1'b0;
    axil_req.w_valid  <= 1'b0;
  endtask

  task automatic take_response();
    longint unsigned start;
    start = cycle;
    axil_req.b_ready <= 1'b1;
    forever begin
      @(posedge clk);
      if (axil_rsp.b_valid) break;
      if (cycle - start > TransferBound) begin
        error("no write response");
        break;
      end
    end
    axil_req.b_ready <= 1'b0;
  endtask

  // A held write waits for the previous response, reads go on meanwhile
  task automatic test_channels();
    axil_req.b_ready <= 1'b0;
    offer_write(RegWatchdog, 32'h11);
    offer_write(RegWidth, 32'h3);
    repeat (5) @(posedge clk);
    if (axil_rsp.aw_ready || axil_rsp.w_ready) error("third write accepted while two are open");
    check_read(RegWatchdog, 32'h11, "first write while its response waits");
    check_read(RegWidth, 32'h5, "second write before the first response is taken");
    take_response();
    take_response();
    check_read(RegWidth, 32'h3, "second write after the responses");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_pri_csr: seed %0d", seed);
    stall_percent  = 40;
    rst_n          = 1'b0;
    axil_req       = '0;
    ring_status    = '0;
    ring_event     = '0;
    err_event      = '0;
    slot_info      = '0;
    key_load_error = 1'b0;
    guard_alarm    = 1'b0;
    engine_ready   = 1'b0;
    slot_clears    = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    test_reset_values();
    test_access();
    test_interrupts();
    test_channels();

    if (errors == 0) $display("PASS csr_registers (%0d cycles)", cycle);
    else $display("FAIL csr_registers: %0d errors", errors);
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  end

endmodule
