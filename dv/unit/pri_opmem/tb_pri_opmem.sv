// =============================================================================
// tb_pri_opmem.sv : unit testbench of the operand memory
// =============================================================================

module tb_pri_opmem;
  import pri_pkg::*;

  localparam int unsigned SweepBound = 600;
  localparam int unsigned ZeroizeBound = 2000;
  localparam longint unsigned CycleBound = 200000;
  localparam int unsigned MacroWidth = 34;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                                clk;
  logic                                rst_n;
  opmem_port_req_t [NumRequesters-1:0] req;
  opmem_port_gnt_t [NumRequesters-1:0] gnt;
  opmem_port_rsp_t [NumRequesters-1:0] rsp;
  logic                                compute_active;
  logic                                compute_window;
  logic                                zeroize_valid;
  logic                                zeroize_window;
  logic                                zeroize_done;
  logic                                sweep_done;
  opmem_fault_t                        fault;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pri_opmem dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .req_i           (req),
      .gnt_o           (gnt),
      .rsp_o           (rsp),
      .compute_active_i(compute_active),
      .compute_window_i(compute_window),
      .zeroize_valid_i (zeroize_valid),
      .zeroize_window_i(zeroize_window),
      .zeroize_done_o  (zeroize_done),
      .sweep_done_o    (sweep_done),
      .fault_o         (fault)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint unsigned cycle;
  longint unsigned release_cycle;
  int              errors;
  int              failed_tests;
  int              passed_tests;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleBound) begin
      $display("FAIL tb_pri_opmem: cycle watchdog expired at %0d cycles", cycle);
      $finish;
    end
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 20) begin
      $display("  error at cycle %0d: %s", cycle, text);
    end
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Shadow of every word. A word is unknown before the sweep and may read as
  // either its old value or zero while its window is being zeroized.
  word_t shadow_data    [OpmemWords];
  bit    shadow_tag     [OpmemWords];
  bit    shadow_bad     [OpmemWords];
  bit    shadow_known   [OpmemWords];
  int    zeroing_window;

  typedef struct {
    bit    valid;
    bit    zero;
    bit    known;
    bit    either;
    word_t data;
    bit    tag;
    bit    bad;
    bit    window;
  } expect_t;

  expect_t     stage1             [NumRequesters] [NumBanks];
  expect_t     stage2             [NumRequesters] [NumBanks];
  bit          fault_next;
  bit          fault_next_window;
  int unsigned grant_count        [NumRequesters];
  int unsigned zeroize_done_count;
  int unsigned parity_error_count;

  function automatic bit out_of_window(int r, opmem_addr_t addr);
    return (r < NumCompute) && (!compute_active || (addr[OpmemAddrW-1] != compute_window));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (stage1[r, b]) stage1[r][b] = '{default: 0};
      foreach (stage2[r, b]) stage2[r][b] = '{default: 0};
      fault_next = 0;
    end else begin
      bit      parity_expected;
      bit      parity_window_seen[            2];
      expect_t next1             [NumRequesters] [NumBanks];

      // Responses of reads granted two cycles ago
      parity_expected    = 0;
      parity_window_seen = '{0, 0};
      for (int r = 0; r < NumRequesters; r++) begin
        for (int b = 0; b < NumBanks; b++) begin
          expect_t e;
          bit      data_ok;
          bit      zero_ok;
          e = stage2[r][b];
          if (!e.valid && (rsp[r][b].rdata !== '0 || rsp[r][b].secret !== 0)) begin
            error($sformatf("requester %0d bank %0d sees read data it did not ask for", r, b));
          end
          if (rsp[r][b].rvalid !== e.valid) begin
            error($sformatf(
                  "rvalid of requester %0d bank %0d is %b, expected %b",
                  r,
                  b,
                  rsp[r][b].rvalid,
                  e.valid
                  ));
          end else if (e.valid) begin
            if (e.zero) begin
              if (rsp[r][b].rdata !== '0 || rsp[r][b].parity_error || rsp[r][b].secret) begin
                error($sformatf("refused read of requester %0d bank %0d returned data", r, b));
              end
            end else if (e.known) begin
              data_ok = (rsp[r][b].rdata === e.data) && (rsp[r][b].secret === e.tag) &&
                  (rsp[r][b].parity_error === e.bad);
              zero_ok = e.either && (rsp[r][b].rdata === '0) && !rsp[r][b].secret &&
                  !rsp[r][b].parity_error;
              if (!data_ok && !zero_ok) begin
                error($sformatf(
                      "read of requester %0d bank %0d: data %h tag %b parity %b, expected %h %b %b",
                      r,
                      b,
                      rsp[r][b].rdata,
                      rsp[r][b].secret,
                      rsp[r][b].parity_error,
                      e.data,
                      e.tag,
                      e.bad
                      ));
              end
              if (rsp[r][b].parity_error === 1'b1) begin
                parity_error_count++;
              end
              if (data_ok && e.bad) begin
                parity_expected              = 1;
                parity_window_seen[e.window] = 1;
              end
            end
          end
        end
      end

      // Fault port
      if (fault.parity !== parity_expected) begin
        error($sformatf("fault parity is %b, expected %b", fault.parity, parity_expected));
      end
      if (fault.window_addr !== fault_next) begin
        error($sformatf("fault window_addr is %b, expected %b", fault.window_addr, fault_next));
      end
      if (fault_next && fault.window !== fault_next_window) begin
        error("window fault names the wrong window");
      end else if (!fault_next && parity_expected && (parity_window_seen[0] != parity_window_seen[1])
                   && fault.window !== parity_window_seen[1]) begin
        error("parity fault names the wrong window");
      end

      // Grants and effects of this cycle
      foreach (next1[r, b]) next1[r][b] = '{default: 0};
      fault_next = 0;
      for (int b = 0; b < NumBanks; b++) begin
        int winner;
        winner = -1;
        for (int r = 0; r < NumRequesters; r++) begin
          if (req[r][b].valid && winner < 0) winner = r;
        end
        if (!sweep_done) winner = -1;
        for (int r = 0; r < NumRequesters; r++) begin
          if (gnt[r][b] !== (r == winner)) begin
            error($sformatf(
                  "grant of requester %0d bank %0d is %b, expected %b", r, b, gnt[r][b], r == winner
                  ));
          end
        end
        if (winner >= 0) begin
          opmem_req_t q;
          int         word;
          q    = req[winner][b];
          word = int'(q.addr);
          grant_count[winner]++;
          if (out_of_window(winner, q.addr)) begin
            fault_next        = 1;
            fault_next_window = compute_window;
            if (!q.write) begin
              next1[winner][b].valid = 1;
              next1[winner][b].zero  = 1;
            end
          end else if (q.write) begin
            shadow_data[word]  = q.wdata;
            shadow_tag[word]   = (winner == RQ_KEY);
            // The parity of the array and the ALU is stored as it comes
            shadow_bad[word]   = ((winner == RQ_MONT) || (winner == RQ_MALU)) &&
                (q.wparity != ^q.wdata);
            shadow_known[word] = 1;
          end else begin
            next1[winner][b].valid  = 1;
            next1[winner][b].known  = shadow_known[word];
            next1[winner][b].either = (zeroing_window == int'(q.addr[OpmemAddrW-1]));
            next1[winner][b].data   = shadow_data[word];
            next1[winner][b].tag    = shadow_tag[word];
            next1[winner][b].bad    = shadow_bad[word];
            next1[winner][b].window = q.addr[OpmemAddrW-1];
          end
        end
      end
      stage2 = stage1;
      stage1 = next1;

      // Zeroize completion
      if (zeroize_done) begin
        zeroize_done_count++;
        if (zeroing_window < 0) begin
          error("zeroize_done without a request");
        end else begin
          for (int w = 0; w < OpmemWords; w++) begin
            if (w / WindowWords == zeroing_window) begin
              shadow_data[w]  = '0;
              shadow_tag[w]   = 0;
              shadow_bad[w]   = 0;
              shadow_known[w] = 1;
            end
          end
          zeroing_window = -1;
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  task automatic idle_requests();
    req           = '0;
    zeroize_valid = 0;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 0;
    idle_requests();
    compute_active = 0;
    compute_window = 0;
    zeroize_window = 0;
    foreach (shadow_known[w]) shadow_known[w] = 0;
    zeroing_window = -1;
    repeat (3) @(negedge clk);
    rst_n         = 1;
    release_cycle = cycle;
  endtask

  // Returns the number of cycles after reset release in which no request
  // could be granted
  task automatic wait_sweep(output int cycles);
    while (!sweep_done) begin
      @(negedge clk);
      if (cycle - release_cycle > SweepBound) begin
        error("reset sweep did not end within its bound");
        break;
      end
    end
    cycles = int'(cycle - release_cycle);
  endtask

  logic sweep_done_seen;

  always @(posedge clk) begin
    sweep_done_seen <= rst_n && sweep_done;
    if (rst_n && sweep_done && !sweep_done_seen) begin
      foreach (shadow_known[w]) begin
        shadow_data[w]  = '0;
        shadow_tag[w]   = 0;
        shadow_bad[w]   = 0;
        shadow_known[w] = 1;
      end
    end
  end

  function automatic opmem_req_t make_req(int b, bit write, int window, int span);
    opmem_req_t q;
    int         row = $urandom_range(span - 1);
    q.valid = 1;
    q.write = write;
    q.addr  = opmem_addr_t'((window << WindowAddrW) | (row << 2) | b);
    q.wdata = {$urandom, $urandom};
    q.wparity = ^q.wdata;
    return q;
  endfunction

  // One cycle of random traffic. Compute requesters stay in their window
  // unless stray is set.
  task automatic random_cycle(int valid_percent, int write_percent, int span, int stray_percent);
    @(negedge clk);
    for (int r = 0; r < NumRequesters; r++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if ($urandom_range(99) < valid_percent) begin
          int window;
          if (r < NumCompute) begin
            window = ($urandom_range(99) < stray_percent) ? !compute_window : compute_window;
          end else begin
            window = $urandom_range(1);
          end
          if (zeroing_window >= 0) window = !zeroing_window;
          req[r][b] = make_req(b, $urandom_range(99) < write_percent, window, span);
        end else begin
          req[r][b] = '0;
        end
      end
    end
  endtask

  task automatic write_word_parity(int r, opmem_addr_t addr, word_t data, bit parity);
    int b = int'(addr[1:0]);
    @(negedge clk);
    req               = '0;
    req[r][b].valid   = 1;
    req[r][b].write   = 1;
    req[r][b].addr    = addr;
    req[r][b].wdata   = data;
    req[r][b].wparity = parity;
    @(posedge clk);
    if (!gnt[r][b]) error("single write was not granted");
    @(negedge clk);
    req = '0;
  endtask

  task automatic write_word(int r, opmem_addr_t addr, word_t data);
    int b = int'(addr[1:0]);
    @(negedge clk);
    req             = '0;
    req[r][b].valid = 1;
    req[r][b].write = 1;
    req[r][b].addr  = addr;
    req[r][b].wdata = data;
    req[r][b].wparity = ^data;
    @(posedge clk);
    if (!gnt[r][b]) error("single write was not granted");
    @(negedge clk);
    req = '0;
  endtask

  task automatic read_word(int r, opmem_addr_t addr);
    int b = int'(addr[1:0]);
    @(negedge clk);
    req             = '0;
    req[r][b].valid = 1;
    req[r][b].addr  = addr;
    @(negedge clk);
    req = '0;
    repeat (3) @(negedge clk);
  endtask

  task automatic read_all();
    for (int row = 0; row < OpmemWords / NumBanks; row++) begin
      @(negedge clk);
      for (int b = 0; b < NumBanks; b++) begin
        req[RQ_DMA][b].valid = 1;
        req[RQ_DMA][b].write = 0;
        req[RQ_DMA][b].addr  = opmem_addr_t'(row * NumBanks + b);
      end
    end
    @(negedge clk);
    req = '0;
    repeat (3) @(negedge clk);
  endtask

  // ===========================================================================
  // Fault injection through the array
  // ===========================================================================

`ifdef PRI_USE_MACROS
  `define PRI_MACRO_MEM(B, R, C) dut.g_bank[B].u_bank.u_ram.g_macro.g_row[R].g_col[C].u_macro.mem
  `define PRI_FLIP(B, R, C) \
  if (select == (B) * 4 + (R) * 2 + (C)) \
    `PRI_MACRO_MEM(B, R, C)[entry][position] = ~`PRI_MACRO_MEM(B, R, C)[entry][position];
`else
  `define PRI_FLOP_MEM(B) dut.g_bank[B].u_bank.u_ram.g_flop.mem_q
  `define PRI_FLIP(B) \
  if (bank == B) `PRI_FLOP_MEM(B)[row][bit_index] = ~`PRI_FLOP_MEM(B)[row][bit_index];
`endif

  task automatic flip_bit(opmem_addr_t addr, int bit_index);
    int bank = int'(addr[1:0]);
    int row = int'(addr[OpmemAddrW-1:2]);
    int word = int'(addr);
`ifdef PRI_USE_MACROS
    int entry = row % 256;
    int position = bit_index % MacroWidth;
    int select = bank * 4 + (row / 256) * 2 + bit_index / MacroWidth;
    `PRI_FLIP(0, 0, 0)
    `PRI_FLIP(0, 0, 1)
    `PRI_FLIP(0, 1, 0)
    `PRI_FLIP(0, 1, 1)
    `PRI_FLIP(1, 0, 0)
    `PRI_FLIP(1, 0, 1)
    `PRI_FLIP(1, 1, 0)
    `PRI_FLIP(1, 1, 1)
    `PRI_FLIP(2, 0, 0)
    `PRI_FLIP(2, 0, 1)
    `PRI_FLIP(2, 1, 0)
    `PRI_FLIP(2, 1, 1)
    `PRI_FLIP(3, 0, 0)
    `PRI_FLIP(3, 0, 1)
    `PRI_FLIP(3, 1, 0)
    `PRI_FLIP(3, 1, 1)
`else
    `PRI_FLIP(0)
    `PRI_FLIP(1)
    `PRI_FLIP(2)
    `PRI_FLIP(3)
`endif
    if (bit_index < WordW) begin
      shadow_data[word][bit_index] = ~shadow_data[word][bit_index];
    end else if (bit_index == WordW + 1) begin
      shadow_tag[word] = ~shadow_tag[word];
    end
    shadow_bad[word] = ~shadow_bad[word];
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic finish_test(string name, int errors_before, string detail = "");
    if (errors == errors_before) begin
      passed_tests++;
      $display("PASS %s%s", name, detail);
    end else begin
      failed_tests++;
      $display("FAIL %s: %0d errors", name, errors - errors_before);
    end
  endtask

  // Every requester offers reads from reset on. Nothing is granted before the
  // sweep ends, the first cycle after it serves reads, and every word is zero.
  task automatic test_reset_sweep();
    int errors_at_start = errors;
    int cycles;
    int first_grants;
    apply_reset();
    @(negedge clk);
    for (int r = 0; r < NumRequesters; r++) begin
      for (int b = 0; b < NumBanks; b++) begin
        req[r][b] = make_req(b, 0, (r < NumCompute) ? 0 : 1, 256);
      end
    end
    compute_active = 1;
    compute_window = 0;
    wait_sweep(cycles);
    first_grants = 0;
    @(posedge clk);
    for (int b = 0; b < NumBanks; b++) first_grants += int'(gnt[RQ_MONT][b]);
    if (first_grants != NumBanks) error("no read grant in the first cycle after the sweep");
    @(negedge clk);
    req = '0;
    repeat (3) @(negedge clk);
    compute_active = 0;
    read_all();
    if (cycles < OpmemWords / NumBanks) error("sweep ended before every row was written");
    $display("MEASURE opmem_sweep_cycles %0d", cycles);
    finish_test("opmem_reset_sweep", errors_at_start);
  endtask

  // All seven requesters on every lane at once
  task automatic test_all_requesters();
    int          errors_at_start = errors;
    int unsigned start_count              [NumRequesters];
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    compute_active = 1;
    compute_window = 1;
    start_count    = grant_count;
    for (int i = 0; i < 400; i++) begin
      @(negedge clk);
      for (int r = 0; r < NumRequesters; r++) begin
        for (int b = 0; b < NumBanks; b++) begin
          req[r][b] = make_req(b, $urandom_range(1), (r < NumCompute) ? 1 : 0, 256);
        end
      end
      // Peel off higher requesters now and then so each level gets served
      for (int b = 0; b < NumBanks; b++) begin
        int drop = $urandom_range(NumRequesters - 1);
        for (int r = 0; r < drop; r++) req[r][b].valid = 0;
      end
    end
    @(negedge clk);
    req = '0;
    repeat (3) @(negedge clk);
    for (int r = 0; r < NumRequesters; r++) begin
      if (grant_count[r] == start_count[r]) error($sformatf("requester %0d never granted", r));
    end
    finish_test("opmem_all_requesters", errors_at_start);
  endtask

  task automatic test_random_traffic();
    int errors_at_start = errors;
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    for (int phase = 0; phase < 4; phase++) begin
      compute_active = (phase != 3);
      compute_window = phase[0];
      for (int i = 0; i < 1500; i++) random_cycle(30, 50, 8, 2);
    end
    @(negedge clk);
    req = '0;
    repeat (3) @(negedge clk);
    compute_active = 0;
    read_all();
    finish_test("opmem_random_traffic", errors_at_start);
  endtask

  task automatic test_parity();
    int          errors_at_start = errors;
    opmem_addr_t addr;
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    compute_active = 1;
    compute_window = 0;
    for (int i = 0; i < 24; i++) begin
      int position = (i < 3) ? (WordW - 1 + i) : $urandom_range(WordW + 1);
      addr = opmem_addr_t'($urandom_range(OpmemWords - 1));
      write_word((i % 2) ? RQ_KEY : RQ_DMA, addr, {$urandom, $urandom});
      flip_bit(addr, position);
      read_word((addr[OpmemAddrW-1] == 0) ? RQ_MALU : RQ_DMA, addr);
      read_word(RQ_FILL, addr);
      write_word(RQ_DMA, addr, {$urandom, $urandom});
      read_word(RQ_DMA, addr);
    end

    // An array write whose parity was flipped before it reached the bank
    for (int i = 0; i < 8; i++) begin
      word_t data = {$urandom, $urandom};
      addr = opmem_addr_t'({1'b0, 10'($urandom)});
      write_word_parity(RQ_MONT, addr, data, !(^data));
      read_word(RQ_MALU, addr);
      write_word_parity(RQ_MONT, addr, data, ^data);
      read_word(RQ_MALU, addr);
    end

    // An ALU write whose word was flipped after the carry stage formed its
    // parity. Each read must see the error, and a clean rewrite must not.
    for (int i = 0; i < 16; i++) begin
      word_t       data = {$urandom, $urandom};
      word_t       flipped = data ^ (word_t'(1) << $urandom_range(WordW - 1));
      int unsigned seen = parity_error_count;
      addr = opmem_addr_t'({1'b0, 10'($urandom)});
      write_word_parity(RQ_MALU, addr, flipped, ^data);
      read_word((i % 2) ? RQ_MONT : RQ_DMA, addr);
      if (parity_error_count != seen + 1) begin
        error($sformatf("flipped ALU word at %h read without a parity error", addr));
      end
      write_word_parity(RQ_MALU, addr, data, ^data);
      read_word(RQ_DMA, addr);
      if (parity_error_count != seen + 1) begin
        error($sformatf("clean ALU word at %h read with a parity error", addr));
      end
    end
    finish_test("opmem_parity", errors_at_start);
  endtask

  task automatic test_secret_tag();
    int          errors_at_start = errors;
    opmem_addr_t addr;
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    compute_active = 1;
    compute_window = 0;
    for (int i = 0; i < 16; i++) begin
      addr = opmem_addr_t'($urandom_range(OpmemWords - 1));
      write_word(RQ_KEY, addr, {$urandom, $urandom});
      read_word(RQ_DMA, addr);
      write_word((addr[OpmemAddrW-1] == 0) ? RQ_MONT : RQ_CURVE, addr, {$urandom, $urandom});
      read_word(RQ_DMA, addr);
      write_word(RQ_KEY, addr, {$urandom, $urandom});
    end
    // Zeroize clears the tags of window 1
    compute_active = 0;
    @(negedge clk);
    zeroize_valid  = 1;
    zeroize_window = 1;
    zeroing_window = 1;
    @(negedge clk);
    zeroize_valid = 0;
    repeat (300) @(negedge clk);
    read_all();
    finish_test("opmem_secret_tag", errors_at_start);
  endtask

  task automatic test_window_fault();
    int errors_at_start = errors;
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    for (int i = 0; i < 3; i++) begin
      compute_active = (i != 2);
      compute_window = i[0];
      for (int r = 0; r < NumCompute; r++) begin
        opmem_addr_t addr = opmem_addr_t'({!compute_window, 10'($urandom)});
        write_word(RQ_DMA, addr, {$urandom, $urandom});
        @(negedge clk);
        req[r][addr[1:0]] = '{
            valid: 1,
            write: 1,
            addr: addr,
            wdata: 64'hdead_beef_0bad_f00d,
            wparity: ^64'hdead_beef_0bad_f00d
        };
        @(negedge clk);
        req = '0;
        read_word(r, addr);
        read_word(RQ_DMA, addr);
      end
    end
    for (int i = 0; i < 2000; i++) random_cycle(30, 50, 64, 20);
    @(negedge clk);
    req = '0;
    repeat (3) @(negedge clk);
    finish_test("opmem_window_fault", errors_at_start);
  endtask

  task automatic test_zeroize();
    int errors_at_start = errors;
    int cycles;
    int done_before;
    apply_reset();

    // A request during the reset sweep is held and served after it
    repeat (100) @(negedge clk);
    done_before    = zeroize_done_count;
    zeroize_valid  = 1;
    zeroize_window = 1;
    @(negedge clk);
    zeroize_valid = 0;
    begin
      int sweep_cycles;
      wait_sweep(sweep_cycles);
    end
    zeroing_window = 1;
    cycles         = 0;
    while (zeroing_window >= 0) begin
      @(negedge clk);
      if (++cycles > ZeroizeBound) begin
        error("zeroize held over the sweep did not finish");
        break;
      end
    end
    if (zeroize_done_count != done_before + 1) error("held zeroize did not pulse done once");
    if (cycles < WindowWords / NumBanks) error("held zeroize ended too early");

    compute_active = 1;
    compute_window = 0;
    for (int i = 0; i < 2000; i++) random_cycle(60, 90, 256, 0);
    for (int window = 0; window < 2; window++) begin
      compute_window = !window[0];
      done_before    = zeroize_done_count;
      @(negedge clk);
      req            = '0;
      zeroize_valid  = 1;
      zeroize_window = window[0];
      zeroing_window = window;
      @(negedge clk);
      zeroize_valid = 0;
      cycles        = 1;
      // Compute traffic on the other window keeps some banks busy
      while (zeroing_window >= 0) begin
        random_cycle(40, 50, 256, 0);
        for (int r = NumCompute; r < NumRequesters; r++) req[r] = '0;
        cycles++;
        if (cycles > ZeroizeBound) begin
          error("zeroize did not finish within its bound");
          break;
        end
      end
      @(negedge clk);
      req = '0;
      repeat (20) @(negedge clk);
      if (zeroize_done_count != done_before + 1) error("zeroize_done did not pulse exactly once");
      if (cycles < WindowWords / NumBanks) error("zeroize ended before every row was written");
      $display("MEASURE opmem_zeroize_cycles_window%0d_under_load %0d", window, cycles);
    end
    compute_active = 0;
    read_all();
    finish_test("opmem_zeroize", errors_at_start);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_pri_opmem seed %0d", seed);
    rst_n          = 0;
    errors         = 0;
    zeroing_window = -1;
    idle_requests();
    compute_active = 0;
    compute_window = 0;
    zeroize_window = 0;

    test_reset_sweep();
    test_all_requesters();
    test_random_traffic();
    test_parity();
    test_secret_tag();
    test_window_fault();
    test_zeroize();

    $display("%0d passed, %0d failed", passed_tests, failed_tests);
    if (failed_tests == 0) begin
      $display("PASS tb_pri_opmem");
    end else begin
      $display("FAIL tb_pri_opmem: %0d of %0d tests failed", failed_tests,
               passed_tests + failed_tests);
    end
    $finish;
  end

endmodule
