// =============================================================================
// tb_pri_key.sv : unit testbench of the key store
// =============================================================================

module tb_pri_key;
  import pri_pkg::*;

  localparam int unsigned SweepBound = 300;
  localparam int unsigned BeatBound = 400;
  localparam int unsigned CopyBound = 4000;
  localparam longint unsigned CycleBound = 2000000;
  localparam int unsigned MacroWidth = 34;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                           clk;
  logic                           rst_n;
  logic                           key_valid;
  logic                           key_ready;
  logic            [   WordW-1:0] key_data;
  logic            [ SlotIdW-1:0] key_slot;
  logic                           key_last;
  logic            [NumSlots-1:0] slot_clear;
  slot_info_t      [NumSlots-1:0] slot_info;
  logic                           load_error;
  logic                           xfer_valid;
  logic                           xfer_ready;
  key_xfer_req_t                  xfer;
  unit_done_t                     xfer_done;
  logic                           xfer_cancel;
  opmem_port_req_t                opmem_req;
  opmem_port_gnt_t                opmem_gnt;
  opmem_port_rsp_t                opmem_rsp;
  logic                           sweep_done;
  state_chk_t                     state_chk;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pri_key dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .key_valid_i  (key_valid),
      .key_ready_o  (key_ready),
      .key_data_i   (key_data),
      .key_slot_i   (key_slot),
      .key_last_i   (key_last),
      .slot_clear_i (slot_clear),
      .slot_info_o  (slot_info),
      .load_error_o (load_error),
      .xfer_valid_i (xfer_valid),
      .xfer_ready_o (xfer_ready),
      .xfer_i       (xfer),
      .xfer_done_o  (xfer_done),
      .xfer_cancel_i(xfer_cancel),
      .opmem_req_o  (opmem_req),
      .opmem_gnt_i  (opmem_gnt),
      .opmem_rsp_i  (opmem_rsp),
      .sweep_done_o (sweep_done),
      .state_chk_o  (state_chk)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================

  longint unsigned cycle;
  longint unsigned release_cycle;
  int              errors;
  int              failed_tests;
  int              passed_tests;
  int              load_errors;
  int              load_error_pairs;
  logic            load_error_before;
  int              done_pulses;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleBound) begin
      $display("FAIL tb_pri_key: cycle watchdog expired at %0d cycles", cycle);
      $finish;
    end
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 30) begin
      $display("  error at cycle %0d: %s", cycle, text);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (load_error) load_errors++;
      if (load_error && load_error_before) load_error_pairs++;
      load_error_before = load_error;
      if (xfer_done.valid) done_pulses++;
      if (state_chk.value !== ~state_chk.value_n) error("state copy differs from its complement");
    end
  end

  // A collision or cancel is stamped in the cycle the DUT samples it, on the
  // same count as the operand-memory writes. The copy must end within
  // EndBound cycles of it and write nothing after it.
  localparam int unsigned EndBound = 2;

  bit              event_armed;
  longint unsigned event_cycle;
  longint unsigned done_cycle_seen;
  longint unsigned accept_cycle_seen;
  status_e         done_status_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (event_armed && (|slot_clear || (key_valid && key_ready) || xfer_cancel)) begin
        event_cycle = cycle;
        event_armed = 0;
      end
      if (xfer_done.valid) begin
        done_cycle_seen  = cycle;
        done_status_seen = xfer_done.status;
      end
      if (xfer_valid && xfer_ready) accept_cycle_seen = cycle;
    end
  end

  task automatic check_early_end(string what);
    foreach (writes[i]) begin
      if (writes[i].cycle > event_cycle) error($sformatf("copy wrote after the %s", what));
    end
    if (done_cycle_seen < event_cycle || done_cycle_seen - event_cycle > EndBound) begin
      error($sformatf("copy ended %0d cycles after the %s", done_cycle_seen - event_cycle, what));
    end
  endtask

  // ===========================================================================
  // Operand-memory model
  // ===========================================================================

  // Grants come at random to stand in for higher-priority requesters
  int unsigned                grant_percent;
  logic        [NumBanks-1:0] allow;

  typedef struct {
    opmem_addr_t     addr;
    word_t           data;
    longint unsigned cycle;
  } write_t;

  write_t writes[$];

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      opmem_gnt[b] = opmem_req[b].valid && allow[b];
    end
  end

  always @(negedge clk) begin
    for (int b = 0; b < NumBanks; b++) allow[b] = ($urandom_range(99) < grant_percent);
  end

  assign opmem_rsp = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (opmem_req[b].valid) begin
          if (!opmem_req[b].write) error("key store issued an operand-memory read");
          if (int'(opmem_req[b].addr[1:0]) != b) error("key write on the wrong lane");
          if (opmem_gnt[b]) begin
            writes.push_back('{opmem_req[b].addr, opmem_req[b].wdata, cycle});
          end
        end
      end
    end
  end

  // ===========================================================================
  // Key model
  // ===========================================================================

  typedef struct {
    bit         loaded;
    key_type_e  key_type;
    size_bits_t size_bits;
    curve_e     curve;
    word_t      words[$];
  } slot_model_t;

  slot_model_t model[NumSlots];

  function automatic int ceil_div(int value, int divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // Component lengths in copy order, from the key formats
  function automatic void components(key_type_e key_type, int size, int curve, ref int lengths[$]);
    int sn = ceil_div(size, 64);
    int sp = ceil_div(ceil_div(size, 2), 64);
    lengths.delete();
    case (key_type)
      KEY_RSA_CRT: lengths = '{sp, sp, sp, sp, sp, sn, 1};
      KEY_DH:      lengths = '{sn, sn};
      KEY_ECC:     lengths = '{(curve == 0) ? 4 : (curve == 1) ? 6 : 9};
      KEY_X25519:  lengths = '{4};
      default:     lengths.delete();
    endcase
  endfunction

  function automatic int word_total(key_type_e key_type, int size, int curve);
    int lengths   [$];
    int total = 0;
    components(key_type, size, curve, lengths);
    foreach (lengths[i]) total += lengths[i];
    return total;
  endfunction

  function automatic word_t make_header(int key_type, int size, int curve, int words,
                                        int reserved = 0);
    key_header_t header;
    header           = '0;
    header.key_type  = 8'(key_type);
    header.size_bits = size_bits_t'(size);
    header.curve     = 4'(curve);
    header.words     = 8'(words);
    if (reserved != 0) begin
      return word_t'(header) | (word_t'(1) << reserved);
    end
    return word_t'(header);
  endfunction

  function automatic bit header_good(int key_type, int size, int curve, int words);
    case (key_type)
      1, 2:
      return size >= 1024 && size <= 4096 && curve == 0 && words == word_total(
          key_type_e'(key_type), size, curve
      );
      3: return size == 0 && curve <= 2 && words == word_total(KEY_ECC, 0, curve);
      4: return size == 0 && curve == 3 && words == 4;
      default: return 0;
    endcase
  endfunction

  // ===========================================================================
  // Slot array access
  // ===========================================================================

`ifdef PRI_USE_MACROS
  `define PRI_SLOT_RAM(K, C) dut.g_slot[K].u_slot.u_ram.g_macro.g_row[0].g_col[C].u_macro.mem
  `define PRI_PEEK(
      K) \
  if (slot == K) value = {`PRI_SLOT_RAM(K, 1)[entry][WordW-MacroWidth:0], `PRI_SLOT_RAM(K, 0)[entry]};
  `define PRI_FLIP(K) \
  if (slot == K && position < MacroWidth) \
    `PRI_SLOT_RAM(K, 0)[entry][position] = ~`PRI_SLOT_RAM(K, 0)[entry][position]; \
  if (slot == K && position >= MacroWidth) \
    `PRI_SLOT_RAM(K, 1)[entry][position-MacroWidth] = \
        ~`PRI_SLOT_RAM(K, 1)[entry][position-MacroWidth];
`else
  `define PRI_SLOT_RAM(K) dut.g_slot[K].u_slot.u_ram.g_flop.mem_q
  `define PRI_PEEK(K) if (slot == K) value = `PRI_SLOT_RAM(K)[entry];
  `define PRI_FLIP(K) \
  if (slot == K) `PRI_SLOT_RAM(K)[entry][position] = ~`PRI_SLOT_RAM(K)[entry][position];
`endif

  function automatic logic [WordW:0] peek(int slot, int entry);
    logic [WordW:0] value = 'x;
    `PRI_PEEK(0)
    `PRI_PEEK(1)
    `PRI_PEEK(2)
    `PRI_PEEK(3)
    `PRI_PEEK(4)
    `PRI_PEEK(5)
    `PRI_PEEK(6)
    `PRI_PEEK(7)
    `PRI_PEEK(8)
    `PRI_PEEK(9)
    `PRI_PEEK(10)
    `PRI_PEEK(11)
    `PRI_PEEK(12)
    `PRI_PEEK(13)
    `PRI_PEEK(14)
    `PRI_PEEK(15)
    return value;
  endfunction

  task automatic flip_bit(int slot, int entry, int position);
    `PRI_FLIP(0)
    `PRI_FLIP(1)
    `PRI_FLIP(2)
    `PRI_FLIP(3)
    `PRI_FLIP(4)
    `PRI_FLIP(5)
    `PRI_FLIP(6)
    `PRI_FLIP(7)
    `PRI_FLIP(8)
    `PRI_FLIP(9)
    `PRI_FLIP(10)
    `PRI_FLIP(11)
    `PRI_FLIP(12)
    `PRI_FLIP(13)
    `PRI_FLIP(14)
    `PRI_FLIP(15)
  endtask

  // Slot contents against the model: key words with even parity, zero above
  task automatic check_slot_array(int slot, string what);
    int bad = 0;
    for (int entry = 0; entry < SlotWords; entry++) begin
      logic [WordW:0] expected = '0;
      if (model[slot].loaded && entry < model[slot].words.size()) begin
        expected = {^model[slot].words[entry], model[slot].words[entry]};
      end
      if (peek(slot, entry) !== expected) bad++;
    end
    if (bad != 0) error($sformatf("%s: slot %0d holds %0d wrong words", what, slot, bad));
  endtask

  task automatic check_slot_info();
    for (int k = 0; k < NumSlots; k++) begin
      slot_info_t expected = '0;
      if (model[k].loaded) begin
        expected.loaded    = 1;
        expected.key_type  = model[k].key_type;
        expected.size_bits = model[k].size_bits;
        expected.curve     = model[k].curve;
      end
      if (slot_info[k] !== expected) begin
        error($sformatf("slot_info of slot %0d is %h, expected %h", k, slot_info[k], expected));
      end
    end
  endtask

  // ===========================================================================
  // Drivers
  // ===========================================================================

  function automatic void clear_model(int slot);
    model[slot].loaded    = 0;
    model[slot].key_type  = KEY_NONE;
    model[slot].size_bits = '0;
    model[slot].curve     = CURVE_P256;
    model[slot].words.delete();
  endfunction

  function automatic void set_model(int slot, key_type_e key_type, int size, int curve,
                                    word_t data[$]);
    model[slot].loaded    = 1;
    model[slot].key_type  = key_type;
    model[slot].size_bits = size_bits_t'(size);
    model[slot].curve     = curve_e'(curve);
    model[slot].words     = data;
  endfunction

  task automatic apply_reset();
    @(negedge clk);
    rst_n       = 0;
    key_valid   = 0;
    key_last    = 0;
    key_data    = '0;
    key_slot    = '0;
    slot_clear  = '0;
    xfer_valid  = 0;
    xfer        = '0;
    xfer_cancel = 0;
    foreach (model[k]) clear_model(k);
    repeat (3) @(negedge clk);
    if (key_ready || xfer_ready) error("ready while in reset");
    rst_n         = 1;
    release_cycle = cycle;
  endtask

  task automatic wait_sweep(output int cycles);
    while (!sweep_done) begin
      if (key_ready || xfer_ready) error("ready before the sweep ended");
      @(negedge clk);
      if (cycle - release_cycle > SweepBound) begin
        error("slot sweep did not end within its bound");
        break;
      end
    end
    cycles = int'(cycle - release_cycle);
  endtask

  // One beat, held until accepted
  task automatic send_beat(word_t data, int slot, bit last, int gap = 0);
    int waited = 0;
    repeat (gap) @(negedge clk);
    key_valid = 1;
    key_data  = data;
    key_slot  = SlotIdW'(slot);
    key_last  = last;
    @(posedge clk);
    while (!key_ready) begin
      @(posedge clk);
      if (++waited > BeatBound) begin
        error("key beat not accepted within its bound");
        break;
      end
    end
    @(negedge clk);
    key_valid = 0;
    key_last  = 0;
    key_data  = '0;
  endtask

  // A whole load. Beats past the header are sent up to beats, with last on
  // the final one. The model follows the outcome the key formats define.
  task automatic load(int slot, word_t header, word_t data[$], int beats = -1,
                      bit clear_midway = 0);
    key_header_t fields = key_header_t'(header);
    bit          good;
    int          errors_seen = load_errors;
    if (beats < 0) beats = data.size();
    send_beat(header, slot, beats == 0, $urandom_range(2));
    model[slot].loaded = 0;
    for (int i = 0; i < beats; i++) begin
      if (clear_midway && i == beats / 2) begin
        slot_clear[slot] = 1;
        @(negedge clk);
        slot_clear[slot] = 0;
      end
      send_beat((i < data.size()) ? data[i] : word_t'({$urandom, $urandom}), slot, i == beats - 1,
                ($urandom_range(3) == 0) ? 1 : 0);
    end
    good = header_good(fields.key_type, fields.size_bits, fields.curve, fields.words) &&
        (header[63:40] == 0) && (header[31:28] == 0) && (header[23:21] == 0) &&
        beats == fields.words && !clear_midway;
    repeat (2) @(negedge clk);
    if (good) begin
      set_model(slot, key_type_e'(fields.key_type), int'(fields.size_bits), int'(fields.curve),
                data);
      if (load_errors != errors_seen) error("good load raised load_error");
    end else begin
      clear_model(slot);
      if (load_errors != errors_seen + 1) begin
        error($sformatf(
              "bad load to slot %0d gave %0d load_error pulses", slot, load_errors - errors_seen));
      end
    end
    check_slot_info();
  endtask

  function automatic void random_words(int count, ref word_t data[$]);
    data.delete();
    repeat (count) data.push_back({$urandom, $urandom});
  endfunction

  task automatic load_good(int slot, key_type_e key_type, int size, int curve);
    word_t data                                      [$];
    int    total = word_total(key_type, size, curve);
    random_words(total, data);
    load(slot, make_header(key_type, size, curve, total), data);
  endtask

  // Accept a transfer and wait for its done pulse
  task automatic start_xfer(int slot, opmem_addr_t dest);
    int waited = 0;
    @(negedge clk);
    xfer_valid = 1;
    xfer.slot  = SlotIdW'(slot);
    xfer.dest  = dest;
    @(posedge clk);
    while (!xfer_ready) begin
      @(posedge clk);
      if (++waited > BeatBound) begin
        error("transfer not accepted within its bound");
        break;
      end
    end
    @(negedge clk);
    xfer_valid = 0;
  endtask

  task automatic wait_done(output status_e status, output longint unsigned done_cycle);
    int waited = 0;
    while (!xfer_done.valid) begin
      @(negedge clk);
      if (++waited > CopyBound) begin
        error("transfer did not finish within its bound");
        status = ST_OK;
        return;
      end
    end
    status     = xfer_done.status;
    done_cycle = cycle;
    @(negedge clk);
  endtask

  // Placement of a loaded key: component i at dest plus the padded lengths of
  // the components before it
  task automatic check_copy(int slot, opmem_addr_t dest, write_t seen[$], bit complete);
    int    lengths    [           $];
    word_t expected   [opmem_addr_t];
    int    index = 0;
    int    offset = 0;
    components(model[slot].key_type, model[slot].size_bits, model[slot].curve, lengths);
    foreach (lengths[c]) begin
      for (int i = 0; i < lengths[c]; i++) begin
        expected[opmem_addr_t'(dest+offset+i)] = model[slot].words[index++];
      end
      offset += (lengths[c] + 3) / 4 * 4;
    end
    if (complete && seen.size() != expected.size()) begin
      error($sformatf(
            "copy of slot %0d wrote %0d words, expected %0d", slot, seen.size(), expected.size()));
    end
    foreach (seen[i]) begin
      if (!expected.exists(seen[i].addr)) begin
        error($sformatf("copy wrote address %0d outside the key", seen[i].addr));
      end else if (seen[i].data !== expected[seen[i].addr]) begin
        error(
            $sformatf(
            "copy wrote %h at %0d, expected %h", seen[i].data, seen[i].addr, expected[seen[i].addr]
            ));
      end else begin
        expected.delete(seen[i].addr);
      end
    end
  endtask

  task automatic copy_and_check(int slot, opmem_addr_t dest, status_e want);
    status_e         status;
    longint unsigned done_cycle;
    writes.delete();
    start_xfer(slot, dest);
    wait_done(status, done_cycle);
    if (status != want)
      error($sformatf("transfer of slot %0d ended %s, expected %s", slot, status.name(), want.name()
            ));
    if (want == ST_OK) begin
      check_copy(slot, dest, writes, 1);
    end else if (writes.size() != 0) begin
      error("a refused transfer wrote operand memory");
    end
  endtask

  task automatic settle();
    repeat (SlotWords + 8) @(negedge clk);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic finish_test(string name, int errors_at_start);
    if (errors == errors_at_start) begin
      passed_tests++;
      $display("PASS %s", name);
    end else begin
      failed_tests++;
      $display("FAIL %s: %0d errors", name, errors - errors_at_start);
    end
  endtask

  // A header beat and a transfer are both offered from reset on. Both are
  // accepted in the first cycle after the sweep, and every slot is zero.
  task automatic test_reset_sweep();
    int              errors_at_start = errors;
    int              cycles;
    word_t           data                     [$];
    status_e         status;
    longint unsigned done_cycle;
    longint unsigned header_cycle;
    longint unsigned xfer_cycle;
    apply_reset();
    random_words(4, data);
    key_valid  = 1;
    key_data   = make_header(KEY_X25519, 0, 3, 4);
    key_slot   = 4'd9;
    key_last   = 0;
    xfer_valid = 1;
    xfer.slot  = 4'd9;
    xfer.dest  = 11'd64;
    wait_sweep(cycles);
    header_cycle = 0;
    xfer_cycle   = 0;
    @(posedge clk);
    if (key_ready) header_cycle = cycle;
    if (xfer_ready) xfer_cycle = cycle;
    if (header_cycle == 0 || xfer_cycle == 0) error("not accepted in the first cycle after sweep");
    @(negedge clk);
    key_valid  = 0;
    xfer_valid = 0;
    wait_done(status, done_cycle);
    if (status != ST_SLOT_EMPTY) error("transfer of an empty slot did not give ST_SLOT_EMPTY");
    for (int i = 0; i < 4; i++) send_beat(data[i], 9, i == 3);
    set_model(9, KEY_X25519, 0, 3, data);
    repeat (2) @(negedge clk);
    check_slot_info();
    for (int k = 0; k < NumSlots; k++) check_slot_array(k, "after sweep");
    copy_and_check(9, 11'd64, ST_OK);
    $display("MEASURE key_sweep_cycles %0d", cycles);
    finish_test("key_reset_sweep", errors_at_start);
  endtask

  task automatic test_load_types();
    int errors_at_start = errors;
    int rsa_sizes                [] = '{1024, 1025, 1088, 1152, 1153, 2047, 2048, 3072, 4095, 4096};
    int dh_sizes                 [] = '{1024, 1025, 2048, 3071, 4096};
    int slot = 0;
    int copy_cycles;
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    grant_percent = 60;
    foreach (rsa_sizes[i]) begin
      load_good(slot, KEY_RSA_CRT, rsa_sizes[i], 0);
      copy_and_check(slot, opmem_addr_t'($urandom_range(200) * 4), ST_OK);
      slot = (slot + 1) % NumSlots;
    end
    foreach (dh_sizes[i]) begin
      load_good(slot, KEY_DH, dh_sizes[i], 0);
      copy_and_check(slot, opmem_addr_t'(1024 + $urandom_range(200) * 4), ST_OK);
      slot = (slot + 1) % NumSlots;
    end
    for (int curve = 0; curve < 3; curve++) begin
      load_good(slot, KEY_ECC, 0, curve);
      copy_and_check(slot, opmem_addr_t'($urandom_range(2047)), ST_OK);
      slot = (slot + 1) % NumSlots;
    end
    load_good(slot, KEY_X25519, 0, 3);
    copy_and_check(slot, opmem_addr_t'($urandom_range(2047)), ST_OK);

    // A short key over a long one leaves zeros above it
    load_good(3, KEY_RSA_CRT, 4096, 0);
    load_good(3, KEY_ECC, 0, 1);
    settle();
    for (int k = 0; k < NumSlots; k++) check_slot_array(k, "after loads");

    // A second copy of the same slot, and the copy time at full grant
    grant_percent = 100;
    load_good(5, KEY_RSA_CRT, 4096, 0);
    settle();
    begin
      longint unsigned start = cycle;
      copy_and_check(5, 11'd0, ST_OK);
      copy_cycles = int'(cycle - start);
    end
    copy_and_check(5, 11'd1028, ST_OK);
    $display("MEASURE key_copy_cycles_rsa4096 %0d", copy_cycles);
    check_slot_info();
    finish_test("key_load_types", errors_at_start);
  endtask

  typedef struct {
    string name;
    int    key_type;
    int    size;
    int    curve;
    int    words_delta;
    int    reserved;
    int    beats_delta;
  } bad_case_t;

  task automatic test_bad_headers();
    int errors_at_start = errors;
    bad_case_t cases[] = '{
        '{"type 0", 0, 2048, 0, 0, 0, 0},
        '{"type 5", 5, 2048, 0, 0, 0, 0},
        '{"type 255", 255, 2048, 0, 0, 0, 0},
        '{"rsa 1023", 1, 1023, 0, 0, 0, 0},
        '{"rsa 4097", 1, 4097, 0, 0, 0, 0},
        '{"rsa size 0", 1, 0, 0, 0, 0, 0},
        '{"rsa curve 1", 1, 2048, 1, 0, 0, 0},
        '{"rsa words +1", 1, 2048, 0, 1, 0, 0},
        '{"rsa words -1", 1, 2048, 0, -1, 0, 0},
        '{"dh 1023", 2, 1023, 0, 0, 0, 0},
        '{"dh 8191", 2, 8191, 0, 0, 0, 0},
        '{"dh curve 3", 2, 2048, 3, 0, 0, 0},
        '{"dh words -1", 2, 3072, 0, -1, 0, 0},
        '{"ecc curve 3", 3, 0, 3, 0, 0, 0},
        '{"ecc curve 4", 3, 0, 4, 0, 0, 0},
        '{"ecc size 256", 3, 256, 0, 0, 0, 0},
        '{"ecc words +1", 3, 0, 2, 1, 0, 0},
        '{"x25519 curve 0", 4, 0, 0, 0, 0, 0},
        '{"x25519 size 255", 4, 255, 3, 0, 0, 0},
        '{"x25519 words 5", 4, 0, 3, 1, 0, 0},
        '{"reserved bit 21", 1, 2048, 0, 0, 21, 0},
        '{"reserved bit 28", 3, 0, 1, 0, 28, 0},
        '{"reserved bit 31", 4, 0, 3, 0, 31, 0},
        '{"reserved bit 40", 2, 2048, 0, 0, 40, 0},
        '{"reserved bit 63", 1, 1024, 0, 0, 63, 0},
        '{"beats short", 1, 2048, 0, 0, 0, -1},
        '{"beats long", 3, 0, 0, 0, 0, 1},
        '{"last on header", 4, 0, 3, 0, 0, -4}
    };
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    grant_percent = 80;
    foreach (cases[i]) begin
      int    slot = i % NumSlots;
      int    curve = (cases[i].curve < 4) ? cases[i].curve : 0;
      int    total = word_total(key_type_e'(cases[i].key_type), cases[i].size, curve);
      int    words;
      word_t data                                                                     [$];
      if (cases[i].key_type == 0 || cases[i].key_type > 4) total = 4;
      words = total + cases[i].words_delta;
      load_good(slot, KEY_ECC, 0, 2);
      random_words(words, data);
      load(slot, make_header(
           cases[i].key_type, cases[i].size, cases[i].curve, words, cases[i].reserved), data,
           words + cases[i].beats_delta);
      if (slot_info[slot].loaded) error($sformatf("%s: slot loaded", cases[i].name));
      copy_and_check(slot, 11'd0, ST_SLOT_EMPTY);
    end
    settle();
    for (int k = 0; k < NumSlots; k++) check_slot_array(k, "after bad loads");
    finish_test("key_bad_headers", errors_at_start);
  endtask

  task automatic test_slot_clear();
    int errors_at_start = errors;
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    grant_percent = 80;
    for (int k = 0; k < NumSlots; k++) load_good(k, KEY_DH, 1024 + 64 * k, 0);
    for (int k = 0; k < NumSlots; k += 3) begin
      @(negedge clk);
      slot_clear[k] = 1;
      @(negedge clk);
      slot_clear[k] = 0;
      clear_model(k);
      if (slot_info[k].loaded) error("slot still loaded in the cycle after its clear");
    end
    check_slot_info();
    settle();
    for (int k = 0; k < NumSlots; k++) check_slot_array(k, "after clear");
    for (int k = 0; k < NumSlots; k++) begin
      copy_and_check(k, 11'd512, model[k].loaded ? ST_OK : ST_SLOT_EMPTY);
    end

    // A clear in the middle of a load to the same slot cancels the load
    begin
      word_t data[$];
      random_words(word_total(KEY_RSA_CRT, 2048, 0), data);
      load(1, make_header(KEY_RSA_CRT, 2048, 0, data.size()), data, -1, 1);
      settle();
      check_slot_array(1, "after clear during load");
      copy_and_check(1, 11'd0, ST_SLOT_EMPTY);
    end
    finish_test("key_slot_clear", errors_at_start);
  endtask

  task automatic test_parity();
    int errors_at_start = errors;
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    grant_percent = 70;
    for (int i = 0; i < 12; i++) begin
      int              slot = $urandom_range(NumSlots - 1);
      int              entry;
      int              position = (i < 2) ? WordW : $urandom_range(WordW);
      status_e         status;
      longint unsigned done_cycle;
      load_good(slot, KEY_RSA_CRT, 1024 + 256 * i, 0);
      settle();
      entry = $urandom_range(model[slot].words.size() - 1);
      flip_bit(slot, entry, position);
      writes.delete();
      start_xfer(slot, 11'd0);
      wait_done(status, done_cycle);
      if (status != ST_KEY_PARITY) error($sformatf("parity flip gave %s", status.name()));
      if (writes.size() > entry) error("words after the bad one were copied");
      check_copy(slot, 11'd0, writes, 0);
      clear_model(slot);
      repeat (2) @(negedge clk);
      check_slot_info();
      settle();
      check_slot_array(slot, "after parity error");
      copy_and_check(slot, 11'd0, ST_SLOT_EMPTY);
    end
    finish_test("key_parity", errors_at_start);
  endtask

  // A clear or a header beat for the slot at every point of a copy ends it
  // with ST_SLOT_EMPTY and nothing copied after it
  task automatic test_collisions(bit reload);
    int errors_at_start = errors;
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    grant_percent = 50;
    for (int delay = 0; delay < 80; delay += 3) begin
      int              slot = delay % NumSlots;
      status_e         status;
      longint unsigned done_cycle;
      word_t           data                    [$];
      load_good(slot, KEY_RSA_CRT, 1024, 0);
      settle();
      writes.delete();
      start_xfer(slot, 11'd256);
      repeat (delay) @(negedge clk);
      if (xfer_done.valid) error("copy finished before the collision");
      event_armed = 1;
      if (reload) begin
        random_words(4, data);
        key_valid = 1;
        key_data  = make_header(KEY_X25519, 0, 3, 4);
        key_slot  = SlotIdW'(slot);
        @(posedge clk);
        if (!key_ready) error("reload header not accepted at once");
        @(negedge clk);
        key_valid = 0;
      end else begin
        slot_clear[slot] = 1;
        @(negedge clk);
        slot_clear[slot] = 0;
      end
      wait_done(status, done_cycle);
      if (status != ST_SLOT_EMPTY) begin
        error($sformatf("collision after %0d cycles ended %s", delay, status.name()));
      end
      check_early_end("collision");
      check_copy(slot, 11'd256, writes, 0);
      if (reload) begin
        for (int i = 0; i < 4; i++) send_beat(data[i], slot, i == 3);
        set_model(slot, KEY_X25519, 0, 3, data);
        repeat (2) @(negedge clk);
        check_slot_info();
        copy_and_check(slot, 11'd256, ST_OK);
      end else begin
        clear_model(slot);
        check_slot_info();
        copy_and_check(slot, 11'd256, ST_SLOT_EMPTY);
      end
    end
    settle();
    for (int k = 0; k < NumSlots; k++) check_slot_array(k, "after collisions");
    finish_test(reload ? "key_reload_during_copy" : "key_clear_during_copy", errors_at_start);
  endtask

  // Collisions around the last write of a copy. One sampled before the done
  // pulse must give ST_SLOT_EMPTY, one sampled with or after it leaves ST_OK.
  task automatic test_collision_at_end(bit reload);
    int              errors_at_start = errors;
    int              slot = 6;
    int              length;
    int              empty_seen = 0;
    int              ok_seen = 0;
    status_e         status;
    longint unsigned done_cycle;
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    grant_percent = 100;
    load_good(slot, KEY_ECC, 0, 2);
    settle();
    start_xfer(slot, 11'd40);
    wait_done(status, done_cycle);
    length = int'(done_cycle_seen - accept_cycle_seen);
    for (int delay = length - 5; delay <= length; delay++) begin
      int      done_before;
      int      waited = 0;
      word_t   data        [$];
      status_e expected;
      if (!model[slot].loaded) begin
        load_good(slot, KEY_ECC, 0, 2);
        settle();
      end
      writes.delete();
      done_before = done_pulses;
      start_xfer(slot, 11'd40);
      repeat (delay - 1) @(negedge clk);
      event_armed = 1;
      if (reload) begin
        random_words(4, data);
        key_valid = 1;
        key_data  = make_header(KEY_X25519, 0, 3, 4);
        key_slot  = SlotIdW'(slot);
        @(negedge clk);
        key_valid = 0;
      end else begin
        slot_clear[slot] = 1;
        @(negedge clk);
        slot_clear[slot] = 0;
      end
      while (done_pulses == done_before) begin
        @(negedge clk);
        if (++waited > CopyBound) begin
          error("copy did not end");
          break;
        end
      end
      expected = (event_cycle < done_cycle_seen) ? ST_SLOT_EMPTY : ST_OK;
      if (done_status_seen != expected) begin
        error($sformatf(
              "collision %0d cycles after accept, %0d before done: %s, expected %s",
              event_cycle - accept_cycle_seen,
              done_cycle_seen - event_cycle,
              done_status_seen.name(),
              expected.name()
              ));
      end
      if (expected == ST_OK) ok_seen++;
      else empty_seen++;
      check_copy(slot, 11'd40, writes, expected == ST_OK);
      if (reload) begin
        for (int i = 0; i < 4; i++) send_beat(data[i], slot, i == 3);
        set_model(slot, KEY_X25519, 0, 3, data);
      end else begin
        clear_model(slot);
      end
      repeat (2) @(negedge clk);
      check_slot_info();
    end
    if (empty_seen == 0 || ok_seen == 0) error("the sweep missed the end of the copy");
    finish_test(reload ? "key_reload_at_copy_end" : "key_clear_at_copy_end", errors_at_start);
  endtask

  task automatic test_cancel();
    int errors_at_start = errors;
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    grant_percent = 50;
    load_good(2, KEY_RSA_CRT, 2048, 0);
    for (int delay = 0; delay < 60; delay += 7) begin
      status_e         status;
      longint unsigned done_cycle;
      writes.delete();
      start_xfer(2, 11'd100);
      repeat (delay) @(negedge clk);
      event_armed = 1;
      xfer_cancel = 1;
      wait_done(status, done_cycle);
      xfer_cancel = 0;
      if (status != ST_ABORTED) error($sformatf("cancel ended %s", status.name()));
      check_early_end("cancel");
      check_copy(2, 11'd100, writes, 0);
    end
    check_slot_info();
    copy_and_check(2, 11'd100, ST_OK);
    finish_test("key_cancel", errors_at_start);
  endtask

  task automatic test_reset_mid_load();
    int    errors_at_start = errors;
    word_t data                     [$];
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    grant_percent = 100;
    load_good(0, KEY_ECC, 0, 0);
    random_words(word_total(KEY_RSA_CRT, 4096, 0), data);
    send_beat(make_header(KEY_RSA_CRT, 4096, 0, data.size()), 7, 0);
    for (int i = 0; i < 40; i++) send_beat(data[i], 7, 0);
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
      $display("MEASURE key_sweep_cycles_after_mid_load_reset %0d", cycles);
    end
    check_slot_info();
    for (int k = 0; k < NumSlots; k++) check_slot_array(k, "after reset");
    load_good(7, KEY_RSA_CRT, 4096, 0);
    settle();
    check_slot_array(7, "reload after reset");
    copy_and_check(7, 11'd0, ST_OK);
    finish_test("key_reset_mid_load", errors_at_start);
  endtask

  // Beats in consecutive cycles, held while ready is low. Ready depends only
  // on registers, so it is read at the falling edge before the beat is taken.
  task automatic send_burst(word_t data[$], int slots[$], bit lasts[$]);
    foreach (data[i]) begin
      int waited = 0;
      @(negedge clk);
      key_valid = 1;
      key_data  = data[i];
      key_slot  = SlotIdW'(slots[i]);
      key_last  = lasts[i];
      while (!key_ready) begin
        @(negedge clk);
        if (++waited > BeatBound) begin
          error("key beat not accepted within its bound");
          break;
        end
      end
    end
    @(negedge clk);
    key_valid = 0;
    key_last  = 0;
    key_data  = '0;
  endtask

  // Loads that end in consecutive cycles, rejected and good, each with one
  // load_error pulse for every rejected load
  task automatic test_back_to_back_ends();
    int    errors_at_start = errors;
    word_t p256 = make_header(KEY_ECC, 0, 0, 4);
    word_t data                                 [$];
    word_t beats                                [$];
    int    slots                                [$];
    bit    lasts                                [$];
    int    errors_seen;
    int    pairs_seen;
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    grant_percent = 100;
    load_good(3, KEY_ECC, 0, 0);
    load_good(5, KEY_ECC, 0, 0);

    // Two header beats with last, so no data beat follows either
    errors_seen = load_errors;
    pairs_seen  = load_error_pairs;

    beats       = '{p256, p256};
    slots       = '{3, 5};
    lasts       = '{1, 1};
    send_burst(beats, slots, lasts);
    repeat (3) @(negedge clk);
    clear_model(3);
    clear_model(5);
    if (load_errors != errors_seen + 2) begin
      error($sformatf("two header-only loads gave %0d pulses", load_errors - errors_seen));
    end
    if (load_error_pairs == pairs_seen) error("rejected loads did not end in consecutive cycles");
    check_slot_info();

    // The same slot twice, then a short load and a header-only load
    errors_seen = load_errors;
    random_words(2, data);
    beats = '{p256, p256, p256, data[0], data[1], p256};
    slots = '{6, 6, 7, 7, 7, 8};
    lasts = '{1, 1, 0, 0, 1, 1};
    send_burst(beats, slots, lasts);
    repeat (3) @(negedge clk);
    if (load_errors != errors_seen + 4) begin
      error($sformatf("four rejected loads gave %0d pulses", load_errors - errors_seen));
    end
    check_slot_info();

    // A good load between rejected ones, its final beat next to theirs
    errors_seen = load_errors;
    random_words(4, data);
    beats = '{p256, p256, data[0], data[1], data[2], data[3], p256};
    slots = '{9, 10, 10, 10, 10, 10, 11};
    lasts = '{1, 0, 0, 0, 0, 1, 1};
    send_burst(beats, slots, lasts);
    repeat (3) @(negedge clk);
    set_model(10, KEY_ECC, 0, 0, data);
    if (load_errors != errors_seen + 2) begin
      error($sformatf("good load between bad ones gave %0d pulses", load_errors - errors_seen));
    end
    check_slot_info();
    settle();
    for (int k = 0; k < NumSlots; k++) check_slot_array(k, "after back-to-back loads");
    copy_and_check(10, 11'd0, ST_OK);
    copy_and_check(3, 11'd0, ST_SLOT_EMPTY);
    finish_test("key_back_to_back_ends", errors_at_start);
  endtask

  // A load streams into one slot while another slot is copied
  task automatic test_load_during_copy();
    int errors_at_start = errors;
    apply_reset();
    begin
      int cycles;
      wait_sweep(cycles);
    end
    grant_percent = 40;
    load_good(4, KEY_RSA_CRT, 3072, 0);
    for (int i = 0; i < 4; i++) begin
      status_e         status;
      longint unsigned done_cycle;
      writes.delete();
      start_xfer(4, 11'd1024);
      load_good(8 + i, KEY_DH, 2048, 0);
      wait_done(status, done_cycle);
      if (status != ST_OK) error("copy beside a load failed");
      check_copy(4, 11'd1024, writes, 1);
    end
    settle();
    for (int k = 0; k < NumSlots; k++) check_slot_array(k, "after parallel load");
    finish_test("key_load_during_copy", errors_at_start);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_pri_key seed %0d", seed);
    rst_n         = 0;
    errors        = 0;
    grant_percent = 100;
    key_valid     = 0;
    xfer_valid    = 0;
    xfer_cancel   = 0;
    slot_clear    = '0;

    test_reset_sweep();
    test_load_types();
    test_bad_headers();
    test_slot_clear();
    test_parity();
    test_collisions(0);
    test_collisions(1);
    test_collision_at_end(0);
    test_collision_at_end(1);
    test_cancel();
    test_reset_mid_load();
    test_load_during_copy();
    test_back_to_back_ends();

    $display("%0d passed, %0d failed", passed_tests, failed_tests);
    if (failed_tests == 0) begin
      $display("PASS tb_pri_key");
    end else begin
      $display("FAIL tb_pri_key: %0d of %0d tests failed", failed_tests,
               passed_tests + failed_tests);
    end
    $finish;
  end

endmodule
