// =============================================================================
// test_system.cpp : rings, backpressure, reset, interrupts and key port
// =============================================================================

#include <algorithm>
#include <map>
#include <set>

#include "bench.h"

namespace tb {
namespace {

constexpr uint64_t kJobBound = 3000000;

// A short raw job of random kind and size
Job& random_job(Bench& bench, unsigned ring, const std::string& name, unsigned max_bits = 1024) {
  Harness& h = bench.h;
  static const uint8_t kinds[] = {pri::OP_MOD_MUL, pri::OP_MOD_EXP, pri::OP_MOD_RED,
                                  pri::OP_MOD_INV, pri::OP_RSA_PUB};
  uint8_t opcode = kinds[h.rng.range(0, 4)];
  unsigned bits = unsigned(h.rng.range(opcode == pri::OP_RSA_PUB ? 1024 : 129, max_bits));
  if (opcode == pri::OP_RSA_PUB && bits > max_bits) bits = 1024;

  // MOD_INV runs a full-length exponent, so it stays small here
  if (opcode == pri::OP_MOD_INV) bits = unsigned(h.rng.range(129, 256));
  Bytes n = random_bits(h.rng, bits, true, true);
  Bytes a = random_below(h.rng, n);
  JobOptions options;
  options.straddled(h.rng.chance(0.3)).slack(uint32_t(h.rng.range(0, 40)));
  switch (opcode) {
    case pri::OP_MOD_MUL:
      return submit_op(bench, ring, opcode, uint16_t(bits), {n, a, random_below(h.rng, n)}, name,
                       options);
    case pri::OP_MOD_EXP:
      return submit_op(bench, ring, opcode, uint16_t(bits),
                       {n, a, random_bits(h.rng, unsigned(h.rng.range(1, 40)))}, name,
                       options.exp_check());
    case pri::OP_MOD_RED:
      return submit_op(bench, ring, opcode, uint16_t(bits),
                       {n, random_bits(h.rng, unsigned(h.rng.range(1, 2 * bits)))}, name, options);
    case pri::OP_MOD_INV:
      return submit_op(bench, ring, opcode, uint16_t(bits), {n, a}, name, options);
    default:
      return submit_op(bench, ring, opcode, uint16_t(bits), {n, a, from_u64(3)}, name, options);
  }
}

// Keeps every listed ring supplied until each has run `count` jobs
void stream(Bench& bench, const std::vector<unsigned>& rings, unsigned count, unsigned max_bits) {
  Software& sw = bench.sw;
  std::map<unsigned, unsigned> submitted;
  uint64_t last_progress = bench.h.cycle();
  size_t finished = 0;
  for (;;) {
    bool more = false;
    for (unsigned ring : rings) {
      while (submitted[ring] < count && sw.free_entries(ring) > 0) {
        random_job(bench, ring, format("r%u_%u", ring, submitted[ring]), max_bits);
        ++submitted[ring];
      }
      more = more || submitted[ring] < count;
    }
    if (!more) break;
    bench.h.step(64);
    sw.poll_all();
    size_t done = std::count_if(sw.jobs.begin(), sw.jobs.end(),
                                [](const std::unique_ptr<Job>& job) { return job->done; });
    if (done != finished) {
      finished = done;
      last_progress = bench.h.cycle();
    }
    TB_CHECK(bench.h.cycle() - last_progress < kJobBound, "watchdog: stream made no progress");
  }
  sw.wait_all(kJobBound);
}

}  // namespace

// =============================================================================
// Several rings at once, weighted round-robin, polling and interrupts
// =============================================================================

TOP_TEST(rings, 40000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);

  // Every ring at once, with ring sizes from 4 to 64 entries
  const unsigned sizes[] = {2, 3, 4, 5, 6, 2, 3, 4};
  const unsigned weights[] = {1, 2, 3, 0, 4, 1, 8, 2};
  for (unsigned r = 0; r < 8; ++r) sw.setup_ring(r, sizes[r], weights[r]);
  stream(bench, {0, 1, 2, 3, 4, 5, 6, 7}, 4, 640);

