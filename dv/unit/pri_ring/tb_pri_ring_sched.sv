// =============================================================================
// tb_pri_ring_sched.sv : pool hold of the job scheduler
// =============================================================================

module tb_pri_ring_sched;
  import pri_pkg::*;

  localparam int unsigned SignWordsP256 = 6;
  localparam int unsigned SignWordsP521 = 11;
  localparam int unsigned CycleBound = 2000;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                                 clk;
  logic                                 rst_n;
  logic     [NumRings-1:0]              ready;
  logic     [NumRings-1:0]              halted;
  logic     [NumRings-1:0][        5:0] need;
  logic     [NumRings-1:0][        7:0] weight;
  logic     [PoolLevelW-1:0]            pool;
  logic                                 allow;
  logic                                 start;
  ring_id_t                             start_ring;

  /* verilator lint_off UNUSEDSIGNAL */
  logic     [         6:0]              chk;
  logic     [         6:0]              chk_d;
  /* verilator lint_on UNUSEDSIGNAL */

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pri_ring_sched dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .ready_i     (ready),
      .halted_i    (halted),
      .need_i      (need),
      .weight_i    (weight),
      .pool_level_i(pool),
      .allow_i     (allow),
      .start_o     (start),
      .start_ring_o(start_ring),
      .chk_o       (chk),
      .chk_d_o     (chk_d)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint unsigned cycle;
  int              errors;
  string           label;
  string           case_name;
  string           first_error;
  int              starts     [$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && start) starts.push_back(int'(start_ring));
    if (cycle > longint'(CycleBound)) begin
      $display("FAIL %s: cycle watchdog expired at %0d cycles", label, cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  function automatic void error(string text);
    errors++;
    if (errors == 1) first_error = {case_name, text};
    $display("  error at cycle %0d: %s%s", cycle, case_name, text);
  endfunction

  // Inputs change at the falling edge, each call one cycle
  task automatic next_cycle();
    @(negedge clk);
  endtask

  task automatic wait_start(int ring, int unsigned bound);
    int seen;
    seen = starts.size();
    for (int unsigned i = 0; i < bound; i++) begin
      next_cycle();
      if (starts.size() > seen) break;
    end
    if (starts.size() == seen) error($sformatf("ring %0d did not start", ring));
    else if (starts[$] != ring) error($sformatf("ring %0d started, expected ring %0d", starts[$], ring));
  endtask

  // ===========================================================================
  // Common steps
  // ===========================================================================

  // Reset, then ring 0 lacks alone, holds the pool and starts
  task automatic ring0_holds_and_starts();
    ready  = '0;
    halted = '1;
    need   = '0;
    weight = '{default: 8'd1};
    pool   = '0;
    allow  = 1'b0;
    rst_n  = 1'b0;
    repeat (3) next_cycle();
    rst_n  = 1'b1;
    halted = '0;

    ready[0] = 1'b1;
    need[0]  = 6'(SignWordsP256);
    repeat (2) next_cycle();
    pool  = PoolLevelW'(SignWordsP256);
    allow = 1'b1;
    wait_start(0, 4);
    ready[0] = 1'b0;
    pool     = '0;
    allow    = 1'b0;
  endtask

  // Eleven words for the expected holder, then eleven for the other ring.
  // The second wait follows the ring that did start, so one wrong order
  // counts once.
  task automatic serve_pair(int expected_first, int expected_second);
    int seen;
    int first;
    seen  = starts.size();
    pool  = PoolLevelW'(SignWordsP521);
    allow = 1'b1;
    wait_start(expected_first, 4);
    first = (starts.size() > seen) ? starts[seen] : expected_first;
    $display("  %sring %0d started first", case_name, first);
    ready[first] = 1'b0;
    pool         = '0;
    allow        = 1'b0;
    next_cycle();

    pool  = PoolLevelW'(SignWordsP521);
    allow = 1'b1;
    wait_start((first == expected_first) ? expected_second : expected_first, 8);
    ready[expected_first]  = 1'b0;
    ready[expected_second] = 1'b0;
    pool                   = '0;
    allow                  = 1'b0;
    next_cycle();
  endtask

  // ===========================================================================
  // Abort in the cycle the pool passes
  // ===========================================================================

  // Ring 0 holds the pool and starts. In the next cycle rings 2 and 5 lack
  // only random words and ring 2 is aborted, and ring 3 lacks from `delay`
  // cycles later. The hold must go to ring 5, the only ring that lacks and is
  // not halted when the pool is free, so ring 5 takes the next eleven words
  // ahead of ring 3 and ring 2 never starts.
  task automatic abort_case(int unsigned delay);
    case_name = $sformatf("ring 3 lacking at abort + %0d: ", delay);
    ring0_holds_and_starts();

    // Rings 2 and 5 lack, and ring 2 is aborted in the same cycle
    ready[2]  = 1'b1;
    need[2]   = 6'(SignWordsP521);
    halted[2] = 1'b1;
    ready[5]  = 1'b1;
    need[5]   = 6'(SignWordsP521);
    next_cycle();
    ready[2] = 1'b0;
    if (delay > 1) repeat (delay - 1) next_cycle();
    ready[3] = 1'b1;
    need[3]  = 6'(SignWordsP521);
    repeat (4) next_cycle();

    serve_pair(5, 3);
    foreach (starts[i]) if (starts[i] == 2) error("aborted ring 2 started");
  endtask

  // ===========================================================================
  // Disable or abort of the holding ring
  // ===========================================================================

  // Ring 2 holds the pool and ring 5 lacks behind it. Ring 2 is halted, by an
  // abort pulse or by a disable as the ring manager presents them, and ring 3
  // lacks from `delay` cycles later. The hold ends in the halt cycle and is
  // taken in the next cycle in ring order after ring 2. Ring 3 comes first
  // when it lacks by then, ring 5 otherwise, and ring 2 never starts.
  task automatic holder_halted_case(bit disable_ring, int unsigned delay);
    int    expected_first;
    string halt;
    halt           = disable_ring ? "disabled" : "aborted";
    case_name      = $sformatf("ring 2 holding %s, ring 3 lacking at halt + %0d: ", halt, delay);
    expected_first = (delay <= 1) ? 3 : 5;
    ring0_holds_and_starts();

    ready[2] = 1'b1;
    need[2]  = 6'(SignWordsP521);
    repeat (2) next_cycle();
    ready[5] = 1'b1;
    need[5]  = 6'(SignWordsP521);
    repeat (2) next_cycle();

    // An abort pulse leaves ready set for its own cycle, a disable does not
    need[3]   = 6'(SignWordsP521);
    halted[2] = 1'b1;
    ready[2]  = !disable_ring;
    ready[3]  = (delay == 0);
    next_cycle();
    ready[2] = 1'b0;
    for (int unsigned i = 1; i < delay; i++) next_cycle();
    ready[3] = 1'b1;
    repeat (4) next_cycle();

    serve_pair(expected_first, (expected_first == 3) ? 5 : 3);
    foreach (starts[i]) if (starts[i] == 2) error("halted ring 2 started");
  endtask

  // ===========================================================================
  // Words enough for the job
  // ===========================================================================

  // Rings 2 and 5 need exactly the words in the pool, so neither lacks and the
  // pool is not held. Ring 3's job, which takes no random words, leaves the
  // pointer on ring 4, so ring 5 starts first. A hold would go to ring 2, the
  // first in ring order after ring 0, and let it start first.
  task automatic words_enough_case();
    case_name = "rings 2 and 5 with words enough: ";
    ring0_holds_and_starts();

    ready[3] = 1'b1;
    allow    = 1'b1;
    wait_start(3, 4);
    ready[3] = 1'b0;
    allow    = 1'b0;

    ready[2] = 1'b1;
    need[2]  = 6'(SignWordsP256);
    ready[5] = 1'b1;
    need[5]  = 6'(SignWordsP256);
    pool     = PoolLevelW'(SignWordsP256);
    repeat (3) next_cycle();

    allow = 1'b1;
    wait_start(5, 4);
    ready[5] = 1'b0;
    wait_start(2, 4);
    ready = '0;
    need  = '0;
    pool  = '0;
    allow = 1'b0;
    next_cycle();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  // Each test reports its own result, and any error fails the run
  task automatic report(ref int failed);
    if (errors == 0) $display("PASS %s (%0d starts, %0d cycles)", label, starts.size(), cycle);
    else $display("FAIL %s: %0d errors, first %s", label, errors, first_error);
    if (errors != 0) failed++;
    errors = 0;
  endtask

  initial begin
    int failed;
    failed = 0;

    label = "ring_sched_pool_abort";
    $display("tb_pri_ring_sched: test %s", label);
    for (int unsigned delay = 1; delay <= 3; delay++) abort_case(delay);
    report(failed);

    label = "ring_sched_holder_halted";
    starts.delete();
    $display("tb_pri_ring_sched: test %s", label);
    for (int unsigned delay = 0; delay <= 2; delay++) begin
      holder_halted_case(1'b0, delay);
      holder_halted_case(1'b1, delay);
    end
    report(failed);

    label = "ring_sched_words_enough";
    starts.delete();
    $display("tb_pri_ring_sched: test %s", label);
    words_enough_case();
    report(failed);

    if (failed != 0) $fatal(1, "test failed");
    $finish;
  end

endmodule
