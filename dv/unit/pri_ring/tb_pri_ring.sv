// =============================================================================
// tb_pri_ring.sv : unit testbench of the rings and job pipeline
// =============================================================================

module tb_pri_ring;
  import pri_pkg::*;
  import pri_ring_pkg::*;
  import pri_ecc_pkg::*;

  localparam longint unsigned CycleBound = 400000;
  localparam int unsigned MaxJobs = 1024;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                           clk;
  logic                           rst_n;

  ring_cfg_t     [  NumRings-1:0] ring_cfg;
  ring_ctrl_t    [  NumRings-1:0] ring_ctrl;
  ring_status_t  [  NumRings-1:0] ring_status;
  logic          [  NumRings-1:0] ring_event;
  err_event_t                     err_event;
  global_cfg_t                    global_cfg;
  logic                           engine_ready;
  slot_info_t    [  NumSlots-1:0] slot_info;
  logic                           dma_cmd_valid;
  logic                           dma_cmd_ready;
  dma_cmd_t                       dma_cmd;
  dma_rsp_t                       dma_rsp;
  desc_beat_t                     desc_beat;
  logic          [           1:0] dma_cancel;
  logic          [           1:0] dma_busy;
  logic                           key_valid;
  logic                           key_ready;
  key_xfer_req_t                  key_req;
  unit_done_t                     key_done;
  logic                           key_cancel;
  logic                           fill_valid;
  logic                           fill_ready;
  fill_req_t                      fill_req;
  unit_done_t                     fill_done;
  logic                           fill_cancel;
  logic          [PoolLevelW-1:0] pool_level;
  logic                           const_valid;
  logic                           const_ready;
  const_req_t                     const_req;
  unit_done_t                     const_done;
  logic                           const_cancel;
  logic                           compute_start;
  job_t                           compute_job;
  logic                           compute_active;
  logic                           compute_window;
  fault_t                         compute_abort;
  compute_done_t                  compute_done;
  logic                           zeroize_valid;
  logic                           zeroize_window;
  logic                           zeroize_done;
  state_chk_t                     state_chk;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  pri_ring dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ring_cfg_i       (ring_cfg),
      .ring_ctrl_i      (ring_ctrl),
      .ring_status_o    (ring_status),
      .ring_event_o     (ring_event),
      .err_event_o      (err_event),
      .global_cfg_i     (global_cfg),
      .engine_ready_i   (engine_ready),
      .slot_info_i      (slot_info),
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
      .pool_level_i     (pool_level),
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
  // Bookkeeping
  // ===========================================================================

  longint unsigned cycle;
  longint unsigned test_bound;
  int              errors;
  string           test_name;
  string           config_name;
  string           label;
  int unsigned     seed;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > test_bound) begin
      $display("FAIL %s: cycle watchdog expired at %0d cycles", label, cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  function automatic void error(string text);
    errors++;
    if (errors <= 30) $display("  error at cycle %0d: %s", cycle, text);
  endfunction

  function automatic int unsigned urand(int unsigned range);
    return (range == 0) ? 0 : ($urandom % range);
  endfunction

  // ===========================================================================
  // Environment settings
  // ===========================================================================

  int unsigned read_latency;
  int unsigned write_latency;
  int unsigned read_jitter;
  int unsigned cmd_ready_percent;
  int unsigned key_latency;
  int unsigned fill_latency;
  int unsigned const_latency;
  int unsigned unit_ready_percent;
  int unsigned zeroize_latency;
  int unsigned entropy_period;  // cycles per random word, 0 keeps the pool full
  bit          fill_fail_next;
  bit          zeroizing;
  logic        zeroize_busy_window;

  status_e     key_status                                                       [NumSlots];

  // Host memory: descriptors, records and the behaviour of operand buffers
  descriptor_t desc_mem                                                         [longint unsigned];
  bit          desc_bad                                                         [longint unsigned];
  int unsigned operand_bits                                                     [longint unsigned];
  bit          read_bad                                                         [longint unsigned];
  bit          write_bad                                                        [longint unsigned];
  record_t     record_mem                                                       [longint unsigned];
  int unsigned result_writes                                                    [longint unsigned];
  int unsigned result_lengths                                                   [longint unsigned];
  longint      result_answered                                                  [longint unsigned];

  // The bases sit just below a carry of the index into the upper address
  // bits, and for ring 0 below a carry that runs through every upper bit
  // below 41 (descriptors) or 40 (records).
  function automatic longint unsigned sq_base_of(int ring);
    return 64'h0000_01FF_FFFF_FF00 + 64'(ring) * 64'h0100_0000;
  endfunction

  function automatic longint unsigned cq_base_of(int ring);
    return 64'h0000_00FF_FFFF_FFC0 + 64'(ring) * 64'h0100_0000;
  endfunction

  longint unsigned buffer_next;

  function automatic longint unsigned new_buffer();
    buffer_next += 64'h1000;
    return buffer_next;
  endfunction

  // ===========================================================================
  // Jobs and scoreboard
  // ===========================================================================

  typedef struct {
    int          ring;
    int          index;
    logic [31:0] tag;
    descriptor_t desc;
    bit          bad_desc;
    int unsigned compute_latency;
    status_e     compute_status;
    bit          fill_fail;
    status_e     expected_status;
    bit          expect_result;
    bit          expect_compute;
    bit          fixed;            // expected status given by the test
    bit          watchdog_either;  // ST_OK with its result or ST_WATCHDOG without
    bit          allow_compute;    // compute may or may not have run
    longint      start_cycle;
    longint      done_cycle;
    bit          computed;
    bit          completed;
    bit [2:0]    width;
  } job_info_t;

  job_info_t         jobs              [       $];
  int                predict_pending   [       $];
  int                ring_jobs         [NumRings]                  [$];
  int                done_count        [NumRings];
  int                cq_position       [NumRings];
  bit                cq_phase          [NumRings];
  int                sq_tail           [NumRings];
  int                job_of_tag        [logic              [31:0]];
  int                start_order       [       $];
  int                desc_fetches      [NumRings];
  int                fetch_count       [longint unsigned];
  int                zeroize_count;
  int                ring_events       [NumRings];
  err_event_t        err_events        [       $];
  bit                saw_cancel        [       2];
  bit                saw_key_cancel;
  bit                saw_fill_cancel;
  status_e           abort_status_seen;
  bit                saw_compute_abort;
  logic       [31:0] tag_next;

  function automatic int ring_mask(int ring);
    return (1 << ring_cfg[ring].size_log2) - 1;
  endfunction

  // ===========================================================================
  // Curve operations, from the specification's tables
  // ===========================================================================

  typedef struct {
    bit [2:0]  inputs;
    bit [2:0]  pairs;
    bit [2:0]  digests;
    bit        result;
    bit        slot;
    key_type_e key_type;
  } curve_op_t;

  // sn, L, F, bitlen(p), bitlen(n) and largest verify width of curves 0 to 3
  int unsigned curve_sn   [4] = '{4, 6, 9, 4};
  int unsigned curve_l    [4] = '{32, 48, 66, 32};
  int unsigned curve_f    [4] = '{32, 48, 80, 32};
  int unsigned curve_pbits[4] = '{256, 384, 521, 255};
  int unsigned curve_nbits[4] = '{256, 384, 521, 0};
  int unsigned curve_width[4] = '{6, 5, 4, 6};

  function automatic bit is_curve(logic [7:0] opcode);
    return opcode inside {OP_ECDSA_SIGN, OP_ECDSA_VERIFY, OP_ECDH, OP_X25519};
  endfunction

  function automatic curve_op_t curve_op(logic [7:0] opcode);
    curve_op_t op;
    op.inputs   = 3'b001;
    op.pairs    = 3'b000;
    op.digests  = 3'b000;
    op.result   = 1;
    op.slot     = 1;
    op.key_type = KEY_ECC;
    case (opcode)
      OP_ECDSA_SIGN: op.digests = 3'b001;
      OP_ECDSA_VERIFY: begin
        op.inputs  = 3'b111;
        op.pairs   = 3'b101;
        op.digests = 3'b010;
        op.result  = 0;
        op.slot    = 0;
      end
      OP_ECDH: op.pairs = 3'b001;
      default: op.key_type = KEY_X25519;
    endcase
    return op;
  endfunction

  function automatic int unsigned reg_words(int curve);
    return (curve_sn[curve] + 3) / 4 * 4;
  endfunction

  function automatic int unsigned curve_random_words(logic [7:0] opcode, int curve);
    case (opcode)
      OP_ECDSA_SIGN:   return curve_sn[curve] + 2;
      OP_ECDSA_VERIFY: return 0;
      OP_ECDH:         return 1;
      default:         return 4;
    endcase
  endfunction

  function automatic int unsigned curve_result_len(logic [7:0] opcode, int curve);
    case (opcode)
      OP_ECDSA_SIGN: return 2 * curve_f[curve];
      OP_ECDH:       return curve_l[curve];
      default:       return 32;
    endcase
  endfunction

  function automatic bit curve_known(logic [7:0] opcode, logic [3:0] curve);
    return (opcode == OP_X25519) ? (curve == 4'd3) : (curve <= 4'd2);
  endfunction

  // Operand reads and result writes a curve job must issue, by host address
  typedef struct {
    int unsigned len;
    int unsigned bits;
    int unsigned register;
    int unsigned words;
  } transfer_t;

  transfer_t expect_read [longint unsigned];
  transfer_t expect_write[longint unsigned];
  int        reads_seen  [longint unsigned];
  int        wipes_seen  [longint unsigned];

  // Parts of input i: start address, length, field bits and register
  function automatic void curve_parts(descriptor_t desc, int i, output longint unsigned addr[$],
                                      output transfer_t part[$]);
    curve_op_t       op;
    int              c;
    longint unsigned base;
    int unsigned     len;
    transfer_t       item;
    op = curve_op(desc.opcode);
    c  = int'(desc.curve);
    addr.delete();
    part.delete();
    if (!op.inputs[i]) return;
    base       = (i == 0) ? desc.in0_addr : (i == 1) ? desc.in1_addr : desc.in2_addr;
    len        = (i == 0) ? desc.in0_len : (i == 1) ? desc.in1_len : desc.in2_len;
    item.words = curve_sn[c];
    if (op.pairs[i]) begin
      item.len      = curve_f[c];
      item.bits     = (i == 0) ? curve_pbits[c] : curve_nbits[c];
      item.register = (i == 0) ? 0 : 3;
      addr.push_back(base);
      part.push_back(item);
      item.register++;
      addr.push_back(base + 64'(curve_f[c]));
      part.push_back(item);
    end else if (op.digests[i]) begin
      item.len      = (len > curve_l[c]) ? curve_l[c] : len;
      item.bits     = 8 * curve_l[c];
      item.register = (i == 0) ? 0 : 2;
      addr.push_back(base);
      part.push_back(item);
    end else begin
      item.len      = len;
      item.bits     = 256;
      item.register = 0;
      addr.push_back(base);
      part.push_back(item);
    end
  endfunction

  function automatic status_e curve_static_status(descriptor_t desc);
    curve_op_t   op;
    bit          reserved;
    int          c;
    int unsigned len[3];
    op       = curve_op(desc.opcode);
    reserved = (desc.reserved0 != 0) || (desc.reserved7 != 0);
    if (!op.slot && desc.slot != 0) reserved = 1;
    if (!op.inputs[1] && (desc.in1_addr != 0 || desc.in1_len != 0)) reserved = 1;
    if (!op.inputs[2] && (desc.in2_addr != 0 || desc.in2_len != 0)) reserved = 1;
    if (!op.result && (desc.result_addr != 0 || desc.result_len != 0)) reserved = 1;
    if (reserved) return ST_RESERVED_BITS;
    if (!curve_known(desc.opcode, desc.curve)) return ST_BAD_CURVE;
    if (desc.size_bits != 0) return ST_SIZE_RANGE;
    if ((desc.in0_addr[3:0] != 0) || (op.inputs[1] && desc.in1_addr[3:0] != 0) ||
        (op.inputs[2] && desc.in2_addr[3:0] != 0) || (op.result && desc.result_addr[3:0] != 0)) begin
      return ST_MISALIGNED;
    end
    c   = int'(desc.curve);
    len = '{desc.in0_len, desc.in1_len, desc.in2_len};
    for (int i = 0; i < 3; i++) begin
      if (!op.inputs[i]) continue;
      if (op.pairs[i] && len[i] != 2 * curve_f[c]) return ST_OPERAND_LONG;
      if (op.digests[i] && len[i] > 64) return ST_OPERAND_LONG;
      if (!op.pairs[i] && !op.digests[i] && len[i] > 32) return ST_OPERAND_LONG;
    end
    if (op.result && desc.result_len < curve_result_len(desc.opcode, c)) return ST_RESULT_LENGTH;
    return ST_OK;
  endfunction

  function automatic status_e curve_load_status(descriptor_t desc);
    longint unsigned addr[$];
    transfer_t       part[$];
    bit              long_value;
    for (int i = 0; i < 3; i++) begin
      curve_parts(desc, i, addr, part);
      long_value = 0;
      foreach (addr[k]) begin
        if (read_bad.exists(addr[k])) return ST_AXI_READ;
        if (operand_bits.exists(addr[k]) && operand_bits[addr[k]] > part[k].bits) long_value = 1;
      end
      if (long_value) return ST_OPERAND_LONG;
    end
    return ST_OK;
  endfunction

  // Reads and writes that a curve job with this descriptor issues
  function automatic void curve_expect(descriptor_t desc);
    longint unsigned addr[$];
    transfer_t       part[$];
    transfer_t       item;
    int              c;
    if (curve_static_status(desc) != ST_OK) return;
    c = int'(desc.curve);
    for (int i = 0; i < 3; i++) begin
      curve_parts(desc, i, addr, part);
      foreach (addr[k]) expect_read[addr[k]] = part[k];
    end
    item.words    = curve_sn[c];
    item.bits     = 0;
    item.register = 3;
    if (desc.opcode == OP_ECDSA_SIGN) begin
      item.len = curve_f[c];
      expect_write[desc.result_addr] = item;
      item.register = 4;
      expect_write[desc.result_addr+64'(curve_f[c])] = item;
    end else if (curve_op(desc.opcode).result) begin
      item.len = curve_result_len(desc.opcode, c);
      expect_write[desc.result_addr] = item;
    end
  endfunction

  function automatic void check_transfer(dma_cmd_t cmd);
    transfer_t want;
    int        reg_size;
    if (cmd.kind == DK_OPERAND && expect_read.exists(cmd.host_addr)) begin
      want = expect_read[cmd.host_addr];
      reads_seen[cmd.host_addr] = reads_seen.exists(cmd.host_addr) ? reads_seen[cmd.host_addr] + 1 : 1;
    end else if (cmd.kind == DK_RESULT && cmd.field_words == 0) begin
      if (!result_writes.exists(cmd.host_addr)) error($sformatf("zero write at %h before a result", cmd.host_addr));
      else if (result_lengths[cmd.host_addr] != int'(cmd.byte_len)) begin
        error($sformatf("zero write at %h of %0d bytes over a result of %0d", cmd.host_addr,
                        cmd.byte_len, result_lengths[cmd.host_addr]));
      end
      wipes_seen[cmd.host_addr] = 1;
      return;
    end else if (cmd.kind == DK_RESULT && expect_write.exists(cmd.host_addr)) begin
      want = expect_write[cmd.host_addr];
    end else begin
      return;
    end
    reg_size = (want.words + 3) / 4 * 4;
    if (int'(cmd.byte_len) != int'(want.len)) begin
      error($sformatf("%s at %h of %0d bytes, expected %0d", cmd.kind.name(), cmd.host_addr,
                      cmd.byte_len, want.len));
    end
    if (int'(cmd.field_words) != int'(want.words)) begin
      error($sformatf("%s at %h over %0d words, expected %0d", cmd.kind.name(), cmd.host_addr,
                      cmd.field_words, want.words));
    end
    if (int'(cmd.opmem_addr[WindowAddrW-1:0]) != int'(want.register) * reg_size ||
        cmd.opmem_addr[WindowAddrW] != cmd.window) begin
      error($sformatf("%s at %h to window word %0d, expected register %0d", cmd.kind.name(),
                      cmd.host_addr, cmd.opmem_addr[WindowAddrW-1:0], want.register));
    end
    if (cmd.kind == DK_OPERAND && int'(cmd.field_bits) != int'(want.bits)) begin
      error($sformatf("operand at %h limited to %0d bits, expected %0d", cmd.host_addr,
                      cmd.field_bits, want.bits));
    end
  endfunction


  // Static checks, in the check order of the specification
  function automatic status_e static_status(descriptor_t desc);
    op_info_t              info;
    logic            [2:0] used;
    longint unsigned       need_bytes;
    bit                    reserved;
    if (is_curve(desc.opcode)) return curve_static_status(desc);
    info       = op_info(desc.opcode);
    used       = info.inputs;
    need_bytes = (64'(desc.size_bits) + 7) >> 3;
    reserved   = (desc.reserved0 != 0) || (desc.reserved7 != 0);
    if (info.supported) begin
      if (!info.uses_slot && desc.slot != 0) reserved = 1;
      if (!info.uses_curve && desc.curve != 0) reserved = 1;
      if (!used[0] && (desc.in0_addr != 0 || desc.in0_len != 0)) reserved = 1;
      if (!used[1] && (desc.in1_addr != 0 || desc.in1_len != 0)) reserved = 1;
      if (!used[2] && (desc.in2_addr != 0 || desc.in2_len != 0)) reserved = 1;
      if (!info.result && (desc.result_addr != 0 || desc.result_len != 0)) reserved = 1;
    end
    if (reserved) return ST_RESERVED_BITS;
    if (!info.supported) return ST_BAD_OPCODE;
    if (desc.size_bits < info.size_min || desc.size_bits > info.size_max) return ST_SIZE_RANGE;
    if ((used[0] && desc.in0_addr[3:0] != 0) || (used[1] && desc.in1_addr[3:0] != 0) ||
        (used[2] && desc.in2_addr[3:0] != 0) || (info.result && desc.result_addr[3:0] != 0)) begin
      return ST_MISALIGNED;
    end
    if ((used[0] && desc.in0_len > 512) || (used[2] && desc.in2_len > 512) ||
        (used[1] && desc.in1_len > (info.double_in1 ? 1024 : 512))) begin
      return ST_OPERAND_LONG;
    end
    if (info.result && 64'(desc.result_len) < need_bytes) return ST_RESULT_LENGTH;
    return ST_OK;
  endfunction

  function automatic status_e slot_status(descriptor_t desc, int ring);
    op_info_t info;
    if (is_curve(desc.opcode)) begin
      if (!curve_op(desc.opcode).slot) return ST_OK;
      if (!slot_info[desc.slot].loaded) return ST_SLOT_EMPTY;
      if (!global_cfg.grant[desc.slot][ring]) return ST_SLOT_UNGRANTED;
      if (slot_info[desc.slot].key_type != curve_op(desc.opcode).key_type ||
          slot_info[desc.slot].curve != curve_e'(desc.curve)) begin
        return ST_SLOT_TYPE;
      end
      return ST_OK;
    end
    info = op_info(desc.opcode);
    if (!info.uses_slot) return ST_OK;
    if (!slot_info[desc.slot].loaded) return ST_SLOT_EMPTY;
    if (!global_cfg.grant[desc.slot][ring]) return ST_SLOT_UNGRANTED;
    if (slot_info[desc.slot].key_type != info.key_type ||
        slot_info[desc.slot].size_bits != desc.size_bits) begin
      return ST_SLOT_TYPE;
    end
    return ST_OK;
  endfunction

  function automatic int unsigned field_bits_of(descriptor_t desc, int input_index);
    op_info_t info;
    info = op_info(desc.opcode);
    if (input_index == 1 && info.double_in1) return 2 * int'(desc.size_bits);
    return int'(desc.size_bits);
  endfunction

  function automatic status_e load_status(descriptor_t desc, bit fill_fail);
    op_info_t        info;
    longint unsigned addr [3];
    if (is_curve(desc.opcode)) begin
      status_e status;
      status = curve_load_status(desc);
      if (status != ST_OK) return status;
      if (curve_op(desc.opcode).slot && key_status[desc.slot] != ST_OK) return key_status[desc.slot];
      if (curve_random_words(desc.opcode, desc.curve) != 0 && fill_fail) return ST_ENTROPY;
      return ST_OK;
    end
    info    = op_info(desc.opcode);
    addr[0] = desc.in0_addr;
    addr[1] = desc.in1_addr;
    addr[2] = desc.in2_addr;
    for (int i = 0; i < 3; i++) begin
      if (info.inputs[i]) begin
        if (read_bad.exists(addr[i])) return ST_AXI_READ;
        if (operand_bits.exists(addr[i]) && operand_bits[addr[i]] > field_bits_of(desc, i)) begin
          return ST_OPERAND_LONG;
        end
      end
    end
    if (info.uses_slot && key_status[desc.slot] != ST_OK) return key_status[desc.slot];
    if (info.entropy_words != 0 && fill_fail) return ST_ENTROPY;
    return ST_OK;
  endfunction

  function automatic void predict(ref job_info_t job);
    status_e  status;
    op_info_t info;
    info               = op_info(job.desc.opcode);
    job.expect_compute = 0;
    job.expect_result  = 0;
    if (job.bad_desc) begin
      job.expected_status = ST_AXI_READ;
      return;
    end
    status = static_status(job.desc);
    if (status == ST_OK) status = slot_status(job.desc, job.ring);
    if (status == ST_OK) status = load_status(job.desc, job.fill_fail);
    if (status == ST_OK) begin
      job.expect_compute = 1;
      status             = job.compute_status;
    end
    if (is_curve(job.desc.opcode)) info.result = curve_op(job.desc.opcode).result;
    if (status == ST_OK && info.result) begin
      if (write_bad.exists(job.desc.result_addr)) status = ST_AXI_WRITE;
      else if (job.desc.opcode == OP_ECDSA_SIGN &&
               write_bad.exists(job.desc.result_addr + 64'(curve_f[job.desc.curve]))) begin
        status = ST_AXI_WRITE;
      end else job.expect_result = 1;
    end
    job.expected_status = status;
  endfunction

  // ===========================================================================
  // Descriptor builders
  // ===========================================================================

  function automatic descriptor_t raw_desc(logic [7:0] opcode, int unsigned size,
                                           int unsigned slot = 0);
    descriptor_t desc;
    op_info_t    info;
    int unsigned bytes;
    info           = op_info(opcode);
    bytes          = (size + 7) / 8;
    desc           = '0;
    desc.opcode    = opcode;
    desc.size_bits = size_bits_t'(size);
    desc.slot      = slot_id_t'(slot);
    if (info.inputs[0]) begin
      desc.in0_addr               = new_buffer();
      desc.in0_len                = bytes;
      operand_bits[desc.in0_addr] = size;
    end
    if (info.inputs[1]) begin
      desc.in1_addr               = new_buffer();
      desc.in1_len                = info.double_in1 ? 2 * bytes : bytes;
      operand_bits[desc.in1_addr] = size - 1;
    end
    if (info.inputs[2]) begin
      desc.in2_addr               = new_buffer();
      desc.in2_len                = bytes;
      operand_bits[desc.in2_addr] = 17;
    end
    if (info.result) begin
      desc.result_addr = new_buffer();
      desc.result_len  = bytes;
    end
    return desc;
  endfunction

  // A well-formed curve descriptor: Q with x and y of bitlen(p) bits,
  // (r, s) of bitlen(n) bits, a digest of L octets (64 for P-521) unless
  // given
  function automatic descriptor_t curve_desc(logic [7:0] opcode, int curve, int unsigned slot = 0,
                                             int digest_len = -1);
    descriptor_t desc;
    curve_op_t   op;
    int unsigned f;
    int unsigned l;
    int unsigned len;
    op          = curve_op(opcode);
    f           = curve_f[curve];
    l           = curve_l[curve];
    len         = (digest_len >= 0) ? digest_len : (l > 64) ? 64 : l;
    desc        = '0;
    desc.opcode = opcode;
    desc.curve  = 4'(curve);
    desc.slot   = op.slot ? slot_id_t'(slot) : '0;
    desc.in0_addr = new_buffer();
    case (opcode)
      OP_ECDSA_SIGN: begin
        desc.in0_len                = len;
        operand_bits[desc.in0_addr] = 8 * ((len > l) ? l : len);
      end
      OP_ECDSA_VERIFY: begin
        desc.in0_len                         = 2 * f;
        operand_bits[desc.in0_addr]          = curve_pbits[curve];
        operand_bits[desc.in0_addr+64'(f)]   = curve_pbits[curve] - 1;
        desc.in1_addr                        = new_buffer();
        desc.in1_len                         = len;
        operand_bits[desc.in1_addr]          = (len == 0) ? 0 : 8 * ((len > l) ? l : len) - 3;
        desc.in2_addr                        = new_buffer();
        desc.in2_len                         = 2 * f;
        operand_bits[desc.in2_addr]          = curve_nbits[curve] - 2;
        operand_bits[desc.in2_addr+64'(f)]   = curve_nbits[curve];
      end
      OP_ECDH: begin
        desc.in0_len                       = 2 * f;
        operand_bits[desc.in0_addr]        = curve_pbits[curve] - 5;
        operand_bits[desc.in0_addr+64'(f)] = curve_pbits[curve];
      end
      default: begin
        desc.in0_len                = 32;
        operand_bits[desc.in0_addr] = 256;
      end
    endcase
    if (op.result) begin
      desc.result_addr = new_buffer();
      desc.result_len  = curve_result_len(opcode, curve);
    end
    return desc;
  endfunction

  // Queue a job on a ring without ringing the doorbell
  function automatic int queue_job(int ring, descriptor_t desc, int unsigned latency = 40,
                                   status_e compute_status = ST_OK, bit bad_desc = 0,
                                   bit fill_fail = 0);
    job_info_t       job;
    longint unsigned addr;
    job.fixed           = 0;
    job.watchdog_either = 0;
    job.allow_compute   = 0;
    job.start_cycle     = 0;
    job.done_cycle      = 0;
    job.computed        = 0;
    job.completed       = 0;
    job.width           = '0;
    job.ring            = ring;
    job.index           = sq_tail[ring];
    tag_next            = tag_next + 32'h0001_0003;
    job.tag             = tag_next;
    desc.tag            = job.tag;
    job.desc            = desc;
    job.bad_desc        = bad_desc;
    job.compute_latency = latency;
    job.compute_status  = compute_status;
    job.fill_fail       = fill_fail;
    job.expected_status = ST_OK;
    job.expect_compute  = 0;
    job.expect_result   = 0;
    addr           = sq_base_of(ring) + 64'(job.index) * 64;
    desc_mem[addr] = desc;
    if (bad_desc) desc_bad[addr] = 1;
    else if (desc_bad.exists(addr)) desc_bad.delete(addr);
    jobs.push_back(job);
    predict_pending.push_back(jobs.size() - 1);
    ring_jobs[ring].push_back(jobs.size() - 1);
    job_of_tag[job.tag] = jobs.size() - 1;
    sq_tail[ring]       = (sq_tail[ring] + 1) & ring_mask(ring);
    return jobs.size() - 1;
  endfunction

  function automatic int mod_mul(int ring, int unsigned latency = 40,
                                 status_e compute_status = ST_OK);
    return queue_job(ring, raw_desc(OP_MOD_MUL, 1024), latency, compute_status);
  endfunction

  // Expectations are computed in one place, at the clock edge after a job is
  // queued, so the simulator does not copy the prediction into every call of
  // queue_job. A test that sets an expectation itself keeps it.

  always @(posedge clk) begin
    job_info_t job;
    int        id;
    while (predict_pending.size() != 0) begin
      id  = predict_pending.pop_front();
      job = jobs[id];
      if (!job.fixed) begin
        predict(job);
        jobs[id] = job;
      end
      if (is_curve(job.desc.opcode)) curve_expect(job.desc);
    end
  end

  task automatic doorbell(int ring);
    @(posedge clk);
    ring_cfg[ring].sq_tail <= ring_index_t'(sq_tail[ring]);
  endtask

  task automatic pulse_ctrl(int ring, bit abort_ring, bit start);
    @(posedge clk);
    ring_ctrl[ring].abort_ring <= abort_ring;
    ring_ctrl[ring].start      <= start;
    @(posedge clk);
    ring_ctrl[ring] <= '0;
  endtask

  task automatic enable_ring(int ring, int unsigned size_log2 = 6, int unsigned weight = 1);
    @(posedge clk);
    ring_cfg[ring].sq_base   <= sq_base_of(ring);
    ring_cfg[ring].cq_base   <= cq_base_of(ring);
    ring_cfg[ring].size_log2 <= 4'(size_log2);
    ring_cfg[ring].weight    <= 8'(weight);
    ring_cfg[ring].enable    <= 1'b1;
    ring_ctrl[ring].start    <= 1'b1;
    @(posedge clk);
    ring_ctrl[ring] <= '0;
  endtask

  // ===========================================================================
  // DMA model
  // ===========================================================================

  typedef struct {
    dma_cmd_t cmd;
    longint   due;
    bit       aborted;
  } dma_item_t;

  dma_item_t read_q     [$];
  dma_item_t write_q    [$];
  int        beat_count;
  int        busy_count [2];

  function automatic longint due_after(ref dma_item_t queue[$], int unsigned latency);
    longint due;
    due = longint'(cycle) + latency + urand(read_jitter + 1);
    if (queue.size() != 0 && queue[$].due >= due) due = queue[$].due + 1;
    return due;
  endfunction

  function automatic void check_record(dma_cmd_t cmd);
    record_t   record;
    int        ring;
    int        id;
    job_info_t job;
    record = cmd.record;
    ring   = int'(record.ring);
    if (ring >= NumRings || done_count[ring] >= ring_jobs[ring].size()) begin
      error($sformatf("unexpected record ring %0d index %0d", ring, record.index));
      return;
    end
    id  = ring_jobs[ring][done_count[ring]];
    job = jobs[id];
    if (job.watchdog_either) begin
      job.expected_status = (record.status == ST_OK) ? ST_OK : ST_WATCHDOG;
      job.expect_result   = (record.status == ST_OK);
      job.expect_compute  = (record.status == ST_OK);
      job.allow_compute   = 1;
      jobs[id]            = job;
    end
    if (cmd.host_addr != cq_base_of(ring) + 64'(cq_position[ring]) * 16) begin
      error($sformatf(
            "ring %0d record at %h, expected position %0d", ring, cmd.host_addr, cq_position[ring]
            ));
    end
    if (int'(record.index) != job.index) begin
      error($sformatf("ring %0d record index %0d, expected %0d", ring, record.index, job.index));
    end
    if (record.tag != (job.bad_desc ? 32'd0 : job.tag)) begin
      error($sformatf("ring %0d index %0d tag %h, expected %h", ring, job.index, record.tag, job.tag
            ));
    end
    if (record.status != job.expected_status) begin
      error($sformatf(
            "ring %0d index %0d status %h, expected %h",
            ring,
            job.index,
            record.status,
            job.expected_status
            ));
    end
    if (record.phase != cq_phase[ring]) begin
      error($sformatf(
            "ring %0d index %0d phase %0d, expected %0d",
            ring,
            job.index,
            record.phase,
            cq_phase[ring]
            ));
    end
    if (record.reserved7 != 0 || record.reserved13 != 0) error("record reserved bytes set");
    if (job.computed) begin
      if (longint'(record.cycles) != job.done_cycle - job.start_cycle + 1) begin
        error($sformatf(
              "ring %0d index %0d cycles %0d, expected %0d",
              ring,
              job.index,
              record.cycles,
              job.done_cycle - job.start_cycle + 1
              ));
      end
    end else if (record.cycles != 0) begin
      error($sformatf(
            "ring %0d index %0d cycles %0d without compute", ring, job.index, record.cycles));
    end
    if (job.expect_compute && !job.computed && !job.allow_compute) begin
      error($sformatf("ring %0d index %0d never computed", ring, job.index));
    end
    if (!job.expect_compute && job.computed && !job.allow_compute) begin
      error($sformatf("ring %0d index %0d computed although it failed", ring, job.index));
    end
    if (job.desc.opcode == OP_ECDSA_SIGN &&
        job.expect_result != result_writes.exists(job.desc.result_addr + 64'(curve_f[job.desc.curve]))) begin
      error($sformatf("ring %0d index %0d second signature half written %0d, expected %0d", ring,
                      job.index, !job.expect_result, job.expect_result));
    end
    if (is_curve(job.desc.opcode) && job.expect_compute && !job.fixed) begin
      foreach (expect_read[a]) begin
        if (a == job.desc.in0_addr || a == job.desc.in1_addr || a == job.desc.in2_addr ||
            a == job.desc.in0_addr + 64'(curve_f[job.desc.curve]) ||
            a == job.desc.in2_addr + 64'(curve_f[job.desc.curve])) begin
          if (!reads_seen.exists(a) || reads_seen[a] != 1) begin
            error($sformatf("ring %0d index %0d part at %h read %0d times", ring, job.index, a,
                            reads_seen.exists(a) ? reads_seen[a] : 0));
          end
        end
      end
    end
    if (job.expect_result != result_writes.exists(job.desc.result_addr)) begin
      error($sformatf(
            "ring %0d index %0d result write %0d, expected %0d",
            ring,
            job.index,
            result_writes.exists(
                job.desc.result_addr
            ),
            job.expect_result
            ));
    end
    if (is_curve(job.desc.opcode) && job.expect_compute && !job.fixed &&
        (!const_requests.exists(job.tag) || const_requests[job.tag] != 1)) begin
      error($sformatf("ring %0d index %0d constant requests %0d", ring, job.index,
                      const_requests.exists(job.tag) ? const_requests[job.tag] : 0));
    end
    jobs[id].completed = 1;
    done_count[ring]++;
    cq_position[ring] = (cq_position[ring] + 1) & ring_mask(ring);
    if (cq_position[ring] == 0) cq_phase[ring] = !cq_phase[ring];
  endfunction

  function automatic dma_rsp_t answer(dma_item_t item);
    dma_rsp_t rsp;
    rsp        = '0;
    rsp.valid  = 1'b1;
    rsp.kind   = item.cmd.kind;
    rsp.window = item.cmd.window;
    rsp.ring   = item.cmd.ring;
    rsp.status = ST_OK;
    case (item.cmd.kind)
      DK_DESC: begin
        if (desc_bad.exists(item.cmd.host_addr) || !desc_mem.exists(item.cmd.host_addr)) begin
          rsp.status = ST_AXI_READ;
        end
      end
      DK_OPERAND: begin
        if (read_bad.exists(item.cmd.host_addr)) rsp.status = ST_AXI_READ;
        else begin
          rsp.bits = operand_bits.exists(item.cmd.host_addr) ?
              size_bits_t'(operand_bits[item.cmd.host_addr]) : '0;
          if (32'(rsp.bits) > 32'(item.cmd.field_bits)) rsp.status = ST_OPERAND_LONG;
        end
        if (item.aborted && rsp.status == ST_OK) rsp.status = ST_ABORTED;
      end
      DK_RESULT: begin
        if (write_bad.exists(item.cmd.host_addr)) rsp.status = ST_AXI_WRITE;
        else if (item.aborted) rsp.status = ST_ABORTED;
        // A write of no words is the zero rewrite of an earlier result
        if (rsp.status == ST_OK && item.cmd.field_words == 0) begin
          result_writes.delete(item.cmd.host_addr);
        end else if (rsp.status == ST_OK) begin
          result_writes[item.cmd.host_addr]   = 1;
          result_lengths[item.cmd.host_addr]  = int'(item.cmd.byte_len);
          result_answered[item.cmd.host_addr] = longint'(cycle);
        end
      end
      default: begin
        if (write_bad.exists(item.cmd.host_addr)) rsp.status = ST_AXI_WRITE;
        else begin
          record_mem[item.cmd.host_addr] = item.cmd.record;
          check_record(item.cmd);
        end
      end
    endcase
    return rsp;
  endfunction

  always @(posedge clk) begin
    dma_item_t item;
    dma_rsp_t  rsp;
    bit        read_answered;
    if (!rst_n) begin
      read_q.delete();
      write_q.delete();
      beat_count    <= 0;
      dma_cmd_ready <= 1'b0;
      dma_rsp       <= '0;
      desc_beat     <= '0;
      dma_busy      <= '0;
      busy_count    <= '{0, 0};
    end else begin
      dma_rsp   <= '0;
      desc_beat <= '0;

      if (dma_cmd_valid && dma_cmd_ready) begin
        if (dma_cmd.kind == DK_OPERAND && zeroizing && zeroize_busy_window == dma_cmd.window) begin
          error($sformatf("operand load into window %0d while it is zeroized", dma_cmd.window));
        end
        check_transfer(dma_cmd);
        item.cmd     = dma_cmd;
        item.aborted = 0;
        if (dma_cmd.kind inside {DK_DESC, DK_OPERAND}) begin
          item.due = due_after(read_q, read_latency);
          read_q.push_back(item);
        end else begin
          item.due = due_after(write_q, write_latency);
          write_q.push_back(item);
        end
        busy_count[dma_cmd.window]++;
        if (dma_cmd.kind == DK_DESC) begin
          desc_fetches[dma_cmd.ring]++;
          if (fetch_count.exists(dma_cmd.host_addr)) fetch_count[dma_cmd.host_addr]++;
          else fetch_count[dma_cmd.host_addr] = 1;
        end
      end
      dma_cmd_ready <= (urand(100) < cmd_ready_percent);

      // Cancelled commands end at once without further effect
      for (int w = 0; w < 2; w++) begin
        if (dma_cancel[w]) begin
          saw_cancel[w] = 1;
          foreach (read_q[i]) begin
            if (read_q[i].cmd.window == w && read_q[i].cmd.kind == DK_OPERAND) begin
              read_q[i].aborted = 1;
              read_q[i].due     = longint'(cycle);
            end
          end
          foreach (write_q[i]) begin
            if (write_q[i].cmd.window == w && write_q[i].cmd.kind == DK_RESULT) begin
              write_q[i].aborted = 1;
              write_q[i].due     = longint'(cycle);
            end
          end
        end
      end

      read_answered = 0;
      if (read_q.size() != 0 && read_q[0].due <= longint'(cycle)) begin
        item = read_q[0];
        if (item.cmd.kind == DK_DESC && beat_count < 4) begin
          desc_beat.valid <= 1'b1;
          desc_beat.ring <= item.cmd.ring;
          desc_beat.beat <= 2'(beat_count);
          desc_beat.data <= desc_mem.exists(
              item.cmd.host_addr
          ) ? desc_mem[item.cmd.host_addr][128*beat_count+:128] : '1;
          beat_count <= beat_count + 1;
        end else begin
          rsp = answer(item);
          dma_rsp <= rsp;
          read_answered = 1;
          beat_count <= 0;
          busy_count[item.cmd.window]--;
          void'(read_q.pop_front());
        end
      end
      if (!read_answered && write_q.size() != 0 && write_q[0].due <= longint'(cycle)) begin
        item = write_q[0];
        rsp  = answer(item);
        dma_rsp <= rsp;
        busy_count[item.cmd.window]--;
        void'(write_q.pop_front());
      end
      dma_busy[0] <= (busy_count[0] != 0);
      dma_busy[1] <= (busy_count[1] != 0);
    end
  end

  // ===========================================================================
  // Key, fill, pool, compute and zeroize models
  // ===========================================================================

  bit       key_busy;
  longint   key_due;
  bit       const_busy;
  longint   const_due;
  bit       saw_const_cancel;
  int       const_requests [logic [31:0]];

  function automatic int job_in_window(int window);
    logic [31:0] tag;
    tag = (window == 0) ? dut.g_job[0].u_job.entry_q.tag : dut.g_job[1].u_job.entry_q.tag;
    return job_of_tag.exists(tag) ? job_of_tag[tag] : -1;
  endfunction

  // Key copy to register 5, the job's random-word count, and constants of
  // the job's curve to register 15. kind is 1 key, 2 fill, 3 constants.
  function automatic void check_load_request(opmem_addr_t dest, int kind, int value);
    int          id;
    descriptor_t desc;
    int          c;
    id = job_in_window(int'(dest[WindowAddrW]));
    if (id < 0) begin
      error("load request from a window without a known job");
      return;
    end
    desc = jobs[id].desc;
    c    = int'(desc.curve);
    if (kind == 3) begin
      if (const_requests.exists(desc.tag)) const_requests[desc.tag]++;
      else const_requests[desc.tag] = 1;
    end
    if (!is_curve(desc.opcode)) begin
      if (kind == 3) error($sformatf("constant request for opcode %h", desc.opcode));
      return;
    end
    case (kind)
      1: if (int'(dest[WindowAddrW-1:0]) != 5 * reg_words(c)) begin
        error($sformatf("key of curve %0d to window word %0d", c, dest[WindowAddrW-1:0]));
      end
      2: if (value != int'(curve_random_words(desc.opcode, c))) begin
        error($sformatf("opcode %h curve %0d takes %0d random words", desc.opcode, c, value));
      end
      default: begin
        if (value != c) error($sformatf("constants of curve %0d for a curve %0d job", value, c));
        if (int'(dest[WindowAddrW-1:0]) != 15 * reg_words(c)) begin
          error($sformatf("constants of curve %0d to window word %0d", c, dest[WindowAddrW-1:0]));
        end
      end
    endcase
  endfunction
  slot_id_t key_slot;
  bit       fill_busy;
  longint   fill_due;
  bit       fill_fail_now;
  int       pool;
  int       entropy_timer;

  always @(posedge clk) begin
    if (!rst_n) begin
      key_busy   <= 0;
      key_ready  <= 1'b0;
      key_done   <= '0;
      fill_busy  <= 0;
      fill_ready <= 1'b0;
      fill_done  <= '0;
      const_busy  <= 0;
      const_ready <= 1'b0;
      const_done  <= '0;
      pool          = PoolWords;
      entropy_timer = 0;
    end else begin
      key_done   <= '0;
      fill_done  <= '0;
      const_done <= '0;

      if ((key_valid || fill_valid) && zeroizing) begin
        if ((key_valid && key_req.dest[OpmemAddrW-1] == zeroize_busy_window) ||
            (fill_valid && fill_req.dest[OpmemAddrW-1] == zeroize_busy_window)) begin
          error("key or fill request into a window being zeroized");
        end
      end
      if (key_valid && key_ready) begin
        check_load_request(key_req.dest, 1, 0);
        key_busy <= 1;
        key_due  <= longint'(cycle) + key_latency;
        key_slot <= key_req.slot;
      end
      if (key_cancel) saw_key_cancel = 1;
      if (key_busy && (key_cancel || key_due <= longint'(cycle))) begin
        key_busy        <= 0;
        key_done.valid  <= 1'b1;
        key_done.status <= key_cancel ? ST_ABORTED : key_status[key_slot];
      end
      key_ready <= !key_busy && !(key_valid && key_ready) && (urand(100) < unit_ready_percent);

      if (fill_valid && fill_ready) begin
        check_load_request(fill_req.dest, 2, int'(fill_req.count));
        if (int'(fill_req.count) > pool) begin
          error($sformatf("fill of %0d words with %0d in the pool", fill_req.count, pool));
        end
        pool = pool - int'(fill_req.count);
        fill_busy     <= 1;
        fill_due      <= longint'(cycle) + fill_latency;
        fill_fail_now <= fill_fail_next;
        fill_fail_next = 0;
      end
      if (fill_cancel) saw_fill_cancel = 1;

      if (const_valid && const_ready) begin
        check_load_request(const_req.dest, 3, int'(const_req.curve));
        const_busy <= 1;
        const_due  <= longint'(cycle) + const_latency;
      end
      if (const_cancel) saw_const_cancel = 1;
      if (const_busy && (const_cancel || const_due <= longint'(cycle))) begin
        const_busy        <= 0;
        const_done.valid  <= 1'b1;
        const_done.status <= const_cancel ? ST_ABORTED : ST_OK;
      end
      const_ready <= !const_busy && !(const_valid && const_ready) &&
          (urand(100) < unit_ready_percent);
      if (fill_busy && (fill_cancel || fill_due <= longint'(cycle))) begin
        fill_busy        <= 0;
        fill_done.valid  <= 1'b1;
        fill_done.status <= fill_cancel ? ST_ABORTED : (fill_fail_now ? ST_ENTROPY : ST_OK);
      end
      fill_ready <= !fill_busy && !(fill_valid && fill_ready) && (urand(100) < unit_ready_percent);

      if (entropy_period == 0) pool = PoolWords;
      else if (pool < PoolWords) begin
        entropy_timer++;
        if (entropy_timer >= int'(entropy_period)) begin
          entropy_timer = 0;
          pool++;
        end
      end
    end
  end

  assign pool_level = PoolLevelW'(pool);

  bit      computing;
  bit      compute_aborted;
  status_e compute_abort_status;
  longint  compute_due;
  int      computing_job;
  longint  zeroize_due;

  // A curve job runs with the curve's sizes and its width limit
  function automatic void check_curve_fields(int id);
    job_info_t         job;
    int                c;
    logic        [2:0] width;
    job = jobs[id];
    c   = int'(job.desc.curve);
    if (global_cfg.width < 3'(WidthMin)) width = 3'(WidthMin);
    else if (global_cfg.width > 3'(WidthMax)) width = 3'(WidthMax);
    else width = global_cfg.width;
    if (width > 3'(curve_width[c])) width = 3'(curve_width[c]);
    if (int'(compute_job.ring) != job.ring || int'(compute_job.index) != job.index ||
        compute_job.opcode != opcode_e'(job.desc.opcode) ||
        compute_job.curve != curve_e'(job.desc.curve) || compute_job.slot != job.desc.slot) begin
      error($sformatf("curve compute job fields differ for tag %h", job.tag));
    end
    if (int'(compute_job.words) != int'(curve_sn[c]) ||
        int'(compute_job.size_bits) != int'(curve_pbits[c])) begin
      error($sformatf("curve %0d job of %0d words and %0d bits", c, compute_job.words,
                      compute_job.size_bits));
    end
    if (compute_job.width != width) begin
      error($sformatf("curve %0d width %0d, expected %0d", c, compute_job.width, width));
    end
    if (compute_job.window != compute_window) error("compute job window differs from port");
    if (32'(compute_job.in0_bits) != operand_bits[job.desc.in0_addr]) begin
      error("curve in0 bits not passed to compute");
    end
  endfunction

  function automatic void check_job_fields(int id);
    job_info_t         job;
    word_count_t       words;
    logic        [2:0] width;
    op_info_t          info;
    job   = jobs[id];
    info  = op_info(job.desc.opcode);
    words = words_of(job.desc.size_bits);
    if (global_cfg.width < 3'(WidthMin)) width = 3'(WidthMin);
    else if (global_cfg.width > 3'(WidthMax)) width = 3'(WidthMax);
    else width = global_cfg.width;
    if (width > max_width(words)) width = max_width(words);
    if (is_curve(job.desc.opcode)) begin
      check_curve_fields(id);
      return;
    end
    if (int'(compute_job.ring) != job.ring || int'(compute_job.index) != job.index) begin
      error($sformatf(
            "compute job ring %0d index %0d, expected %0d %0d",
            compute_job.ring,
            compute_job.index,
            job.ring,
            job.index
            ));
    end
    if (compute_job.opcode != opcode_e'(job.desc.opcode) || compute_job.words != words ||
        compute_job.size_bits != job.desc.size_bits || compute_job.slot != job.desc.slot) begin
      error($sformatf("compute job fields differ for tag %h", job.tag));
    end
    if (compute_job.width != width) begin
      error($sformatf("compute width %0d, expected %0d", compute_job.width, width));
    end
    if (compute_job.window != compute_window) error("compute job window differs from port");
    if (info.inputs[0] && 32'(compute_job.in0_bits) != operand_bits[job.desc.in0_addr]) begin
      error("in0 bits not passed to compute");
    end
    if (info.inputs[1] && 32'(compute_job.in1_bits) != operand_bits[job.desc.in1_addr]) begin
      error("in1 bits not passed to compute");
    end
    if (info.inputs[2] && 32'(compute_job.in2_bits) != operand_bits[job.desc.in2_addr]) begin
      error("in2 bits not passed to compute");
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      computing    <= 0;
      compute_done <= '0;
      zeroizing    <= 0;
      zeroize_done <= 1'b0;
    end else begin
      compute_done <= '0;
      zeroize_done <= 1'b0;

      if (compute_start) begin
        if (computing) error("compute start while computing");
        if (!compute_active) error("compute start without compute_active");
        if (!job_of_tag.exists(compute_job.tag)) begin
          error($sformatf("compute start of unknown tag %h", compute_job.tag));
        end else begin
          computing_job = job_of_tag[compute_job.tag];
          check_job_fields(computing_job);
          jobs[computing_job].computed    = 1;
          jobs[computing_job].start_cycle = longint'(cycle);
          start_order.push_back(jobs[computing_job].ring);
          computing       <= 1;
          compute_aborted <= 0;
          compute_due     <= longint'(cycle) + jobs[computing_job].compute_latency;
        end
      end
      if (computing && !compute_active) error("compute_active dropped before done");
      if (compute_abort.valid) begin
        if (!computing && !compute_start) error("compute abort outside compute");
        saw_compute_abort = 1;
        abort_status_seen = compute_abort.status;
        compute_aborted      <= 1;
        compute_abort_status <= compute_abort.status;
        compute_due          <= longint'(cycle) + 3;
      end
      if (computing && compute_due <= longint'(cycle)) begin
        computing <= 0;
        compute_done.valid <= 1'b1;
        compute_done.status <= compute_aborted ? compute_abort_status :
            jobs[computing_job].compute_status;
        jobs[computing_job].done_cycle = longint'(cycle) + 1;
      end

      if (zeroize_valid) begin
        if (zeroizing) error("second zeroize request while one runs");
        zeroizing           <= 1;
        zeroize_busy_window <= zeroize_window;
        zeroize_due         <= longint'(cycle) + zeroize_latency;
        zeroize_count++;
      end
      if (zeroizing && zeroize_due <= longint'(cycle)) begin
        zeroizing    <= 0;
        zeroize_done <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Event monitors
  // ===========================================================================

  bit trace;

  always @(posedge clk) begin
    if (rst_n && trace) begin
      if (compute_start)
        $display("  %0d start ring %0d index %0d", cycle, compute_job.ring, compute_job.index);
      if (compute_abort.valid)
        $display("  %0d compute abort %h computing %0d", cycle, compute_abort.status, computing);
      if (compute_done.valid) $display("  %0d compute done %h", cycle, compute_done.status);
      for (int r = 0; r < NumRings; r++)
      if (ring_ctrl[r] != 0) $display("  %0d ctrl %0d %b", cycle, r, ring_ctrl[r]);
      for (int w = 0; w < 2; w++)
      if (dut.job_state[w] != dut.job_state_d[w])
        $display(
            "  %0d window %0d %s -> %s ring %0d index %0d status %h",
            cycle,
            w,
            dut.job_state[w].name(),
            dut.job_state_d[w].name(),
            dut.job_ring[w],
            dut.job_index[w],
            dut.job_status[w]
        );
    end
    if (rst_n) begin
      for (int r = 0; r < NumRings; r++) if (ring_event[r]) ring_events[r]++;
      if (err_event.valid) err_events.push_back(err_event);
      if (state_chk.value != ~state_chk.value_n) error("state copy mismatch");
    end
  end

  // ===========================================================================
  // Test helpers
  // ===========================================================================

  function automatic int pending_jobs();
    int count;
    count = 0;
    foreach (jobs[i]) if (!jobs[i].completed) count++;
    return count;
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_all_done(longint unsigned bound = 100000);
    longint unsigned start;
    start = cycle;
    while (pending_jobs() != 0) begin
      @(posedge clk);
      if (cycle - start > bound) begin
        error($sformatf("%0d jobs did not complete within %0d cycles", pending_jobs(), bound));
        return;
      end
    end
    wait_cycles(400);
  endtask

  task automatic wait_state(int window, job_state_e state, longint unsigned bound = 20000);
    longint unsigned start;
    start = cycle;
    forever begin
      @(negedge clk);
      if (window == 0 && dut.g_job[0].u_job.state_q == state) return;
      if (window == 1 && dut.g_job[1].u_job.state_q == state) return;
      if (cycle - start > bound) begin
        error($sformatf("window %0d never reached state %s", window, state.name()));
        return;
      end
    end
  endtask

  function automatic int window_of_ring(int ring);
    for (int w = 0; w < 2; w++) begin
      if (w == 0 && dut.g_job[0].u_job.state_q != JS_IDLE && dut.g_job[0].u_job.ring_q == ring)
        return 0;
      if (w == 1 && dut.g_job[1].u_job.state_q != JS_IDLE && dut.g_job[1].u_job.ring_q == ring)
        return 1;
    end
    return -1;
  endfunction

  // Wait until the job of a ring is in the given state, then abort the ring
  task automatic abort_in_state(int ring, job_state_e state);
    longint unsigned start;
    start = cycle;
    forever begin
      @(negedge clk);
      if ((dut.g_job[0].u_job.state_q == state && dut.g_job[0].u_job.ring_q == ring_id_t'(ring)) ||
          (dut.g_job[1].u_job.state_q == state && dut.g_job[1].u_job.ring_q == ring_id_t'(ring)))
        break;
      if (cycle - start > 20000) begin
        error($sformatf("ring %0d job never reached %s", ring, state.name()));
        return;
      end
    end
    ring_ctrl[ring].abort_ring = 1'b1;
    @(negedge clk);
    ring_ctrl[ring].abort_ring = 1'b0;
  endtask

  function automatic void expect_status(int id, status_e status, bit result, bit maybe_compute);
    jobs[id].expected_status = status;
    jobs[id].expect_result   = result;
    jobs[id].expect_compute  = (status == ST_OK);
    jobs[id].allow_compute   = maybe_compute;
    jobs[id].fixed           = 1;
  endfunction

  // Jobs queued but not started when a ring stops are fetched again later
  function automatic void check_end();
    int expected_errors;
    expected_errors = 0;
    foreach (jobs[i]) begin
      if (!jobs[i].completed) begin
        error($sformatf("ring %0d index %0d never completed", jobs[i].ring, jobs[i].index));
      end
      if (jobs[i].expected_status >= ST_ZERO_MODULUS) expected_errors++;
    end
    foreach (done_count[r]) begin
      if (ring_events[r] != done_count[r]) begin
        error($sformatf("ring %0d events %0d, completions %0d", r, ring_events[r], done_count[r]));
      end
    end
    if (err_events.size() != expected_errors) begin
      error($sformatf("%0d error events, expected %0d", err_events.size(), expected_errors));
    end
    if (zeroize_count != jobs.size()) begin
      error($sformatf("%0d window zeroizes for %0d jobs", zeroize_count, jobs.size()));
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================

  // A ring gets weight consecutive starts, weight 0 counts as 1
  task automatic test_weights();
    int weights   [3] = '{3, 0, 2};
    int left      [3];
    int expected  [$];
    int pointer;
    int credit;
    int effective;
    for (int r = 0; r < 3; r++) begin
      enable_ring(r, 6, weights[r]);
      ring_cfg[r].cq_head <= 1;  // completion ring full, nothing starts yet
      for (int i = 0; i < 12; i++) void'(mod_mul(r, 300));
    end
    for (int r = 0; r < 3; r++) doorbell(r);
    wait_cycles(2000);
    for (int r = 0; r < 3; r++) begin
      if (desc_fetches[r] != 2) error($sformatf("ring %0d prefetched %0d", r, desc_fetches[r]));
    end
    @(posedge clk);
    for (int r = 0; r < 3; r++) ring_cfg[r].cq_head <= 0;

    // Reference order with every ring eligible while it has jobs
    left    = '{12, 12, 12};
    pointer = 0;
    credit  = 0;
    while (left[0] + left[1] + left[2] != 0) begin
      if (pointer >= 3 || left[pointer] == 0) begin
        pointer = (pointer + 1) % NumRings;
        credit  = 0;
        continue;
      end
      expected.push_back(pointer);
      left[pointer]--;
      credit++;
      effective = (weights[pointer] == 0) ? 1 : weights[pointer];
      if (credit >= effective) begin
        pointer = (pointer + 1) % NumRings;
        credit  = 0;
      end
    end
    wait_all_done();
    if (start_order.size() != expected.size()) error("start count differs");
    foreach (expected[i]) begin
      if (i < start_order.size() && start_order[i] != expected[i]) begin
        error($sformatf("start %0d from ring %0d, expected ring %0d", i, start_order[i], expected[i]
              ));
      end
    end
  endtask

  // Two descriptors are fetched ahead, never more
  task automatic test_prefetch();
    enable_ring(0);
    void'(mod_mul(0, 3000));
    for (int i = 0; i < 5; i++) void'(mod_mul(0, 40));
    doorbell(0);
    wait_cycles(1500);
    if (desc_fetches[0] != 4) begin
      error($sformatf("%0d descriptor fetches while blocked, expected 4", desc_fetches[0]));
    end
    wait_all_done();
    if (desc_fetches[0] != 6) error($sformatf("%0d fetches, expected 6", desc_fetches[0]));
    foreach (fetch_count[a]) if (fetch_count[a] != 1) error($sformatf("%h fetched twice", a));
  endtask

  // The tail moves while a descriptor read is outstanding
  task automatic test_doorbell();
    read_latency = 200;
    enable_ring(0);
    void'(mod_mul(0));
    doorbell(0);
    wait_cycles(20);
    if (!dut.g_fetch[0].u_fetch.busy_o) error("no descriptor read outstanding");
    for (int i = 0; i < 4; i++) void'(mod_mul(0));
    doorbell(0);
    wait_all_done();
    if (desc_fetches[0] != 5) error($sformatf("%0d fetches, expected 5", desc_fetches[0]));
    foreach (fetch_count[a]) if (fetch_count[a] != 1) error($sformatf("%h fetched twice", a));
  endtask

  // Every status code of validation and load, and precedence between them
  task automatic test_validate();
    descriptor_t desc;
    int          id;

    slot_info[0] <= '{loaded: 1'b1, key_type: KEY_DH, size_bits: 13'd2048, curve: CURVE_P256};
    slot_info[1] <= '{
        loaded: 1'b1,
        key_type: KEY_RSA_CRT,
        size_bits: 13'd2048,
        curve: CURVE_P256
    };
    slot_info[2] <= '{loaded: 1'b1, key_type: KEY_DH, size_bits: 13'd1024, curve: CURVE_P256};
    slot_info[3] <= '{loaded: 1'b0, key_type: KEY_NONE, size_bits: '0, curve: CURVE_P256};
    global_cfg.grant[0] <= 8'h01;
    global_cfg.grant[1] <= 8'h01;
    global_cfg.grant[2] <= 8'h01;
    global_cfg.grant[3] <= 8'h01;
    global_cfg.grant[4] <= 8'h00;
    key_status[2] = ST_KEY_PARITY;
    @(posedge clk);
    @(posedge clk);
    enable_ring(0);

    desc           = raw_desc(OP_MOD_MUL, 1024);
    desc.reserved0 = 3'b100;
    void'(queue_job(0, desc));
    desc           = raw_desc(OP_MOD_MUL, 1024);
    desc.reserved7 = 64'h1;
    void'(queue_job(0, desc));
    desc         = raw_desc(OP_MOD_INV, 1024);
    desc.in2_len = 4;  // unused input
    void'(queue_job(0, desc));
    desc      = raw_desc(OP_MOD_MUL, 1024);
    desc.slot = 4'd1;  // slot field of an opcode without a key
    void'(queue_job(0, desc));
    desc        = raw_desc(OP_MOD_MUL, 1024);
    desc.opcode = 8'h7f;
    void'(queue_job(0, desc));
    desc = raw_desc(8'h14, 0);
    void'(queue_job(0, desc));
    desc = raw_desc(OP_MOD_MUL, 128);
    void'(queue_job(0, desc));
    desc = raw_desc(OP_MOD_EXP, 4097);
    void'(queue_job(0, desc));
    desc = raw_desc(OP_RSA_PUB, 1000);
    void'(queue_job(0, desc));
    desc             = raw_desc(OP_MOD_MUL, 1024);
    desc.in1_addr[2] = 1'b1;
    void'(queue_job(0, desc));
    desc                = raw_desc(OP_MOD_MUL, 1024);
    desc.result_addr[0] = 1'b1;
    desc.in0_len        = 600;  // misaligned outranks length
    void'(queue_job(0, desc));
    desc         = raw_desc(OP_MOD_MUL, 1024);
    desc.in2_len = 513;
    void'(queue_job(0, desc));
    desc         = raw_desc(OP_MOD_RED, 1024);
    desc.in1_len = 1025;
    void'(queue_job(0, desc));
    desc         = raw_desc(OP_MOD_RED, 1024);
    desc.in1_len = 1024;  // largest x is accepted
    void'(queue_job(0, desc));
    desc            = raw_desc(OP_MOD_MUL, 1024);
    desc.result_len = 127;
    void'(queue_job(0, desc));
    desc            = raw_desc(OP_MOD_MUL, 1024);
    desc.result_len = 4096;  // longer result buffers are fine
    void'(queue_job(0, desc));
    void'(queue_job(0, raw_desc(OP_DH, 2048, 3)));  // empty
    void'(queue_job(0, raw_desc(OP_DH, 2048, 4)));  // empty and ungranted
    global_cfg.grant[5] <= 8'h00;
    slot_info[5] <= '{loaded: 1'b1, key_type: KEY_DH, size_bits: 13'd2048, curve: CURVE_P256};
    @(posedge clk);
    void'(queue_job(0, raw_desc(OP_DH, 2048, 5)));  // ungranted
    void'(queue_job(0, raw_desc(OP_DH, 2048, 1)));  // wrong type
    void'(queue_job(0, raw_desc(OP_DH, 1024, 0)));  // wrong size
    void'(queue_job(0, raw_desc(OP_DH, 2048, 0)));  // good
    void'(queue_job(0, raw_desc(OP_RSA_CRT, 2048, 1)));  // good
    void'(queue_job(0, raw_desc(OP_DH, 1024, 2)));  // key parity
    void'(queue_job(0, raw_desc(OP_MOD_MUL, 1024), 40, ST_OK, 1));  // descriptor read error

    // Load-stage failures, first failing input wins
    desc                        = raw_desc(OP_MOD_MUL, 1024);
    read_bad[desc.in1_addr]     = 1;
    operand_bits[desc.in2_addr] = 2000;
    void'(queue_job(0, desc));
    desc                        = raw_desc(OP_MOD_MUL, 1024);
    operand_bits[desc.in0_addr] = 1025;
    read_bad[desc.in2_addr]     = 1;
    void'(queue_job(0, desc));
    desc                        = raw_desc(OP_MOD_RED, 1024);
    operand_bits[desc.in1_addr] = 2048;  // x of twice the size fits
    void'(queue_job(0, desc));
    desc                    = raw_desc(OP_DH, 1024, 2);
    read_bad[desc.in0_addr] = 1;  // input outranks key
    void'(queue_job(0, desc));

    // Compute and store failures
    void'(mod_mul(0, 60, ST_ZERO_MODULUS));
    void'(mod_mul(0, 60, ST_SIG_INVALID));
    void'(mod_mul(0, 60, ST_VERIFY_FAIL));
    desc                        = raw_desc(OP_MOD_EXP, 2048);
    write_bad[desc.result_addr] = 1;
    void'(queue_job(0, desc));
    void'(mod_mul(0));
    doorbell(0);
    wait_all_done();

    // Entropy failure, alone so the failing fill is known
    fill_fail_next = 1;
    void'(queue_job(0, raw_desc(OP_DH, 2048, 0), 40, ST_OK, 0, 1));
    void'(queue_job(0, raw_desc(OP_DH, 2048, 0)));
    doorbell(0);
    wait_all_done();

    // A failed record write is logged with record_failed
    id                                              = mod_mul(0);
    write_bad[cq_base_of(0)+64'(cq_position[0])*16] = 1;
    doorbell(0);
    wait_cycles(3000);
    if (err_events.size() == 0 || !err_events[$].record_failed ||
        int'(err_events[$].index) != jobs[id].index) begin
      error("failed record write not reported");
    end else begin
      void'(err_events.pop_back());
    end
    jobs[id].completed = 1;
    done_count[0]++;
    cq_position[0] = (cq_position[0] + 1) & ring_mask(0);
    if (cq_position[0] == 0) cq_phase[0] = !cq_phase[0];
    void'(mod_mul(0));
    doorbell(0);
    wait_all_done();
  endtask

  // Abort in validation, load, waiting for compute, compute and store
  task automatic test_abort();
    int id;
    enable_ring(0);
    enable_ring(1);

    // Validation
    id = mod_mul(0);
    expect_status(id, ST_ABORTED, 0, 0);
    doorbell(0);
    abort_in_state(0, JS_VALIDATE);
    wait_cycles(300);
    if (!ring_status[0].stopped) error("ring not stopped by abort");
    void'(mod_mul(0));
    doorbell(0);
    wait_cycles(300);
    if (done_count[0] != 1) error("stopped ring started a job");
    pulse_ctrl(0, 0, 1);
    wait_all_done();

    // Load, with the operand read outstanding
    read_latency = 300;
    id           = mod_mul(0);
    expect_status(id, ST_ABORTED, 0, 0);
    void'(mod_mul(0));
    void'(mod_mul(0));
    doorbell(0);
    saw_cancel = '{0, 0};
    abort_in_state(0, JS_LOAD);
    wait_cycles(800);
    if (!saw_cancel[0] && !saw_cancel[1]) error("load abort without DMA cancel");
    if (done_count[0] != 3) error("jobs behind the aborted one ran before restart");
    read_latency = 10;
    pulse_ctrl(0, 0, 1);
    wait_all_done();

    // Waiting for compute behind another ring's long job
    void'(mod_mul(1, 3000));
    doorbell(1);
    wait_cycles(200);
    id = mod_mul(0);
    expect_status(id, ST_ABORTED, 0, 0);
    doorbell(0);
    abort_in_state(0, JS_WAIT_COMPUTE);
    pulse_ctrl(0, 0, 1);
    void'(mod_mul(0));
    doorbell(0);
    wait_all_done();

    // Compute
    saw_compute_abort = 0;
    id                = mod_mul(0, 5000);
    expect_status(id, ST_ABORTED, 0, 1);
    doorbell(0);
    abort_in_state(0, JS_COMPUTE);
    wait_cycles(100);
    if (!saw_compute_abort || abort_status_seen != ST_ABORTED) error("no compute abort");
    saw_compute_abort = 0;
    pulse_ctrl(0, 0, 1);
    void'(mod_mul(0));
    doorbell(0);
    wait_all_done();

    // Store completes normally and the ring stops after it
    write_latency = 400;
    id            = mod_mul(0);
    void'(mod_mul(0));  // computed and waiting for the store stage
    doorbell(0);
    wait_cycles(200);
    abort_in_state(0, JS_RESULT);
    wait_cycles(1500);
    if (!jobs[id].completed) error("job in store did not complete");
    if (!ring_status[0].stopped) error("ring not stopped after store-stage abort");
    write_latency = 10;
    pulse_ctrl(0, 0, 1);
    wait_all_done();
  endtask

  // Watchdog expiry in each stage, by the abort paths
  task automatic test_watchdog();
    int id;
    enable_ring(0);

    // Validation: a limit of one cycle
    global_cfg.watchdog_limit <= 1;
    id = mod_mul(0);
    expect_status(id, ST_WATCHDOG, 0, 0);
    doorbell(0);
    wait_all_done();

    // Load
    global_cfg.watchdog_limit <= 100;
    read_latency = 400;
    saw_cancel   = '{0, 0};
    id           = mod_mul(0);
    expect_status(id, ST_WATCHDOG, 0, 0);
    doorbell(0);
    wait_all_done();
    if (!saw_cancel[0] && !saw_cancel[1]) error("load expiry without DMA cancel");
    read_latency = 10;

    // Compute
    global_cfg.watchdog_limit <= 500;
    saw_compute_abort = 0;
    id                = mod_mul(0, 2000);
    expect_status(id, ST_WATCHDOG, 0, 1);
    doorbell(0);
    wait_all_done();
    if (!saw_compute_abort || abort_status_seen != ST_WATCHDOG) error("no compute watchdog");
    saw_compute_abort = 0;

    // Store: the result write is cancelled and the job fails
    global_cfg.watchdog_limit <= 400;
    write_latency = 800;
    saw_cancel    = '{0, 0};
    id            = mod_mul(0, 100);
    expect_status(id, ST_WATCHDOG, 0, 1);
    doorbell(0);
    wait_all_done();
    if (!saw_cancel[0] && !saw_cancel[1]) error("store expiry without DMA cancel");
    write_latency = 10;

    // A good job afterwards
    global_cfg.watchdog_limit <= 0;
    void'(mod_mul(0, 3000));
    doorbell(0);
    wait_all_done();
  endtask

  // Watchdog expiry in each cycle around the result writes. A job either
  // completes with its result or fails with ST_WATCHDOG and leaves no result
  // bytes in host memory, so a write answered before the expiry must be
  // written again with zeros. The limit is swept from before the first result
  // write to past the last answer, measured on a run without a limit.
  longint start_seen;

  always @(posedge clk) if (rst_n && dut.start) start_seen = longint'(cycle);

  function automatic descriptor_t store_sweep_desc(bit sign);
    return sign ? curve_desc(OP_ECDSA_SIGN, 0, 0) : raw_desc(OP_MOD_MUL, 454);
  endfunction

  task automatic run_alone(descriptor_t desc, int unsigned limit, output int id);
    global_cfg.watchdog_limit <= limit;
    id                        = queue_job(0, desc, 20);
    jobs[id].watchdog_either  = 1;
    doorbell(0);
    while (!jobs[id].completed) @(posedge clk);
    ring_cfg[0].cq_head <= ring_index_t'(cq_position[0]);
    wait_cycles(40);
  endtask

  task automatic store_sweep(bit sign);
    descriptor_t     desc;
    longint unsigned high_addr;
    int              id;
    int              first;
    int              last;
    int              late_low;
    int              late_high;
    bit              ok_seen;
    bit              failed;

    // Active cycles up to each answer of a result write
    desc      = store_sweep_desc(sign);
    high_addr = desc.result_addr + 64'(curve_f[0]);
    run_alone(desc, 0, id);
    if (jobs[id].expected_status != ST_OK || !result_answered.exists(desc.result_addr)) begin
      error("sweep job without a limit did not complete");
      return;
    end
    first = int'(result_answered[desc.result_addr] - start_seen);
    last  = sign ? int'(result_answered[high_addr] - start_seen) : first;

    late_low  = 0;
    late_high = 0;
    ok_seen   = 0;
    for (int limit = first - 24; limit <= last + 6; limit++) begin
      desc      = store_sweep_desc(sign);
      high_addr = desc.result_addr + 64'(curve_f[0]);
      run_alone(desc, limit, id);
      failed = (jobs[id].expected_status == ST_WATCHDOG);
      if (failed && ok_seen) error($sformatf("limit %0d expired after a lower limit passed", limit));
      if (!failed) ok_seen = 1;
      if (failed && result_answered.exists(desc.result_addr)) late_low++;
      if (failed && sign && result_answered.exists(high_addr)) late_high++;
    end
    $display("  %s: limits %0d to %0d, %0d and %0d expiries after an answered write",
             sign ? "ECDSA_SIGN" : "MOD_MUL", first - 24, last + 6, late_low, late_high);
    if (!ok_seen) error("no limit of the sweep let the job complete");
    if (late_low == 0) error("no expiry fell after the first result write was answered");
    if (sign && late_high == 0) error("no expiry fell after the s half was answered");
  endtask

  task automatic test_watchdog_store();
    slot_info[0] <= '{loaded: 1'b1, key_type: KEY_ECC, size_bits: '0, curve: CURVE_P256};
    global_cfg.grant[0] <= 8'h01;
    write_latency = 5;
    enable_ring(0);
    store_sweep(0);
    store_sweep(1);
  endtask

  // A job waiting behind a long job of another ring does not expire
  task automatic test_wait_long();
    int long_id;
    int short_id;
    global_cfg.watchdog_limit <= 3000;
    enable_ring(0);
    enable_ring(1);
    long_id = mod_mul(1, 2800);
    doorbell(1);
    wait_cycles(100);
    short_id = mod_mul(0, 300);
    doorbell(0);
    wait_all_done();
    if (jobs[short_id].start_cycle - jobs[long_id].start_cycle < 2700) begin
      error("short job did not wait behind the long job");
    end
  endtask

  // Full, stopped and aborted rings do not hold up another ring
  task automatic test_no_stall();
    int aborted_id;
    enable_ring(0, 2);
    enable_ring(1);
    enable_ring(2);
    enable_ring(3);
    // Two entries used and one job in flight fill ring 0's completion ring
    for (int i = 0; i < 2; i++) void'(mod_mul(0, 50));
    doorbell(0);
    wait_cycles(2000);
    void'(mod_mul(0, 1500));
    for (int i = 0; i < 2; i++) void'(mod_mul(0, 50));
    doorbell(0);
    wait_cycles(2500);
    if (done_count[0] != 3) error($sformatf("full ring 0 completed %0d of 3", done_count[0]));
    pulse_ctrl(1, 1, 0);
    for (int i = 0; i < 5; i++) void'(mod_mul(1, 50));
    doorbell(1);
    aborted_id = mod_mul(2, 4000);
    expect_status(aborted_id, ST_ABORTED, 0, 1);
    doorbell(2);
    for (int i = 0; i < 10; i++) void'(mod_mul(3, 80));
    doorbell(3);
    abort_in_state(2, JS_COMPUTE);
    for (int i = 0; i < 4; i++) void'(mod_mul(2, 50));
    doorbell(2);
    wait_cycles(6000);
    if (done_count[3] != 10) error($sformatf("ring 3 completed %0d of 10", done_count[3]));
    if (done_count[0] != 3) error($sformatf("full ring 0 completed %0d", done_count[0]));
    if (done_count[1] != 0) error("stopped ring 1 completed jobs");
    if (done_count[2] != 1) error("aborted ring 2 went on");

    // Release every ring
    @(posedge clk);
    ring_cfg[0].cq_head <= ring_index_t'(cq_position[0]);
    pulse_ctrl(1, 0, 1);
    pulse_ctrl(2, 0, 1);
    wait_cycles(3000);
    @(posedge clk);
    ring_cfg[0].cq_head <= ring_index_t'(cq_position[0]);
    wait_all_done();
  endtask

  // One curve descriptor of the directed list: a well-formed descriptor and
  // one change to it
  typedef enum int {
    CM_NONE,
    CM_VERIFY_SLOT,
    CM_VERIFY_RESULT,
    CM_IN1_AND_CURVE,
    CM_IN2_ADDR,
    CM_RESERVED0,
    CM_CURVE_3,
    CM_CURVE_0,
    CM_CURVE_4,
    CM_CURVE_AND_SIZE,
    CM_SIZE,
    CM_MISALIGNED_IN2,
    CM_MISALIGNED_RESULT,
    CM_IN0_48,
    CM_IN0_132,
    CM_IN2_112,
    CM_IN0_33,
    CM_RESULT_159,
    CM_RESULT_65,
    CM_RESULT_31,
    CM_RESULT_4096,
    CM_IN0_EMPTY,
    CM_READ_Y,
    CM_LONG_X,
    CM_LONG_X_READ_Y,
    CM_LONG_S,
    CM_LONG_Y_READ_R,
    CM_WRITE_HIGH,
    CM_WRITE_LOW
  } curve_change_e;

  typedef struct {
    logic [7:0]    opcode;
    int            curve;
    int            slot;
    int            digest;
    curve_change_e change;
    status_e       compute;
  } curve_case_t;

  function automatic descriptor_t curve_case_desc(curve_case_t item);
    descriptor_t     desc;
    longint unsigned f;
    desc = curve_desc(item.opcode, item.curve, item.slot, item.digest);
    f    = 64'(curve_f[item.curve]);
    case (item.change)
      CM_VERIFY_SLOT:   desc.slot = 4'd1;
      CM_VERIFY_RESULT: desc.result_len = 96;
      CM_IN1_AND_CURVE: begin
        desc.in1_len = 4;
        desc.curve   = 4'd7;
      end
      CM_IN2_ADDR:      desc.in2_addr = 64'h1000;
      CM_RESERVED0:     desc.reserved0 = 3'b001;
      CM_CURVE_3:       desc.curve = 4'd3;
      CM_CURVE_0:       desc.curve = 4'd0;
      CM_CURVE_4:       desc.curve = 4'd4;
      CM_CURVE_AND_SIZE: begin
        desc.curve     = 4'd2;
        desc.size_bits = 13'd255;
      end
      CM_SIZE:          desc.size_bits = 13'd256;
      CM_MISALIGNED_IN2: begin
        desc.in2_addr[3] = 1'b1;
        desc.in0_len     = 7;
      end
      CM_MISALIGNED_RESULT: desc.result_addr[0] = 1'b1;
      CM_IN0_48:        desc.in0_len = 48;
      CM_IN0_132:       desc.in0_len = 132;
      CM_IN2_112:       desc.in2_len = 112;
      CM_IN0_33:        desc.in0_len = 33;
      CM_RESULT_159:    desc.result_len = 159;
      CM_RESULT_65:     desc.result_len = 65;
      CM_RESULT_31:     desc.result_len = 31;
      CM_RESULT_4096:   desc.result_len = 4096;
      CM_IN0_EMPTY: begin
        desc.in0_len                = 0;
        operand_bits[desc.in0_addr] = 0;
      end
      CM_READ_Y:        read_bad[desc.in0_addr+f] = 1;
      CM_LONG_X:        operand_bits[desc.in0_addr] = curve_pbits[item.curve] + 1;
      CM_LONG_X_READ_Y: begin
        operand_bits[desc.in0_addr] = curve_pbits[item.curve] + 1;
        read_bad[desc.in0_addr+f]   = 1;
      end
      CM_LONG_S:        operand_bits[desc.in2_addr+f] = curve_nbits[item.curve] + 1;
      CM_LONG_Y_READ_R: begin
        operand_bits[desc.in0_addr+f] = curve_pbits[item.curve] + 1;
        read_bad[desc.in2_addr]       = 1;
      end
      CM_WRITE_HIGH:    write_bad[desc.result_addr+f] = 1;
      CM_WRITE_LOW:     write_bad[desc.result_addr] = 1;
      default:          ;
    endcase
    return desc;
  endfunction

  // Curve descriptors: validation codes, pair and digest reads, the key,
  // constant and random-word requests, width limits and result writes. The
  // list is built first and queued from one place, which keeps the simulator
  // from copying the queueing code into every step.
  task automatic test_curve();
    curve_case_t cases       [$];
    int          id;
    int          sign_bad_high;
    int          sign_bad_low;
    int          batch_end   [$];
    slot_info[0] <= '{loaded: 1'b1, key_type: KEY_ECC, size_bits: '0, curve: CURVE_P256};
    slot_info[1] <= '{loaded: 1'b1, key_type: KEY_ECC, size_bits: '0, curve: CURVE_P384};
    slot_info[2] <= '{loaded: 1'b1, key_type: KEY_ECC, size_bits: '0, curve: CURVE_P521};
    slot_info[3] <= '{loaded: 1'b1, key_type: KEY_X25519, size_bits: '0, curve: CURVE_X25519};
    slot_info[4] <= '{loaded: 1'b1, key_type: KEY_ECC, size_bits: '0, curve: CURVE_P256};
    slot_info[5] <= '{loaded: 1'b0, key_type: KEY_NONE, size_bits: '0, curve: CURVE_P256};
    slot_info[6] <= '{loaded: 1'b1, key_type: KEY_DH, size_bits: 13'd2048, curve: CURVE_P256};
    slot_info[7] <= '{loaded: 1'b1, key_type: KEY_ECC, size_bits: '0, curve: CURVE_P256};
    for (int k = 0; k < 8; k++) global_cfg.grant[k] <= (k == 4) ? 8'h00 : 8'h01;
    global_cfg.width <= 3'd6;
    key_status[7] = ST_KEY_PARITY;
    entropy_period = 3;
    @(posedge clk);
    @(posedge clk);
    enable_ring(0, 7);

    // Every opcode on every curve it takes, and the digest lengths
    for (int c = 0; c < 3; c++) begin
      cases.push_back('{OP_ECDSA_SIGN, c, c, -1, CM_NONE, ST_OK});
      cases.push_back('{OP_ECDSA_VERIFY, c, 0, -1, CM_NONE, ST_OK});
      cases.push_back('{OP_ECDH, c, c, -1, CM_NONE, ST_OK});
      cases.push_back('{OP_ECDSA_SIGN, c, c, 64, CM_NONE, ST_OK});
      cases.push_back('{OP_ECDSA_SIGN, c, c, 20, CM_NONE, ST_OK});
      cases.push_back('{OP_ECDSA_VERIFY, c, 0, 64, CM_NONE, ST_OK});
      cases.push_back('{OP_ECDSA_VERIFY, c, 0, 0, CM_NONE, ST_OK});
    end
    cases.push_back('{OP_X25519, 3, 3, -1, CM_NONE, ST_OK});
    cases.push_back('{OP_X25519, 3, 3, -1, CM_IN0_EMPTY, ST_OK});
    cases.push_back('{OP_ECDH, 2, 2, -1, CM_RESULT_4096, ST_OK});
    batch_end.push_back(cases.size());

    // Validation, in the check order
    cases.push_back('{OP_ECDSA_VERIFY, 0, 0, -1, CM_VERIFY_SLOT, ST_OK});
    cases.push_back('{OP_ECDSA_VERIFY, 1, 0, -1, CM_VERIFY_RESULT, ST_OK});
    cases.push_back('{OP_ECDH, 0, 0, -1, CM_IN1_AND_CURVE, ST_OK});
    cases.push_back('{OP_X25519, 3, 3, -1, CM_IN2_ADDR, ST_OK});
    cases.push_back('{OP_ECDSA_SIGN, 0, 0, -1, CM_RESERVED0, ST_OK});
    cases.push_back('{OP_ECDH, 0, 3, -1, CM_CURVE_3, ST_OK});
    cases.push_back('{OP_X25519, 3, 3, -1, CM_CURVE_0, ST_OK});
    cases.push_back('{OP_ECDSA_SIGN, 0, 0, -1, CM_CURVE_4, ST_OK});
    cases.push_back('{OP_X25519, 3, 3, -1, CM_CURVE_AND_SIZE, ST_OK});
    cases.push_back('{OP_ECDH, 0, 0, -1, CM_SIZE, ST_OK});
    cases.push_back('{OP_ECDSA_VERIFY, 1, 0, -1, CM_MISALIGNED_IN2, ST_OK});
    cases.push_back('{OP_ECDSA_SIGN, 2, 2, -1, CM_MISALIGNED_RESULT, ST_OK});
    cases.push_back('{OP_ECDH, 0, 0, -1, CM_IN0_48, ST_OK});
    cases.push_back('{OP_ECDH, 2, 2, -1, CM_IN0_132, ST_OK});
    cases.push_back('{OP_ECDSA_VERIFY, 1, 0, -1, CM_IN2_112, ST_OK});
    cases.push_back('{OP_ECDSA_SIGN, 1, 1, 65, CM_NONE, ST_OK});
    cases.push_back('{OP_ECDSA_VERIFY, 2, 0, 65, CM_NONE, ST_OK});
    cases.push_back('{OP_X25519, 3, 3, -1, CM_IN0_33, ST_OK});
    cases.push_back('{OP_ECDSA_SIGN, 2, 2, -1, CM_RESULT_159, ST_OK});
    cases.push_back('{OP_ECDH, 2, 2, -1, CM_RESULT_65, ST_OK});
    cases.push_back('{OP_X25519, 3, 3, -1, CM_RESULT_31, ST_OK});
    cases.push_back('{OP_ECDH, 0, 5, -1, CM_NONE, ST_OK});  // empty
    cases.push_back('{OP_ECDH, 0, 4, -1, CM_NONE, ST_OK});  // ungranted
    cases.push_back('{OP_ECDH, 1, 0, -1, CM_NONE, ST_OK});  // P-256 key for P-384
    cases.push_back('{OP_X25519, 3, 0, -1, CM_NONE, ST_OK});  // ECC key for X25519
    cases.push_back('{OP_ECDH, 0, 3, -1, CM_NONE, ST_OK});  // X25519 key for ECDH
    cases.push_back('{OP_ECDSA_SIGN, 0, 6, -1, CM_NONE, ST_OK});  // DH key
    batch_end.push_back(cases.size());

    // Load: either half of a pair, read errors ahead of long values
    cases.push_back('{OP_ECDSA_VERIFY, 0, 0, -1, CM_READ_Y, ST_OK});
    cases.push_back('{OP_ECDSA_VERIFY, 1, 0, -1, CM_LONG_X, ST_OK});
    cases.push_back('{OP_ECDSA_VERIFY, 2, 0, -1, CM_LONG_X_READ_Y, ST_OK});
    cases.push_back('{OP_ECDSA_VERIFY, 2, 0, -1, CM_LONG_S, ST_OK});
    cases.push_back('{OP_ECDSA_VERIFY, 0, 0, -1, CM_LONG_Y_READ_R, ST_OK});
    cases.push_back('{OP_ECDH, 1, 1, -1, CM_READ_Y, ST_OK});
    cases.push_back('{OP_ECDH, 0, 7, -1, CM_NONE, ST_OK});  // key parity

    // Compute outcomes that are not faults, and a recheck fault
    cases.push_back('{OP_ECDSA_VERIFY, 0, 0, -1, CM_NONE, ST_SIG_INVALID});
    cases.push_back('{OP_ECDSA_SIGN, 1, 1, -1, CM_NONE, ST_SIGN_RETRY});
    cases.push_back('{OP_X25519, 3, 3, -1, CM_NONE, ST_X25519_ZERO});
    cases.push_back('{OP_ECDH, 2, 2, -1, CM_NONE, ST_CURVE_RECHECK});

    // Store: a failed second half rewrites the first one with zeros
    sign_bad_high = cases.size();
    cases.push_back('{OP_ECDSA_SIGN, 2, 2, -1, CM_WRITE_HIGH, ST_OK});
    sign_bad_low = cases.size();
    cases.push_back('{OP_ECDSA_SIGN, 1, 1, -1, CM_WRITE_LOW, ST_OK});
    cases.push_back('{OP_ECDSA_SIGN, 0, 0, -1, CM_NONE, ST_OK});
    batch_end.push_back(cases.size());

    foreach (cases[i]) begin
      id = queue_job(0, curve_case_desc(cases[i]), 60, cases[i].compute);
      if (i == sign_bad_high) sign_bad_high = id;
      if (i == sign_bad_low) sign_bad_low = id;
      if (batch_end.size() != 0 && i + 1 == batch_end[0]) begin
        void'(batch_end.pop_front());
        doorbell(0);
        wait_all_done();
      end
    end

    // An entropy failure, alone so the failing fill is known
    fill_fail_next = 1;
    void'(queue_job(0, curve_desc(OP_ECDH, 2, 2), 40, ST_OK, 0, 1));
    doorbell(0);
    wait_all_done();

    if (!wipes_seen.exists(jobs[sign_bad_high].desc.result_addr)) begin
      error("signature half written before a failed second half was not rewritten");
    end
    foreach (jobs[i]) begin
      if (jobs[i].desc.opcode == OP_ECDSA_SIGN && i != sign_bad_high &&
          wipes_seen.exists(jobs[i].desc.result_addr)) begin
        error($sformatf("zero rewrite of the result of ring %0d index %0d", jobs[i].ring,
                        jobs[i].index));
      end
    end
    if (result_writes.exists(jobs[sign_bad_low].desc.result_addr + 64'(curve_f[1]))) begin
      error("second signature half written after the first failed");
    end
    $display("  %0d curve jobs, %0d operand reads checked", jobs.size(), reads_seen.size());
  endtask

  // The same with the built curve jobs: ring 0 keeps P-256 signing jobs of
  // six random words, ring 1 one P-521 signing job of eleven
  task automatic test_pool_curve();
    int big_id;
    int small_done;
    slot_info[0] <= '{loaded: 1'b1, key_type: KEY_ECC, size_bits: '0, curve: CURVE_P256};
    slot_info[1] <= '{loaded: 1'b1, key_type: KEY_ECC, size_bits: '0, curve: CURVE_P521};
    global_cfg.grant[0] <= 8'h01;
    global_cfg.grant[1] <= 8'h02;
    entropy_period = 60;
    pool           = 0;
    enable_ring(0);
    enable_ring(1);
    for (int i = 0; i < 16; i++) void'(queue_job(0, curve_desc(OP_ECDSA_SIGN, 0, 0), 20));
    doorbell(0);
    wait_cycles(700);
    big_id = queue_job(1, curve_desc(OP_ECDSA_SIGN, 2, 1), 20);
    doorbell(1);
    while (!jobs[big_id].completed) begin
      @(posedge clk);
      if (cycle > 60000) break;
    end
    small_done = done_count[0];
    $display("  ring 1 completed after %0d ring 0 jobs", small_done);
    if (!jobs[big_id].completed || small_done >= 6) error("ring needing more words starved");
    wait_all_done(200000);
  endtask

  // A ring whose job needs more random words than another ring's jobs starts
  task automatic test_pool();
    int       big_id;
    int       small_done;
    op_info_t small_info;
    op_info_t big_info;
    if (config_name == "product") begin
      test_pool_curve();
      return;
    end
    small_info = op_info(OP_DH);
    big_info   = op_info(OP_RSA_CRT);
    slot_info[0] <= '{loaded: 1'b1, key_type: KEY_DH, size_bits: 13'd2048, curve: CURVE_P256};
    slot_info[1] <= '{
        loaded: 1'b1,
        key_type: KEY_RSA_CRT,
        size_bits: 13'd2048,
        curve: CURVE_P256
    };
    global_cfg.grant[0] <= 8'h01;
    global_cfg.grant[1] <= 8'h02;
    entropy_period = 60;
    pool           = 0;
    $display("  random words per job: ring 0 %0d, ring 1 %0d", small_info.entropy_words,
             big_info.entropy_words);
    if (small_info.entropy_words == 0 || small_info.entropy_words >= big_info.entropy_words) begin
      error("opcode needs not ordered");
    end
    enable_ring(0);
    enable_ring(1);
    for (int i = 0; i < 16; i++) void'(queue_job(0, raw_desc(OP_DH, 2048, 0), 20));
    doorbell(0);
    wait_cycles(700);
    big_id = queue_job(1, raw_desc(OP_RSA_CRT, 2048, 1), 20);
    doorbell(1);
    while (!jobs[big_id].completed) begin
      @(posedge clk);
      if (cycle > 60000) break;
    end
    small_done = done_count[0];
    $display("  ring 1 completed after %0d ring 0 jobs", small_done);
    if (!jobs[big_id].completed || small_done >= 6) error("ring needing more words starved");
    wait_all_done(200000);
  endtask

  // A ring that lacks random words and is passed over, never reached, by the
  // pointer. Ring 2's job moves the pointer past ring 0, and ring 1 stays
  // eligible with ECDH jobs of one word each while ring 0 waits for the
  // eleven words of a P-521 signature. Once a start passes ring 0 the pool is
  // held for it, so it starts as soon as eleven words have come in.
  task automatic test_pool_passed();
    int     big_id;
    longint doorbell_cycle;
    longint bound;
    int     small_before;
    slot_info[0] <= '{loaded: 1'b1, key_type: KEY_ECC, size_bits: '0, curve: CURVE_P256};
    slot_info[1] <= '{loaded: 1'b1, key_type: KEY_ECC, size_bits: '0, curve: CURVE_P521};
    global_cfg.grant[0] <= 8'h02;
    global_cfg.grant[1] <= 8'h01;
    entropy_period = 400;
    pool           = 6;
    enable_ring(0);
    enable_ring(1);
    enable_ring(2);
    void'(mod_mul(2, 50));
    doorbell(2);
    wait_cycles(100);
    for (int i = 0; i < 30; i++) begin
      void'(queue_job(1, curve_desc(OP_ECDH, 0, 0), 20, ST_RESULT_RANGE));
    end
    doorbell(1);
    wait_cycles(100);
    big_id = queue_job(0, curve_desc(OP_ECDSA_SIGN, 2, 1), 20);
    doorbell(0);
    doorbell_cycle = longint'(cycle);

    // Eleven words from an empty pool, with room for the jobs in flight
    bound = doorbell_cycle + 12 * longint'(entropy_period) + 2000;
    while (!jobs[big_id].completed && longint'(cycle) < bound) @(posedge clk);
    small_before = done_count[1];
    if (!jobs[big_id].completed) begin
      error($sformatf("passed-over ring lacking random words starved, %0d ring 1 jobs done",
                      small_before));
    end else begin
      $display("  ring 0 completed %0d cycles after its doorbell, after %0d ring 1 jobs",
               longint'(cycle) - doorbell_cycle, small_before);
    end
    wait_all_done(40 * entropy_period);
    if (done_count[1] == small_before) error("ring 1 did not go on after ring 0");
  endtask

  // Rings 1 and 2 keep backlogs of P-521 signing jobs, ring 3 one of RSA_PUB
  // jobs that take no random words, and ring 1 starts up to the given weight
  // in a row. With slow entropy the pool is held almost all the time, and it
  // must pass between the two signing rings whatever the pointer does.
  //
  // Wait bound of a signing ring. Once the ring lacks only random words, at
  // most seven holds of other rings come before its own, and each hold, its
  // own included, lasts until the words of one job (11 for P-521) are in the
  // pool and that job starts. That is at most 8 * 11 = 88 word arrivals, one
  // every entropy_period cycles. Each of the eight starts can also wait for
  // its load window to come free, for one start of ring 3 that the pointer
  // reaches first, and for its own load. The bench allows JobCycles for each
  // of these three. The wait is counted from the compute start of the ring's
  // previous job, or from its doorbell, which comes no later than the moment
  // it lacks only random words.
  //
  // With only two rings lacking words the holds must also alternate between
  // them, so no signing ring starts twice in a row.
  task automatic test_pool_rotation(int unsigned weight);
    localparam int unsigned HeavyJobs = 30;
    localparam int unsigned HeavyStarts = 6;
    localparam int unsigned LightOutstanding = 6;
    localparam longint JobCycles = 1000;
    int unsigned heavy_words;
    longint      bound;
    longint      since     [3];
    int          started   [3];
    int          heavy_last;
    int          light_queued;
    int          light_before;
    longint      longest   [3];
    int          next_order;
    bit          failed;

    slot_info[1] <= '{loaded: 1'b1, key_type: KEY_ECC, size_bits: '0, curve: CURVE_P521};
    global_cfg.grant[1] <= 8'h06;
    heavy_words    = curve_random_words(OP_ECDSA_SIGN, int'(CURVE_P521));
    entropy_period = 300;
    pool           = 0;
    if (op_info(OP_RSA_PUB).entropy_words != 0) error("RSA_PUB takes random words");
    bound = 8 * longint'(heavy_words) * longint'(entropy_period) + 8 * 3 * JobCycles;
    $display("  ring 1 weight %0d, %0d words per signing job, wait bound %0d cycles", weight,
             heavy_words, bound);

    enable_ring(1, 6, weight);
    enable_ring(2);
    enable_ring(3);
    for (int i = 0; i < int'(HeavyJobs); i++) begin
      void'(queue_job(1, curve_desc(OP_ECDSA_SIGN, int'(CURVE_P521), 1), 20));
      void'(queue_job(2, curve_desc(OP_ECDSA_SIGN, int'(CURVE_P521), 1), 20));
    end
    for (int i = 0; i < int'(LightOutstanding); i++) begin
      void'(queue_job(3, raw_desc(OP_RSA_PUB, 1024), 30));
    end
    light_queued = int'(LightOutstanding);
    doorbell(1);
    doorbell(2);
    doorbell(3);
    since[1]   = longint'(cycle);
    since[2]   = longint'(cycle);
    started    = '{0, 0, 0};
    longest    = '{0, 0, 0};
    heavy_last = 0;
    next_order = start_order.size();
    failed     = 0;
    light_before = done_count[3];

    // Follow the starts
    while (!failed && (started[1] < int'(HeavyStarts) || started[2] < int'(HeavyStarts))) begin
      @(posedge clk);
      while (next_order < start_order.size()) begin
        int ring;
        ring = start_order[next_order];
        next_order++;
        if (ring == 3) continue;
        if (longint'(cycle) - since[ring] > longest[ring]) begin
          longest[ring] = longint'(cycle) - since[ring];
        end
        if (ring == heavy_last) begin
          error($sformatf("ring %0d started two signing jobs in a row", ring));
        end
        heavy_last = ring;
        started[ring]++;
        since[ring] = longint'(cycle);
      end
      for (int ring = 1; ring <= 2; ring++) begin
        if (longint'(cycle) - since[ring] > bound) begin
          error($sformatf("ring %0d waited over %0d cycles, %0d and %0d starts of rings 1 and 2",
                          ring, bound, started[1], started[2]));
          failed = 1;
        end
      end

      // Keep ring 3 busy and the completion rings drained
      if (light_queued - (done_count[3] - light_before) < int'(LightOutstanding)) begin
        void'(queue_job(3, raw_desc(OP_RSA_PUB, 1024), 30));
        light_queued++;
        ring_cfg[3].sq_tail <= ring_index_t'(sq_tail[3]);
      end
      for (int ring = 1; ring <= 3; ring++) begin
        ring_cfg[ring].cq_head <= ring_index_t'(cq_position[ring]);
      end
    end
    $display("  longest wait ring 1 %0d cycles, ring 2 %0d cycles, %0d ring 3 jobs done",
             longest[1], longest[2], done_count[3] - light_before);
    if (done_count[3] - light_before < started[1] + started[2]) begin
      error("ring 3 did not go on while the pool was held");
    end

    // Drain the backlogs with a full pool
    entropy_period = 0;
    while (pending_jobs() != 0 && longint'(cycle) < test_bound - 1000) begin
      @(posedge clk);
      for (int ring = 1; ring <= 3; ring++) begin
        ring_cfg[ring].cq_head <= ring_index_t'(cq_position[ring]);
      end
    end
    wait_all_done(1000);
  endtask

  // Completion order and phase across several wraps on two rings
  task automatic test_order();
    int total;
    enable_ring(0, 2);
    enable_ring(1, 3, 2);
    for (int lap = 0; lap < 6; lap++) begin
      for (int i = 0; i < 3; i++) begin
        void'(mod_mul(0, urand(200) + 10, (urand(4) == 0) ? ST_OPERAND_RANGE : ST_OK));
        void'(mod_mul(1, urand(200) + 10));
      end
      doorbell(0);
      doorbell(1);
      wait_all_done();
      @(posedge clk);
      ring_cfg[0].cq_head <= ring_index_t'(cq_position[0]);
      ring_cfg[1].cq_head <= ring_index_t'(cq_position[1]);
    end
    total = done_count[0] + done_count[1];
    if (total != 36) error($sformatf("%0d completions, expected 36", total));
  endtask

  // Mixed traffic on four rings with random latencies and failures
  task automatic test_random();
    descriptor_t desc;
    int          ring;
    read_jitter        = 40;
    cmd_ready_percent  = 70;
    unit_ready_percent = 60;
    slot_info[0] <= '{loaded: 1'b1, key_type: KEY_DH, size_bits: 13'd2048, curve: CURVE_P256};
    slot_info[1] <= '{
        loaded: 1'b1,
        key_type: KEY_RSA_CRT,
        size_bits: 13'd2048,
        curve: CURVE_P256
    };
    global_cfg.grant[0] <= 8'h0f;
    global_cfg.grant[1] <= 8'h05;
    global_cfg.width <= 3'd6;
    entropy_period = 20;
    for (int r = 0; r < 4; r++) enable_ring(r, 3 + r, urand(4));
    for (int burst = 0; burst < 8; burst++) begin
      int queued[4] = '{0, 0, 0, 0};
      for (int i = 0; i < 16; i++) begin
        ring = urand(4);
        if (queued[ring] >= ring_mask(ring)) continue;
        queued[ring]++;
        case (urand(
            8
        ))
          0:       desc = raw_desc(OP_DH, 2048, 0);
          1:       desc = raw_desc(OP_RSA_CRT, 2048, 1);
          2:       desc = raw_desc(OP_MOD_EXP, 4096);
          3:       desc = raw_desc(OP_MOD_RED, 129 + urand(3900));
          4: begin
            desc = raw_desc(OP_MOD_MUL, 129 + urand(3900));
            desc.in0_len += urand(2) * 600;
          end
          5: begin
            desc = raw_desc(OP_MOD_INV, 129 + urand(3900));
            if (urand(2) == 1) read_bad[desc.in1_addr] = 1;
          end
          6: begin
            desc = raw_desc(OP_RSA_PUB, 1024 + urand(3000));
            if (urand(3) == 0) write_bad[desc.result_addr] = 1;
          end
          default: desc = raw_desc(OP_MOD_MUL, 1024);
        endcase
        void'(queue_job(
            ring, desc, urand(300) + 5, (urand(6) == 0) ? ST_EVEN_MODULUS : ST_OK, urand(20) == 0
        ));
      end
      for (int r = 0; r < 4; r++) doorbell(r);
      wait_all_done(200000);
      for (int r = 0; r < 4; r++) begin
        @(posedge clk);
        ring_cfg[r].cq_head <= ring_index_t'(cq_position[r]);
      end
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "weights";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("config=%s", config_name)) config_name = "ring";
    label = {"ring_", config_name, "_", test_name};
    void'($urandom(seed));
    $display("tb_pri_ring: test %s, seed %0d", label, seed);

    test_bound         = CycleBound;
    read_latency       = 10;
    write_latency      = 10;
    read_jitter        = 0;
    cmd_ready_percent  = 100;
    key_latency        = 12;
    fill_latency       = 6;
    const_latency      = 15;
    unit_ready_percent = 100;
    zeroize_latency    = 20;
    entropy_period     = 0;
    fill_fail_next     = 0;
    foreach (key_status[k]) key_status[k] = ST_OK;
    foreach (cq_phase[r]) cq_phase[r] = 1;
    buffer_next      = 64'h0000_0040_0000_0000;
    tag_next         = 32'h1000_0000;

    rst_n            = 1'b0;
    ring_cfg         = '0;
    ring_ctrl        = '0;
    global_cfg       = '0;
    global_cfg.width = 3'd4;
    engine_ready     = 1'b0;
    slot_info        = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    engine_ready <= 1'b1;

    case (test_name)
      "weights":   test_weights();
      "prefetch":  test_prefetch();
      "doorbell":  test_doorbell();
      "validate":  test_validate();
      "abort":     test_abort();
      "watchdog":  test_watchdog();
      "watchdog_store": test_watchdog_store();
      "wait_long": test_wait_long();
      "no_stall":  test_no_stall();
      "pool":      test_pool();
      "pool_passed": test_pool_passed();
      "pool_rotation": test_pool_rotation(2);
      "pool_rotation_255": test_pool_rotation(255);
      "curve":     test_curve();
      "order":     test_order();
      "random":    test_random();
      default:     error($sformatf("unknown test %s", test_name));
    endcase

    check_end();
    begin
      int    seen [status_e];
      string text;
      foreach (jobs[i]) begin
        if (seen.exists(jobs[i].expected_status)) seen[jobs[i].expected_status]++;
        else seen[jobs[i].expected_status] = 1;
      end
      text = "";
      foreach (seen[code]) text = {text, $sformatf(" %s:%0d", code.name(), seen[code])};
      $display("  statuses%s", text);
    end
    if (errors == 0) $display("PASS %s (%0d jobs, %0d cycles)", label, jobs.size(), cycle);
    else $display("FAIL %s: %0d errors", label, errors);
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  end

endmodule