  // Completion by interrupt, CQ_HEAD written back in batches
  h.reg_write(reg::kIrqEnable, 0xff);
  sw.use_irq = true;
  sw.cq_head_batch = 2;
  for (unsigned i = 0; i < 16; ++i) random_job(bench, i % 8, format("irq_%u", i), 384);
  sw.wait_all(kJobBound);
  sw.use_irq = false;
  sw.cq_head_batch = 1;
  h.wait([&] { return h.mem.idle(); }, 2000, "last record responses");
  h.step(16);
  h.reg_write(reg::kIrqStatus, 0xff);
  TB_CHECK(h.irq_ring() == 0, "ring interrupts high after all were consumed and cleared");

  // Weighted round-robin: rings 0..3 with weights 1, 2, 3 and 0, jobs of equal length
  const unsigned wrr_weights[] = {1, 2, 3, 0};
  for (unsigned r = 0; r < 4; ++r) sw.setup_ring(r, 5, wrr_weights[r]);
  Bytes blocker_n = random_bits(h.rng, 1024, true, true);
  sw.arrival_rings.clear();
  submit_op(bench, 7, pri::OP_MOD_EXP, 1024,
            {blocker_n, random_below(h.rng, blocker_n), random_bits(h.rng, 64)}, "blocker");
  const unsigned per_ring = 9;
  Bytes n = random_bits(h.rng, 512, true, true);
  for (unsigned i = 0; i < per_ring; ++i) {
    for (unsigned r = 0; r < 4; ++r) {
      submit_op(bench, r, pri::OP_MOD_EXP, 512, {n, random_below(h.rng, n), from_u64(0x10001)},
                format("wrr%u_%u", r, i), JobOptions().deferred());
    }
  }
  for (unsigned r = 0; r < 4; ++r) sw.doorbell(r);
  sw.wait_all(kJobBound);

  // Runs between the first full turn and the first ring running dry
  std::vector<unsigned> order;
  for (unsigned r : sw.arrival_rings) {
    if (r < 4) order.push_back(r);
  }
  std::map<unsigned, unsigned> seen;
  size_t end = order.size();
  for (size_t i = 0; i < order.size(); ++i) {
    if (++seen[order[i]] == per_ring) {
      end = i;
      break;
    }
  }
  std::string trace;
  for (size_t i = 0; i < end; ++i) trace += char('0' + order[i]);
  std::printf("WRR order %s\n", trace.c_str());
  std::vector<std::pair<unsigned, unsigned>> runs;
  for (size_t i = 0; i < end; ++i) {
    if (runs.empty() || runs.back().first != order[i]) runs.push_back({order[i], 0});
    ++runs.back().second;
  }
  TB_CHECK(runs.size() >= 6, "too few runs to judge the round-robin: %s", trace.c_str());
  for (size_t i = 1; i + 1 < runs.size(); ++i) {
    unsigned ring = runs[i].first;
    unsigned weight = std::max(1u, wrr_weights[ring]);
    TB_CHECK(runs[i].second == weight, "ring %u ran %u jobs in a turn with weight %u: %s", ring,
             runs[i].second, weight, trace.c_str());
    TB_CHECK(runs[i + 1].first == (ring + 1) % 4, "ring %u followed by ring %u: %s", ring,
             runs[i + 1].first, trace.c_str());
  }
}

// =============================================================================
// Backpressure and random latency on every channel
// =============================================================================

namespace {

void run_backpressure(Bench& bench, unsigned jobs_per_ring, unsigned max_bits) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  h.mem.config.latency_min = 1;
  h.mem.config.latency_max = 300;
  h.mem.config.aw_stall = h.mem.config.w_stall = h.mem.config.ar_stall = 0.4;
  h.mem.config.r_gap = h.mem.config.b_gap = 0.4;
  h.mem.config.per_id_order = true;
  h.axil.config.aw_delay_max = 6;
  h.axil.config.w_delay_max = 6;
  h.axil.config.ar_delay_max = 4;
  h.axil.config.b_ready_chance = 0.4;
  h.axil.config.r_ready_chance = 0.4;
  h.key.gap = 0.5;
  h.ent.stall = 0.5;
  h.ent.fail_chance = 0.2;  // no built operation takes random words

  for (unsigned r : {0u, 3u, 6u}) sw.setup_ring(r, 3, r + 1);

  // A key load runs beside the jobs
  RsaKey key = openssl_rsa_key(2048);
  h.key.load(9, rsa_crt_beats(key, 2048));
  std::vector<uint64_t> beats = rsa_crt_beats(key, 2048);

  stream(bench, {0, 3, 6}, jobs_per_ring, max_bits);
  h.wait([&] { return h.key.idle(); }, 100000, "key load under backpressure");
  h.step(16);
  TB_CHECK(h.model.key_load(9, beats), "model refused the key");
  TB_CHECK(h.reg_read(reg::kSlotStatus) == h.model.slot_status(), "SLOT_STATUS %04x, expected %04x",
           h.reg_read(reg::kSlotStatus), h.model.slot_status());
  std::printf("peak outstanding: %u reads, %u writes\n", h.mem.peak_reads(), h.mem.peak_writes());
}

}  // namespace

TOP_TEST(backpressure, 40000000) { run_backpressure(bench, 6, 1024); }

TOP_TEST(backpressure_long, 400000000) { run_backpressure(bench, 40, 4096); }

// =============================================================================
// Reset in mid-traffic, with accesses in the first cycle after it
// =============================================================================

TOP_TEST(reset_traffic, 40000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);

  const char* points[] = {"load", "compute", "store", "key load"};
  for (unsigned point = 0; point < 4; ++point) {
    // Traffic on two rings and a key load
    sw.setup_ring(0, 3);
    sw.setup_ring(5, 3);
    h.key.gap = 0.3;
    RsaKey key = openssl_rsa_key(1024);
    h.key.load(7, rsa_crt_beats(key, 1024));
    h.mem.config.latency_min = h.mem.config.latency_max = point == 0 ? 2000 : 100;
    std::vector<Job*> jobs;
    for (unsigned i = 0; i < 2; ++i) {
      Bytes n = random_bits(h.rng, 1024, true, true);
      jobs.push_back(&submit_op(bench, 0, pri::OP_RSA_PUB, 1024,
                                {n, random_below(h.rng, n), from_u64(65537)}, format("pre%u", i)));
      jobs.push_back(&random_job(bench, 5, format("pre5_%u", i)));
    }
    uint64_t result = jobs[0]->fields.result_addr;
    switch (point) {
      case 0:
        h.wait([&] { return h.mem.reads_outstanding() > 2; }, 100000, "operand reads");
        break;
      case 1:
        h.wait([&] { return h.mem.read_bursts() > 6 && h.mem.reads_outstanding() == 0; }, 100000,
               "operands in");
        h.step(300);
        break;
      case 2:
        h.wait(
            [&] { return h.mem.writes_outstanding() > 0 && h.mem.written(result, result + 256); },
            kJobBound, "result write in flight");
        break;
      default:
        h.wait([&] { return h.key.accepted_beats() > 10; }, 100000, "key beats");
        break;
    }
    std::printf("reset during %s at cycle %llu\n", points[point], (unsigned long long)h.cycle());

    // Reset, then a register read, a key header and an entropy word in the first cycle
    h.assert_reset();
    sw.forget();
    h.mem.config.latency_min = h.mem.config.latency_max = 100;
    h.step(3);
    h.key.gap = 0.0;
    Bytes p = random_bits(h.rng, 1024, true, true);
    std::vector<uint64_t> dh = dh_beats(p, random_below(h.rng, p), 1024);
    size_t id_read = h.axil.read(reg::kId);
    h.key.load(2, dh);
    h.release_reset();
    uint64_t first = h.cycle();
    uint64_t first_ent = 0;
    uint64_t first_axi = 0;
    bool key_ready_first = true;
    uint64_t bursts_before = h.mem.read_bursts() + h.mem.write_bursts();
    h.monitors.push_back([&](uint64_t cycle) {
      if (cycle == first) key_ready_first = h.key_ready();
      if (!first_axi && h.mem.read_bursts() + h.mem.write_bursts() > bursts_before) {
        first_axi = cycle;
      }
    });
    size_t accepted_before = h.ent.accepted().size();

    // A ring set up and rung before READY starts only after it
    sw.setup_ring(0, 3);
    Job& early = random_job(bench, 0, format("before_ready_%u", point));

    // Poll STATUS back to back until READY, noting the last read that saw it clear
    uint64_t last_not_ready = first;
    for (;;) {
      size_t handle = h.axil.read(reg::kStatus);
      h.wait([&] { return h.axil.op(handle).done; }, 2000, "STATUS read");
      if (h.axil.op(handle).data & 1) break;
      last_not_ready = h.axil.op(handle).ar_cycle;
      TB_CHECK(h.cycle() - first < 4200, "STATUS.READY not set within 4,096 cycles of reset");
    }
    h.wait([&] { return first_axi != 0; }, 20000, "first descriptor read after READY");
    h.monitors.clear();
    if (h.ent.accepted().size() > accepted_before)
      first_ent = h.ent.accepted()[accepted_before].cycle;

    const auto& read = h.axil.op(id_read);
    TB_CHECK(read.done && read.data == reg::kIdValue && read.resp == kRespOkay,
             "ID read in the first cycle after reset: %08x resp %u", read.data, read.resp);
    TB_CHECK(read.ar_cycle == first, "register read issued at the first cycle accepted at +%llu",
             (unsigned long long)(read.ar_cycle - first));
    TB_CHECK(!key_ready_first, "key_ready_o high in the first cycle after reset");
    TB_CHECK(first_ent == 0 || first_ent > last_not_ready,
             "entropy word accepted at cycle %llu while STATUS.READY was clear at %llu",
             (unsigned long long)first_ent, (unsigned long long)last_not_ready);
    TB_CHECK(last_not_ready > first + 40,
             "READY was set before the early ring was rung, so the "
             "start rule was not exercised");
    TB_CHECK(first_axi > last_not_ready,
             "AXI transaction at cycle %llu while STATUS.READY was clear at %llu",
             (unsigned long long)first_axi, (unsigned long long)last_not_ready);

    // Reset values, the new key and fresh traffic
    h.wait([&] { return h.key.idle(); }, 20000, "key load after reset");
    h.step(8);
    TB_CHECK(h.model.key_load(2, dh), "model refused the DH key");
    TB_CHECK(h.reg_read(reg::kSlotStatus) == h.model.slot_status(),
             "SLOT_STATUS %04x after reset and one load, expected %04x",
             h.reg_read(reg::kSlotStatus), h.model.slot_status());
    TB_CHECK(h.reg_read(reg::kErrCount) == 0 && h.reg_read(reg::kIrqStatus) == 0,
             "error state survived reset");
    TB_CHECK(h.reg_read(reg::ring(5, reg::kRingStatus)) == 0x8, "ring 5 STATUS after reset");
    sw.setup_ring(5, 3);
    std::vector<Job*> after{&early};
    for (unsigned i = 0; i < 3; ++i) {
      after.push_back(&random_job(bench, 0, format("post%u_%u", point, i)));
      after.push_back(&random_job(bench, 5, format("post5_%u_%u", point, i)));
    }
    sw.wait_jobs(after, kJobBound);
  }
}

// =============================================================================
// Interrupt set and clear in the same cycle
// =============================================================================

// The record write response is held in host memory and released at a chosen
// cycle, and the W1C write is started so that its effect lands a chosen
// number of cycles before, on or after the hardware set. The two latencies
// are measured first from the interrupt output.
TOP_TEST(irq_race, 8000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  sw.setup_ring(0, 4);
  h.reg_write(reg::kIrqEnable, 1);
  Bytes n = random_bits(h.rng, 256, true, true);
  auto quick = [&](const std::string& name) -> Job& {
    return submit_op(bench, 0, pri::OP_MOD_MUL, 256,
                     {n, random_below(h.rng, n), random_below(h.rng, n)}, name);
  };
  uint64_t cq_low = sw.rings[0].cq_base;
  uint64_t cq_high = cq_low + 16 * 16;
  auto wait_line = [&](bool level, uint64_t bound, const char* what) {
    h.wait([&] { return bool(h.irq_ring() & 1) == level; }, bound, what);
    return h.cycle();
  };

  // Set latency: record response to interrupt
  h.mem.hold_b(cq_low, cq_high);
  Job& first = quick("calibrate_set");
  h.wait([&] { return h.mem.b_held_waiting(); }, kJobBound, "record write");
  uint64_t release = h.cycle() + 10;
  h.mem.release_b(release);
  uint64_t rise = wait_line(true, 2000, "interrupt after the record");
  uint64_t set_delay = rise - release;
  sw.wait_jobs({&first}, kJobBound);

  // Clear latency: W1C write start to interrupt low
  uint64_t start = h.cycle();
  size_t clear = h.axil.write(reg::kIrqStatus, 1);
  uint64_t fall = wait_line(false, 2000, "interrupt after W1C");
  h.wait([&] { return h.axil.op(clear).done; }, 2000, "W1C write");
  uint64_t clear_delay = fall - start;
  std::printf(
      "interrupt latency: set %llu cycles after the record response, clear %llu cycles "
      "after the write starts\n",
      (unsigned long long)set_delay, (unsigned long long)clear_delay);

  for (int offset = -3; offset <= 3; ++offset) {
    // Bit set beforehand by a completed job
    Job& before = quick(format("pre_%d", offset));
    sw.wait_jobs({&before}, kJobBound);
    wait_line(true, 2000, "interrupt of the job before the race");

    h.mem.hold_b(cq_low, cq_high);
    Job& job = quick(format("race_%d", offset));
    h.wait([&] { return h.mem.b_held_waiting(); }, kJobBound, "record write");
    uint64_t set_cycle = h.cycle() + 20 + clear_delay;
    uint64_t release_at = set_cycle - set_delay;
    uint64_t clear_start = set_cycle + uint64_t(int64_t(offset)) - clear_delay;
    h.mem.release_b(release_at);
    while (h.cycle() < clear_start) h.step();
    size_t handle = h.axil.write(reg::kIrqStatus, 1);
    bool dropped = false;
    for (unsigned i = 0; i < 60; ++i) {
      h.step();
      if (h.cycle() > set_cycle - 10 && !(h.irq_ring() & 1)) dropped = true;
    }
    h.wait([&] { return h.axil.op(handle).done; }, 2000, "W1C write");
    bool final_level = h.irq_ring() & 1;
    std::printf("offset %+d: interrupt %s, ends %s\n", offset, dropped ? "dropped" : "held",
                final_level ? "high" : "low");
    if (offset < 0) {
      TB_CHECK(dropped && final_level, "clear %d cycles before the set: expected a drop and a rise",
               -offset);
    } else if (offset == 0) {
      TB_CHECK(!dropped && final_level, "set and clear in one cycle: the set must win");
    } else {
      TB_CHECK(!final_level, "clear %d cycles after the set must leave the bit clear", offset);
    }
    sw.wait_jobs({&job}, kJobBound);
  }
}

// =============================================================================
// Key-load port: formats, rejections, clears and key confinement
// =============================================================================

TOP_TEST(key_port, 8000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  h.key.gap = 0.3;
  h.reg_write(reg::kIrqEnable, reg::kIrqKeyLoadError);
  unsigned rejected = 0;
  std::vector<uint64_t> secrets;

  auto load = [&](unsigned slot, const std::vector<uint64_t>& beats, bool valid, const char* what) {
    bool loaded = h.key_load(slot, beats);
    TB_CHECK(loaded == valid, "key case %s: the model %s it", what, loaded ? "accepts" : "rejects");
    if (!loaded) ++rejected;
    if (loaded) secrets.insert(secrets.end(), beats.begin() + 1, beats.end());
    uint32_t status = h.reg_read(reg::kSlotStatus);
    TB_CHECK(status == h.model.slot_status(), "key case %s: SLOT_STATUS %04x, expected %04x", what,
             status, h.model.slot_status());
    uint32_t count = h.reg_read(reg::kKeyStatus);
    TB_CHECK(count == rejected, "key case %s: KEY_STATUS %u, expected %u", what, count, rejected);
    TB_CHECK(h.irq_error() == (rejected > 0), "key case %s: irq_error_o %d with %u rejections",
             what, h.irq_error(), rejected);
  };
  auto words = [&](unsigned count) {
    std::vector<uint64_t> out(count);
    for (auto& word : out) word = h.rng.next();
    return out;
  };
  auto with_header = [](uint64_t header, std::vector<uint64_t> data) {
    data.insert(data.begin(), header);
    return data;
  };

  // Valid loads of every format
  RsaKey key1024 = openssl_rsa_key(1024);
  RsaKey key4096 = openssl_rsa_key(4096);
  load(0, rsa_crt_beats(key1024, 1024), true, "rsa1024");
  load(15, rsa_crt_beats(key4096, 4096), true, "rsa4096");
  Bytes p = random_bits(h.rng, 2048, true, true);
  load(1, dh_beats(p, random_below(h.rng, p), 2048), true, "dh2048");
  load(2, with_header(key_header(pri::KEY_ECC, 0, 0, 4), words(4)), true, "p256");
  load(3, with_header(key_header(pri::KEY_ECC, 0, 1, 6), words(6)), true, "p384");
  load(4, with_header(key_header(pri::KEY_ECC, 0, 2, 9), words(9)), true, "p521");
  load(5, with_header(key_header(pri::KEY_X25519, 0, 3, 4), words(4)), true, "x25519");

  // Rejected loads
  load(6, with_header(key_header(7, 0, 0, 4), words(4)), false, "unknown type");
  load(6, with_header(key_header(pri::KEY_DH, 512, 0, 16), words(16)), false, "dh size 512");
  load(6, with_header(key_header(pri::KEY_ECC, 0, 3, 4), words(4)), false, "ecc curve 3");
  load(6, with_header(key_header(pri::KEY_X25519, 0, 0, 4), words(4)), false, "x25519 curve 0");
  load(6, with_header(key_header(pri::KEY_ECC, 0, 0, 4) | (1ULL << 22), words(4)), false,
       "reserved bit 22");
  load(6, with_header(key_header(pri::KEY_ECC, 0, 0, 4) | (1ULL << 50), words(4)), false,
       "reserved bit 50");
  load(6, with_header(key_header(pri::KEY_ECC, 0, 0, 5), words(5)), false, "words field 5");
  load(6, with_header(key_header(pri::KEY_ECC, 0, 0, 4), words(5)), false, "one beat too many");
  load(6, with_header(key_header(pri::KEY_ECC, 0, 0, 4), words(3)), false, "one beat short");

  // A rejected header empties a loaded slot
  load(2, with_header(key_header(pri::KEY_ECC, 0, 0, 6), words(6)), false, "bad reload of p256");

  // Clear by register, and the counter and interrupt clears
  h.reg_write(reg::kSlotClear, (1u << 0) | (1u << 5));
  TB_CHECK(h.reg_read(reg::kSlotStatus) == h.model.slot_status(),
           "SLOT_STATUS %04x after clear, expected %04x", h.reg_read(reg::kSlotStatus),
           h.model.slot_status());
  TB_CHECK(h.reg_read(reg::kSlotClear) == 0, "SLOT_CLEAR reads nonzero");
  h.reg_write(reg::kKeyStatus, 0x55);
  TB_CHECK(h.reg_read(reg::kKeyStatus) == 0, "KEY_STATUS not cleared by a write");
  rejected = 0;
  h.reg_write(reg::kIrqStatus, reg::kIrqKeyLoadError);
  TB_CHECK(!h.irq_error(), "irq_error_o high after KEY_LOAD_ERROR was cleared");

  // Jobs after the loads: no key word appears in any AXI write
  sw.setup_ring(0, 4);
  for (unsigned i = 0; i < 6; ++i) random_job(bench, 0, format("after_keys_%u", i));
  sw.wait_all(kJobBound);
  std::set<uint64_t> secret_set;
  for (uint64_t word : secrets) {
    if (word > 0xffff) secret_set.insert(word);
  }
  for (const auto& burst : h.mem.write_log()) {
    for (size_t i = 0; i + 8 <= burst.data.size(); i += 8) {
      uint64_t word = load_le(&burst.data[i], 8);
      TB_CHECK(!secret_set.count(word), "a key word reached the AXI port at %llx",
               (unsigned long long)(burst.addr + i));
    }
  }
}

}  // namespace tb
