// =============================================================================
// test_races.cpp : stops, pool holds and key loads at their edges
// =============================================================================

#include <algorithm>
#include <memory>

#include "ecc_bench.h"

namespace tb {
namespace {

constexpr uint64_t kJobBound = 3000000;

// =============================================================================
// Port timeline of one job
// =============================================================================

// A job's bus events, read from the host-memory logs. The watchdog of a job
// starts when it enters its load stage, which lies between the end of its
// descriptor read and its first operand read, so the worked cycles at any
// later cycle T lie between T - first_operand and T - descriptor_done.
struct Timeline {
  uint64_t descriptor_done = 0;
  uint64_t first_operand = 0;
  uint64_t last_operand = 0;
  std::vector<HostMemory::WriteBurst> result;
  uint64_t record = 0;
  bool record_seen = false;
};

bool inside(uint64_t addr, uint64_t base, uint64_t length) {
  return addr >= base && addr < base + length;
}

Timeline timeline_of(Bench& bench, const Job& job, size_t reads_from, size_t writes_from) {
  Harness& h = bench.h;
  const Software::Ring& ring = bench.sw.rings[job.ring];
  const pri::Descriptor& f = job.fields;
  uint64_t descriptor = ring.sq_base + 64ULL * job.index;
  Timeline line;

  const auto& reads = h.mem.read_log();
  for (size_t i = reads_from; i < reads.size(); ++i) {
    uint64_t addr = reads[i].ar.addr;
    if (addr == descriptor) {
      line.descriptor_done = reads[i].last_cycle;
      continue;
    }
    bool operand = (f.in0_len && inside(addr, f.in0_addr & ~15ULL, f.in0_len + 16)) ||
                   (f.in1_len && inside(addr, f.in1_addr & ~15ULL, f.in1_len + 16)) ||
                   (f.in2_len && inside(addr, f.in2_addr & ~15ULL, f.in2_len + 16));
    if (!operand) continue;
    if (!line.first_operand) line.first_operand = reads[i].accept_cycle;
    line.last_operand = std::max(line.last_operand, reads[i].last_cycle);
  }

  const auto& writes = h.mem.write_log();
  uint64_t records = 16ULL << ring.size_log2;
  for (size_t i = writes_from; i < writes.size(); ++i) {
    if (f.result_len && inside(writes[i].addr, f.result_addr, f.result_len)) {
      line.result.push_back(writes[i]);
    } else if (inside(writes[i].addr, ring.cq_base, records) && !line.record_seen) {
      line.record = writes[i].accept_cycle;
      line.record_seen = true;
    }
  }
  return line;
}

bool all_zero(const HostMemory::WriteBurst& burst) {
  for (size_t i = 0; i < burst.data.size(); ++i)
    if (burst.strobe[i] && burst.data[i]) return false;
  return true;
}

// Waits until the ring reports STOPPED and not BUSY
void wait_stopped(Bench& bench, unsigned ring) {
  Harness& h = bench.h;
  h.wait([&] { return (h.reg_read(reg::ring(ring, reg::kRingStatus)) & 6) == 2; }, 200000,
         format("ring %u stopping after abort", ring));
}

// Result buffer of `bytes` that lies within one 4 KiB page, so that every
// run of a sweep writes it with the same bursts
uint64_t one_page_buffer(Bench& bench, uint32_t bytes) {
  for (;;) {
    uint64_t addr = bench.sw.alloc(bytes);
    if ((addr & 0xfff) + bytes <= 4096) return addr;
  }
}

// =============================================================================
// Watchdog sweep over the store stage
// =============================================================================

// Outcome rules of a watchdog expiry at limit L, from the interface
// specification, sections 8.3 and 12. With the reference timeline R of the
// same job run without a limit:
//   L well below the worked cycles at R's first result burst: ST_WATCHDOG and
//     the result buffer untouched
//   L above the worked cycles at R's record write: ST_OK with the model's result
//   between: ST_OK, or ST_WATCHDOG with every issued burst rewritten with
//     zeros before the record, and every buffer byte zero or its canary
// Once one limit gives ST_OK every larger limit must too.
struct StoreSweep {
  std::function<Job&(const std::string&)> submit;
  unsigned focus_burst = 0;  // the sweep starts ahead of this result burst
  unsigned lead = 8;         // worked cycles swept ahead of it
  std::vector<uint32_t> extra;
  uint64_t job_bound = kJobBound;
};

void check_store_run(Bench& bench, const Job& job, const Timeline& line, uint32_t limit,
                     bool must_fail_clean, bool must_pass) {
  Harness& h = bench.h;
  const pri::Descriptor& f = job.fields;
  TB_CHECK(job.status == pri::ST_OK || job.status == pri::ST_WATCHDOG,
           "limit %u: job %s ended with %s, expected OK or WATCHDOG", limit, job.name.c_str(),
           pri::status_name(job.status));
  if (must_pass) {
    TB_CHECK(job.status == pri::ST_OK,
             "limit %u: ended with %s although the limit is above the worked cycles at the "
             "record write",
             limit, pri::status_name(job.status));
  }
  if (must_fail_clean) {
    TB_CHECK(job.status == pri::ST_WATCHDOG && line.result.empty(),
             "limit %u: ended with %s after %zu result bursts, expected WATCHDOG before the "
             "first result burst",
             limit, pri::status_name(job.status), line.result.size());
  }
  TB_CHECK(line.record_seen, "limit %u: no record write seen", limit);
  for (const auto& burst : line.result) {
    TB_CHECK(burst.accept_cycle < line.record, "limit %u: result burst at %llx after the record",
             limit, (unsigned long long)burst.addr);
  }

  if (job.status == pri::ST_OK) {
    for (const auto& burst : line.result) {
      TB_CHECK(!all_zero(burst), "limit %u: job ended OK after a zero rewrite at %llx", limit,
               (unsigned long long)burst.addr);
    }
    return;
  }

  // Failed job: no result byte stays in memory
  Bytes seen = h.mem.peek(f.result_addr, job.result_buffer);
  for (size_t i = 0; i < seen.size(); ++i) {
    TB_CHECK(seen[i] == 0 || seen[i] == job.canary[i],
             "limit %u: ST_WATCHDOG, but result byte %zu holds %02x (canary %02x) after %zu "
             "result bursts",
             limit, i, seen[i], job.canary[i], line.result.size());
  }

  // Every issued burst is followed by its zero rewrite over the same bytes
  for (size_t i = 0; i < line.result.size(); ++i) {
    const auto& burst = line.result[i];
    if (all_zero(burst)) continue;
    bool rewritten = false;
    for (size_t j = i + 1; j < line.result.size() && !rewritten; ++j) {
      const auto& zero = line.result[j];
      rewritten = zero.addr == burst.addr && zero.beats == burst.beats &&
                  zero.strobe == burst.strobe && all_zero(zero) && zero.resp == kRespOkay;
    }
    TB_CHECK(rewritten, "limit %u: ST_WATCHDOG, but the result burst at %llx (%u beats) was not "
             "rewritten with zeros before the record",
             limit, (unsigned long long)burst.addr, burst.beats);
  }
}

void run_store_sweep(Bench& bench, const StoreSweep& sweep) {
  Harness& h = bench.h;
  Software& sw = bench.sw;

  // Reference run without a limit
  h.reg_write(reg::kWatchdog, 0);
  size_t reads_from = h.mem.read_log().size();
  size_t writes_from = h.mem.write_log().size();
  Job& reference = sweep.submit("reference");
  TB_CHECK(reference.expected.status == pri::ST_OK, "reference job is not a good job for the model");
  sw.wait_jobs({&reference}, sweep.job_bound);
  TB_CHECK(reference.status == pri::ST_OK, "reference job ended with %s",
           pri::status_name(reference.status));
  Timeline ref = timeline_of(bench, reference, reads_from, writes_from);
  TB_CHECK(ref.descriptor_done && ref.first_operand && ref.record_seen,
           "reference job: descriptor read, operand read or record not seen");
  TB_CHECK(ref.result.size() > sweep.focus_burst, "reference job wrote %zu result bursts",
           ref.result.size());
  for (const auto& burst : ref.result) {
    std::printf("reference result burst at %llx, %u beats, AW at +%llu from the first operand read\n",
                (unsigned long long)burst.addr, burst.beats,
                (unsigned long long)(burst.accept_cycle - ref.first_operand));
  }

  // Worked cycles at the focus burst and at the record, low and high bounds
  uint64_t focus_low = ref.result[sweep.focus_burst].accept_cycle - ref.first_operand;
  uint64_t first_low = ref.result[0].accept_cycle - ref.first_operand;
  uint64_t record_high = ref.record - ref.descriptor_done + 1;
  std::printf("worked cycles: first result burst >= %llu, record <= %llu\n",
              (unsigned long long)first_low, (unsigned long long)record_high);

  // Every fourth limit over the lead, then every limit from a few cycles
  // ahead of the focus burst to past the record
  std::vector<uint32_t> limits;
  uint64_t near = std::min(sweep.lead, 6u);
  uint64_t dense = focus_low > near ? focus_low - near : 1;
  for (uint64_t limit = focus_low > sweep.lead ? focus_low - sweep.lead : 1; limit < dense;
       limit += 4)
    limits.push_back(uint32_t(limit));
  for (uint64_t limit = dense; limit <= record_high + 4; ++limit) limits.push_back(uint32_t(limit));
  for (uint32_t limit : sweep.extra)
    if (std::find(limits.begin(), limits.end(), limit) == limits.end()) limits.push_back(limit);
  std::sort(limits.begin(), limits.end());

  uint32_t first_ok = 0;
  unsigned failed = 0;
  for (uint32_t limit : limits) {
    h.reg_write(reg::kWatchdog, limit);
    reads_from = h.mem.read_log().size();
    writes_from = h.mem.write_log().size();
    Job& job = sweep.submit(format("limit_%u", limit));
    job.also = {pri::ST_WATCHDOG};
    sw.wait_jobs({&job}, sweep.job_bound);
    Timeline line = timeline_of(bench, job, reads_from, writes_from);
    bool must_fail_clean = uint64_t(limit) + 4 < first_low;
    bool must_pass = limit > record_high + 2;
    std::printf("limit %u: %s, %zu result bursts\n", limit, pri::status_name(job.status),
                line.result.size());
    check_store_run(bench, job, line, limit, must_fail_clean, must_pass);
    if (job.status == pri::ST_OK && !first_ok) first_ok = limit;
    TB_CHECK(job.status == pri::ST_OK || !first_ok,
             "limit %u ended with %s although limit %u ended OK", limit,
             pri::status_name(job.status), first_ok);
    if (job.status != pri::ST_OK) ++failed;
  }
  std::printf("%zu limits from %u to %u: %u ended with WATCHDOG, first OK at %u\n", limits.size(),
              limits.front(), limits.back(), failed, first_ok);
  TB_CHECK(first_ok, "no limit up to %u let the job complete", limits.back());

  // No limit again
  h.reg_write(reg::kWatchdog, 0);
  Job& after = sweep.submit("after");
  sw.wait_jobs({&after}, sweep.job_bound);
  TB_CHECK(after.status == pri::ST_OK, "job after the sweep ended with %s",
           pri::status_name(after.status));
}

// Refusal of a job's result range: every write into it that follows the
// first one answers SLVERR. The host memory's write hook is chained and put
// back when the test ends.
class Refusal {
 public:
  explicit Refusal(HostMemory& mem) : mem_(mem), previous_(mem.on_write) {
    auto state = state_;
    HostMemory* memory = &mem_;
    auto previous = previous_;
    mem_.on_write = [state, memory, previous](const HostMemory::WriteBurst& burst) {
      if (previous) previous(burst);
      if (state->armed && burst.addr >= state->low && burst.addr < state->high) {
        memory->add_write_error(state->low, state->high, kRespSlverr);
        state->armed = false;
      }
    };
  }
  ~Refusal() { mem_.on_write = previous_; }

  void arm(uint64_t addr, uint32_t length, bool refuse) {
    mem_.clear_errors();
    state_->low = addr;
    state_->high = addr + length;
    state_->armed = refuse;
  }

 private:
  struct State {
    uint64_t low = 0;
    uint64_t high = 0;
    bool armed = false;
  };
  HostMemory& mem_;
  std::function<void(const HostMemory::WriteBurst&)> previous_;
  std::shared_ptr<State> state_ = std::make_shared<State>();
};

}  // namespace

// A 454-bit MOD_MUL at 5-cycle host latency: a 57-octet result in one
// burst of four beats
TOP_TEST(store_watchdog, 2000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  h.mem.config.latency_min = h.mem.config.latency_max = 5;
  sw.setup_ring(0, 4);

  const unsigned bits = 454;
  Bytes n = random_bits(h.rng, bits, true, true);
  Bytes a = random_below(h.rng, n);
  Bytes b = random_below(h.rng, n);
  pri::Descriptor fields = make_descriptor(pri::OP_MOD_MUL, bits, 0);
  fields.in0_addr = sw.place(n);
  fields.in0_len = uint32_t(n.size());
  fields.in1_addr = sw.place(a);
  fields.in1_len = uint32_t(a.size());
  fields.in2_addr = sw.place(b);
  fields.in2_len = uint32_t(b.size());
  fields.result_len = result_bytes(bits) + 16;

  StoreSweep sweep;
  sweep.submit = [&](const std::string& name) -> Job& {
    pri::Descriptor job_fields = fields;
    job_fields.tag = uint32_t(h.rng.next());
    job_fields.result_addr = one_page_buffer(bench, job_fields.result_len);
    h.mem.poke(job_fields.result_addr, h.rng.bytes(job_fields.result_len));
    return sw.submit(0, job_fields, name);
  };
  sweep.lead = 16;
  sweep.extra = {1616};
  run_store_sweep(bench, sweep);
}

// The s half of a P-256 ECDSA_SIGN, the second of two result bursts
TOP_TEST(store_watchdog_sign, 20000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  script.restart();
  bring_up(bench);
  h.mem.config.latency_min = h.mem.config.latency_max = 5;
  sw.setup_ring(0, 4);
  const uint8_t curve = pri::CURVE_P256;
  CurveKey key = make_curve_key(h.rng, curve);
  load_curve_key(bench, 0, key, 0x01);
  Octets digest = h.rng.bytes(32);

  StoreSweep sweep;
  sweep.submit = [&](const std::string& name) -> Job& {
    pri::Descriptor fields = sign_fields(bench, curve, 0, digest);
    fields.result_addr = one_page_buffer(bench, fields.result_len);
    h.mem.poke(fields.result_addr, h.rng.bytes(fields.result_len));
    return submit_curve(bench, script, 0, fields, name);
  };
  sweep.focus_burst = 1;
  sweep.lead = 0;
  sweep.job_bound = 400000;
  run_store_sweep(bench, sweep);
}

// =============================================================================
// Refused zero rewrite after a late expiry
// =============================================================================

// The job of store_watchdog with its result range refusing every write that
// follows the data burst, so that the zero rewrite answers SLVERR. The data
// burst answers OKAY and the SLVERR comes well after any expiry, so every
// limit must end ST_OK or ST_WATCHDOG (interface specification, section 12).
// A zero-rewrite burst that answers SLVERR is not repeated (section 8.3), so
// a failed job that issued the data burst writes exactly one zero burst. The
// buffer may then still hold the result, so the test judges the buffer
// itself.
TOP_TEST(store_zero_refused, 2000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  h.mem.config.latency_min = h.mem.config.latency_max = 5;
  sw.setup_ring(0, 4);

  const unsigned bits = 454;
  Bytes n = random_bits(h.rng, bits, true, true);
  Bytes a = random_below(h.rng, n);
  Bytes b = random_below(h.rng, n);
  pri::Descriptor fields = make_descriptor(pri::OP_MOD_MUL, bits, 0);
  fields.in0_addr = sw.place(n);
  fields.in0_len = uint32_t(n.size());
  fields.in1_addr = sw.place(a);
  fields.in1_len = uint32_t(a.size());
  fields.in2_addr = sw.place(b);
  fields.in2_len = uint32_t(b.size());
  fields.result_len = result_bytes(bits) + 16;

  Refusal refusal(h.mem);

  auto submit = [&](const std::string& name, bool refuse) -> Job& {
    pri::Descriptor job_fields = fields;
    job_fields.tag = uint32_t(h.rng.next());
    job_fields.result_addr = one_page_buffer(bench, job_fields.result_len);
    h.mem.poke(job_fields.result_addr, h.rng.bytes(job_fields.result_len));
    refusal.arm(job_fields.result_addr, job_fields.result_len, refuse);
    return sw.submit(0, job_fields, name);
  };

  // Reference run without a limit, every write answered OKAY
  h.reg_write(reg::kWatchdog, 0);
  size_t reads_from = h.mem.read_log().size();
  size_t writes_from = h.mem.write_log().size();
  Job& reference = submit("reference", false);
  TB_CHECK(reference.expected.status == pri::ST_OK, "reference job is not a good job for the model");
  sw.wait_jobs({&reference}, kJobBound);
  TB_CHECK(reference.status == pri::ST_OK, "reference job ended with %s",
           pri::status_name(reference.status));
  Timeline ref = timeline_of(bench, reference, reads_from, writes_from);
  TB_CHECK(ref.descriptor_done && ref.first_operand && ref.record_seen && ref.result.size() == 1,
           "reference job: descriptor read, operand read or record not seen, or %zu result "
           "bursts where one was expected",
           ref.result.size());
  uint64_t first_low = ref.result[0].accept_cycle - ref.first_operand;
  uint64_t record_high = ref.record - ref.descriptor_done + 1;
  std::printf("reference: doorbell to record %llu cycles, worked cycles at the result burst >= "
              "%llu, at the record <= %llu\n",
              (unsigned long long)(reference.record_cycle - reference.doorbell_cycle),
              (unsigned long long)first_low, (unsigned long long)record_high);

  // Every limit from just ahead of the result burst to past the record
  uint32_t first_ok = 0;
  unsigned refused = 0;
  for (uint64_t value = first_low > 2 ? first_low - 2 : 1; value <= record_high + 4; ++value) {
    uint32_t limit = uint32_t(value);
    h.reg_write(reg::kWatchdog, limit);
    reads_from = h.mem.read_log().size();
    writes_from = h.mem.write_log().size();
    Job& job = submit(format("limit_%u", limit), true);
    job.also = {pri::ST_WATCHDOG};
    pri::Expected model = job.expected;
    job.expected.result_written = false;
    uint32_t buffer = job.result_buffer;
    job.result_buffer = 0;
    sw.wait_jobs({&job}, kJobBound);
    Timeline line = timeline_of(bench, job, reads_from, writes_from);
    const pri::Descriptor& f = job.fields;
    Bytes seen = h.mem.peek(f.result_addr, buffer);
    std::printf("limit %u: %s, %zu result bursts\n", limit, pri::status_name(job.status),
                line.result.size());

    TB_CHECK(job.status == pri::ST_OK || job.status == pri::ST_WATCHDOG,
             "limit %u: ended with %s, expected OK or WATCHDOG", limit,
             pri::status_name(job.status));
    TB_CHECK(line.record_seen, "limit %u: no record write seen", limit);
    for (const auto& burst : line.result) {
      TB_CHECK(burst.accept_cycle < line.record, "limit %u: result burst at %llx after the record",
               limit, (unsigned long long)burst.addr);
    }

    // Completed job: the data burst alone, and the model's result
    if (job.status == pri::ST_OK) {
      if (!first_ok) first_ok = limit;
      TB_CHECK(line.result.size() == 1 && !all_zero(line.result[0]) &&
                   line.result[0].resp == kRespOkay,
               "limit %u: ended OK after %zu result bursts", limit, line.result.size());
      for (size_t i = 0; i < seen.size(); ++i) {
        uint8_t want = i < model.result.size() ? model.result[i] : job.canary[i];
        TB_CHECK(seen[i] == want, "limit %u: ended OK, result byte %zu is %02x, expected %02x",
                 limit, i, seen[i], want);
      }
      continue;
    }
    TB_CHECK(!first_ok, "limit %u ended with %s although limit %u ended OK", limit,
             pri::status_name(job.status), first_ok);
    if (line.result.empty()) continue;

    // Failed job after the data burst: one zero burst over the same bytes
    const auto& data = line.result[0];
    TB_CHECK(!all_zero(data) && data.resp == kRespOkay,
             "limit %u: the first result burst at %llx is not the data burst answered OKAY", limit,
             (unsigned long long)data.addr);
    unsigned zeros = 0;
    for (size_t i = 1; i < line.result.size(); ++i) {
      const auto& zero = line.result[i];
      TB_CHECK(zero.addr == data.addr && zero.beats == data.beats && zero.strobe == data.strobe &&
                   all_zero(zero),
               "limit %u: result burst %zu at %llx is not a zero rewrite of the data burst", limit,
               i, (unsigned long long)zero.addr);
      TB_CHECK(zero.resp == kRespSlverr, "limit %u: zero rewrite at %llx was not refused", limit,
               (unsigned long long)zero.addr);
      ++zeros;
    }
    TB_CHECK(zeros == 1,
             "limit %u: ST_WATCHDOG with %u zero rewrites of the burst at %llx, each answered "
             "SLVERR, where one is written and not repeated",
             limit, zeros, (unsigned long long)data.addr);
    for (size_t i = 0; i < seen.size(); ++i) {
      bool covered = i < data.strobe.size() && data.strobe[i];
      TB_CHECK(covered || seen[i] == job.canary[i],
               "limit %u: byte %zu outside the data burst is %02x (was %02x)", limit, i, seen[i],
               job.canary[i]);
    }
    ++refused;
  }
  std::printf("%u limits ended WATCHDOG after a refused zero rewrite, first OK at %u\n", refused,
              first_ok);
  TB_CHECK(refused, "no limit ended with a refused zero rewrite");
  TB_CHECK(first_ok, "no limit up to %llu let the job complete",
           (unsigned long long)(record_high + 4));

  // No limit and no refusal again
  h.reg_write(reg::kWatchdog, 0);
  Job& after = submit("after", false);
  sw.wait_jobs({&after}, kJobBound);
  TB_CHECK(after.status == pri::ST_OK, "job after the sweep ended with %s",
           pri::status_name(after.status));
}

// A P-256 ECDSA_SIGN whose result range refuses every write after the r
// half, so the s half answers SLVERR. The job ends ST_AXI_WRITE, and both
// issued bursts are rewritten with zeros exactly once, each refused and not
// repeated (interface specification, section 8.3).
TOP_TEST(sign_zero_refused, 2000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  script.restart();
  bring_up(bench);
  h.mem.config.latency_min = h.mem.config.latency_max = 5;
  sw.setup_ring(0, 4);
  const uint8_t curve = pri::CURVE_P256;
  CurveKey key = make_curve_key(h.rng, curve);
  load_curve_key(bench, 0, key, 0x01);
  Refusal refusal(h.mem);

  pri::Descriptor fields = sign_fields(bench, curve, 0, h.rng.bytes(32));
  fields.result_addr = one_page_buffer(bench, fields.result_len);
  h.mem.poke(fields.result_addr, h.rng.bytes(fields.result_len));
  refusal.arm(fields.result_addr, fields.result_len, true);
  size_t reads_from = h.mem.read_log().size();
  size_t writes_from = h.mem.write_log().size();
  Job& job = submit_curve(bench, script, 0, fields, "sign");
  job.also = {pri::ST_AXI_WRITE};
  job.expected.result_written = false;
  uint32_t buffer = job.result_buffer;
  job.result_buffer = 0;
  sw.wait_jobs({&job}, 400000);
  Timeline line = timeline_of(bench, job, reads_from, writes_from);
  for (const auto& burst : line.result) {
    std::printf("result burst at %llx, %u beats, resp %u, %s\n", (unsigned long long)burst.addr,
                burst.beats, burst.resp, all_zero(burst) ? "zeros" : "data");
  }

  TB_CHECK(job.status == pri::ST_AXI_WRITE, "ended with %s, expected AXI_WRITE",
           pri::status_name(job.status));
  TB_CHECK(line.record_seen, "no record write seen");
  std::vector<HostMemory::WriteBurst> data;
  std::vector<HostMemory::WriteBurst> zeros;
  for (const auto& burst : line.result) {
    TB_CHECK(burst.accept_cycle < line.record, "result burst at %llx after the record",
             (unsigned long long)burst.addr);
    (all_zero(burst) ? zeros : data).push_back(burst);
  }
  TB_CHECK(data.size() == 2 && data[0].resp == kRespOkay && data[1].resp == kRespSlverr,
           "%zu data bursts, expected r answered OKAY and s answered SLVERR", data.size());
  for (const auto& issued : data) {
    unsigned count = 0;
    for (const auto& zero : zeros) {
      if (zero.addr != issued.addr) continue;
      TB_CHECK(zero.beats == issued.beats && zero.strobe == issued.strobe && zero.resp == kRespSlverr,
               "zero rewrite at %llx differs from its burst or was not refused",
               (unsigned long long)zero.addr);
      ++count;
    }
    TB_CHECK(count == 1,
             "%u zero rewrites of the burst at %llx, each answered SLVERR, where one is written "
             "and not repeated",
             count, (unsigned long long)issued.addr);
  }
  TB_CHECK(zeros.size() == data.size(), "%zu zero bursts for %zu issued bursts", zeros.size(),
           data.size());
  Bytes seen = h.mem.peek(fields.result_addr, buffer);
  for (size_t i = 0; i < seen.size(); ++i) {
    bool covered = false;
    for (const auto& burst : data) {
      uint64_t offset = fields.result_addr + i - burst.addr;
      if (fields.result_addr + i >= burst.addr && offset < burst.strobe.size() &&
          burst.strobe[offset])
        covered = true;
    }
    TB_CHECK(covered || seen[i] == job.canary[i], "byte %zu outside the issued bursts is %02x", i,
             seen[i]);
  }
}

// =============================================================================
// Pool held for a ring that lacks only random words
// =============================================================================

// Rings 0, 1 and 2 at WEIGHT 1. Ring 2 runs one job that takes no words,
// ring 1 is kept full of DH jobs that take one word each and fail their
// compute checks, and ring 0 gets one P-521 ECDSA_SIGN, which takes eleven.
// The source offers one word every 400 cycles.
TOP_TEST(pool_hold, 1000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  const uint64_t spacing = 400;

  // Entropy: none through bring-up, then `initial` words at full rate, then
  // one word every `pace` cycles
  size_t initial = 0;
  uint64_t pace = 0;
  h.ent.enabled = false;
  h.monitors.push_back([&h, &initial, &pace](uint64_t cycle) {
    const auto& words = h.ent.accepted();
    if (words.size() < initial)
      h.ent.enabled = true;
    else if (pace)
      h.ent.enabled = words.empty() || cycle + 1 >= words.back().cycle + pace;
    else
      h.ent.enabled = false;
  });

  bring_up(bench);
  enable_error_irqs(h);
  Bytes p = random_bits(h.rng, 1024, true, true);
  TB_CHECK(h.key_load(1, dh_beats(p, random_below(h.rng, p), 1024)), "the model refused the DH key");
  h.reg_write(reg::kSlotGrant + 4 * 1, 0x02);
  CurveKey wide = make_curve_key(h.rng, pri::CURVE_P521);
  load_curve_key(bench, 2, wide, 0x01);
  sw.setup_ring(0, 2);
  sw.setup_ring(1, 3);
  sw.setup_ring(2, 2);

  // Six words in the pool
  initial = 6;
  h.wait([&] { return h.ent.accepted().size() >= initial; }, 2000, "six entropy words");
  pace = spacing;

  // Ring 1's jobs: g of all ones is not below p
  uint64_t g_addr = sw.place(all_ones(1024));
  unsigned dh_count = 0;
  auto fill_ring1 = [&] {
    bool added = false;
    while (sw.free_entries(1) > 0) {
      pri::Descriptor f = make_descriptor(pri::OP_DH, 1024, uint32_t(h.rng.next()));
      f.slot = 1;
      f.in0_addr = g_addr;
      f.in0_len = 128;
      f.result_len = 128;
      f.result_addr = sw.alloc(128);
      h.mem.poke(f.result_addr, h.rng.bytes(128));
      Job& job = sw.submit(1, f, format("dh_%u", dh_count++), false);
      TB_CHECK(job.expected.status == pri::ST_OPERAND_RANGE, "DH job: the model gives %s",
               pri::status_name(job.expected.status));
      added = true;
    }
    if (added) sw.doorbell(1);
  };
  auto ring1_done = [&] {
    unsigned count = 0;
    for (const auto& job : sw.jobs)
      if (job->ring == 1 && job->done) ++count;
    return count;
  };

  // Ring 2's short job moves the pointer past ring 0
  Bytes n = random_bits(h.rng, 160, true, true);
  Job& other = submit_op(bench, 2, pri::OP_MOD_MUL, 160,
                         {n, random_below(h.rng, n), random_below(h.rng, n)}, "ring2");
  h.wait([&] { return h.reg_read(reg::ring(2, reg::kSqHead)) == 1; }, 20000, "ring 2's job into load");

  // The signature, then ring 1 filled
  h.model.set_random_words({h.rng.next(), h.rng.next(), h.rng.next(), h.rng.next(), h.rng.next(),
                            h.rng.next(), h.rng.next(), h.rng.next(), h.rng.next(), h.rng.next(),
                            h.rng.next()});
  pri::Descriptor sign_desc = sign_fields(bench, pri::CURVE_P521, 2, h.rng.bytes(64));
  Job& sign = sw.submit(0, sign_desc, "p521_sign");
  h.model.clear_random_words();
  size_t pool_at_doorbell = h.ent.accepted().size();
  fill_ring1();
  std::printf("ring 0 rung with %zu words in the pool\n", pool_at_doorbell);

  // Bound on ring 0's start. The reservation is made at the first scheduling
  // decision after ring 0's descriptor has been read, and from then on only
  // jobs of other rings that take no words may start. At that point the
  // pool may have been emptied by ring 1 (the worst case), so the eleven
  // words of a P-521 signature are in the pool within 11 x 400 cycles. The
  // load stage is then held by at most ring 2's job, which has left it by its
  // record, or one DH job, which fails its compute checks within its load
  // and check cycles. 2,000 cycles cover that DH job, the descriptor read and
  // the scheduling. The bound counts from ring 0's doorbell or ring 2's
  // record, whichever is later.
  const uint64_t words_needed = pri::curve_random_words(pri::OP_ECDSA_SIGN, pri::CURVE_P521);
  const uint64_t bound = words_needed * spacing + 2000;
  uint64_t started = 0;
  unsigned ring1_before = 0;
  for (;;) {
    h.step(16);
    sw.poll_all();
    fill_ring1();
    if (h.reg_read(reg::ring(0, reg::kSqHead)) == 1) {
      started = h.cycle();
      ring1_before = ring1_done();
      break;
    }
    TB_CHECK(h.cycle() - sign.doorbell_cycle < 200000, "ring 2's job did not complete");
    if (!other.done) continue;
    uint64_t anchor = std::max(sign.doorbell_cycle, other.record_cycle);
    TB_CHECK(h.cycle() <= anchor + bound,
             "ring 0's P-521 ECDSA_SIGN did not start within %llu cycles (%llu words at one per "
             "%llu cycles, plus 2,000) of cycle %llu, while ring 1 completed %u DH jobs",
             (unsigned long long)bound, (unsigned long long)words_needed,
             (unsigned long long)spacing, (unsigned long long)anchor, ring1_done());
  }
  uint64_t anchor = std::max(sign.doorbell_cycle, other.done ? other.record_cycle : 0);
  std::printf("ring 0's job started %llu cycles after cycle %llu (bound %llu), ring 1 completed %u "
              "jobs before it\n",
              (unsigned long long)(started - anchor), (unsigned long long)anchor,
              (unsigned long long)bound, ring1_before);
  measure("pool_hold_start_cycles", started - anchor);

  // Ring 1 goes on: a DH job enters load, so the signature has moved on to
  // its compute stage
  uint32_t head1 = h.reg_read(reg::ring(1, reg::kSqHead));
  h.wait([&] { return h.reg_read(reg::ring(1, reg::kSqHead)) != head1; }, 2 * spacing + 2000,
         "ring 1's next job into load after ring 0's job started");

  // Abort of ring 0 in compute
  sign.expected =
      pri::Model::predict_cancelled(0, sign.index, sign.desc.data(), pri::ST_ABORTED);
  sw.abort(0);
  wait_stopped(bench, 0);
  sw.wait_jobs({&sign}, 20000);
  TB_CHECK(sign.status == pri::ST_ABORTED, "P-521 signature aborted in compute ended with %s",
           pri::status_name(sign.status));
  TB_CHECK(sign.cycles > 0, "aborted signature carries no compute cycles, so it was not in compute");

  // Three more DH jobs, then the pipeline drains at full entropy rate
  unsigned ring1_after_abort = ring1_done();
  uint64_t since = h.cycle();
  while (ring1_done() < ring1_after_abort + 3) {
    TB_CHECK(h.cycle() - since < 4 * spacing + 2000,
             "ring 1 completed %u jobs in %llu cycles after ring 0's abort",
             ring1_done() - ring1_after_abort, (unsigned long long)(h.cycle() - since));
    h.step(16);
    sw.poll_all();
    fill_ring1();
  }
  pace = 1;
  sw.wait_all(kJobBound);
  TB_CHECK(other.status == pri::ST_OK, "ring 2's job ended with %s", pri::status_name(other.status));
  for (const auto& job : sw.jobs) {
    if (job->ring == 1)
      TB_CHECK(job->status == pri::ST_OPERAND_RANGE, "job %s ended with %s", job->name.c_str(),
               pri::status_name(job->status));
  }
  std::printf("ring 1 completed %u DH jobs\n", ring1_done());
}

// =============================================================================
// Abort and watchdog swept through the compute stage
// =============================================================================

namespace {

struct ChildResult {
  bool passed = false;
  std::string text;  // the body's summary, or the failure
};

// Runs `body` in a child process from the present state, so that every stop
// of a sweep starts from the same cycle of one job without running its load
// again. The child leaves by _exit, which writes no coverage data.
ChildResult run_in_child(Harness& h, const std::function<std::string()>& body) {
  std::string bytes;
  bool ended = run_child_bytes(
      [&]() -> std::string {
        size_t deferred = h.deferred().size();
        std::string out;
        try {
          out = "+" + body();
          if (h.deferred().size() > deferred) out = "-" + h.deferred()[deferred];
        } catch (const std::exception& error) {
          out = std::string("-") + error.what();
        }
        return out;
      },
      bytes);
  ChildResult result;
  if (!ended || bytes.empty()) {
    result.text = "child process ended without a result";
    return result;
  }
  result.passed = bytes[0] == '+';
  result.text = bytes.substr(1);
  return result;
}

struct StopCounts {
  unsigned aborted = 0;
  unsigned watchdog = 0;
  unsigned late = 0;
  unsigned runs = 0;
};

struct StopPlan {
  std::vector<unsigned> sizes;
  unsigned follow_every = 1;  // stopped jobs followed by a good job, one in this many
  unsigned limit_step = 2;    // worked cycles between watchdog limits
};

void sweep_compute_stops(Bench& bench, unsigned bits, const StopPlan& plan, StopCounts& counts) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  Bytes n = random_bits(h.rng, bits, true, true);
  Bytes a = random_below(h.rng, n);
  Bytes b = random_below(h.rng, n);
  pri::Descriptor fields = make_descriptor(pri::OP_MOD_MUL, uint16_t(bits), 0);
  fields.in0_addr = sw.place(n);
  fields.in0_len = uint32_t(n.size());
  fields.in1_addr = sw.place(a);
  fields.in1_len = uint32_t(a.size());
  fields.in2_addr = sw.place(b);
  fields.in2_len = uint32_t(b.size());
  fields.result_len = result_bytes(uint16_t(bits)) + 16;
  auto submit = [&](const std::string& name) -> Job& {
    pri::Descriptor job_fields = fields;
    job_fields.tag = uint32_t(h.rng.next());
    job_fields.result_addr = sw.alloc(job_fields.result_len);
    h.mem.poke(job_fields.result_addr, h.rng.bytes(job_fields.result_len));
    return sw.submit(0, job_fields, name);
  };
  auto good_job = [&](const std::string& name) {
    Job& job = submit(name);
    TB_CHECK(job.expected.status == pri::ST_OK, "%s is not a good job for the model", name.c_str());
    sw.wait_jobs({&job}, kJobBound);
    TB_CHECK(job.status == pri::ST_OK, "job %s ended with %s", name.c_str(),
             pri::status_name(job.status));
  };

  // Reference run without a stop
  size_t reads_from = h.mem.read_log().size();
  size_t writes_from = h.mem.write_log().size();
  Job& reference = submit(format("mul%u_reference", bits));
  sw.wait_jobs({&reference}, kJobBound);
  TB_CHECK(reference.status == pri::ST_OK, "reference MOD_MUL-%u ended with %s", bits,
           pri::status_name(reference.status));
  Timeline ref = timeline_of(bench, reference, reads_from, writes_from);
  TB_CHECK(ref.last_operand && !ref.result.empty(), "MOD_MUL-%u: operand reads or result not seen",
           bits);
  uint64_t span = ref.result[0].accept_cycle - ref.last_operand;
  std::printf("MOD_MUL-%u: %llu cycles from the last operand beat to the result burst\n", bits,
              (unsigned long long)span);

  // Abort, forked from one job at every other cycle from its last operand
  // beat to past its first result burst. The abort write is raised in the
  // cycle after the fork.
  reads_from = h.mem.read_log().size();
  Job& swept = submit(format("mul%u_swept", bits));
  uint64_t beats_needed = 0;
  for (auto range : {std::make_pair(fields.in0_addr, fields.in0_len),
                     std::make_pair(fields.in1_addr, fields.in1_len),
                     std::make_pair(fields.in2_addr, fields.in2_len)})
    beats_needed += ((range.first + range.second + 15) >> 4) - (range.first >> 4);
  auto operands_in = [&] {
    uint64_t beats = 0;
    const auto& reads = h.mem.read_log();
    for (size_t i = reads_from; i < reads.size(); ++i) {
      uint64_t addr = reads[i].ar.addr;
      bool operand = (addr >= (fields.in0_addr & ~15ULL) && addr < fields.in0_addr + fields.in0_len) ||
                     (addr >= (fields.in1_addr & ~15ULL) && addr < fields.in1_addr + fields.in1_len) ||
                     (addr >= (fields.in2_addr & ~15ULL) && addr < fields.in2_addr + fields.in2_len);
      if (operand && reads[i].last_cycle) beats += reads[i].ar.len + 1u;
    }
    return beats >= beats_needed;
  };
  h.wait(operands_in, 20000, "operand reads of the swept job");
  unsigned stop = 0;
  for (uint64_t offset = 0; offset <= span + 2; offset += 2, ++stop) {
    bool follow = stop % plan.follow_every == 0;
    ChildResult result = run_in_child(h, [&]() -> std::string {
      size_t handle = h.axil.write(reg::ring(0, reg::kCtrl), reg::kCtrlEnable | reg::kCtrlAbort);
      swept.may_abort = true;
      sw.wait_jobs({&swept}, 20000);
      h.wait([&] { return h.axil.op(handle).done; }, 2000, "abort write");
      TB_CHECK(swept.status == pri::ST_ABORTED || swept.status == pri::ST_OK,
               "ended with %s", pri::status_name(swept.status));
      wait_stopped(bench, 0);
      sw.enable(0);
      if (follow) good_job("after_abort");
      return pri::status_name(swept.status);
    });
    TB_CHECK(result.passed, "MOD_MUL-%u aborted %llu cycles after its last operand beat: %s", bits,
             (unsigned long long)offset, result.text.c_str());
    ++(result.text == "ABORTED" ? counts.aborted : counts.late);
    ++counts.runs;
    h.step(2);
  }
  sw.wait_jobs({&swept}, kJobBound);
  TB_CHECK(swept.status == pri::ST_OK, "swept job ended with %s", pri::status_name(swept.status));

  // Watchdog limits over the same span in worked cycles, the odd ones
  uint64_t low = ref.last_operand - ref.descriptor_done + 1;
  uint64_t high = ref.result[0].accept_cycle - ref.first_operand + 3;
  for (uint64_t limit = low | 1; limit <= high; limit += plan.limit_step) {
    h.reg_write(reg::kWatchdog, uint32_t(limit));
    reads_from = h.mem.read_log().size();
    writes_from = h.mem.write_log().size();
    Job& job = submit(format("mul%u_limit_%llu", bits, (unsigned long long)limit));
    job.also = {pri::ST_WATCHDOG};
    sw.wait_jobs({&job}, kJobBound);
    h.reg_write(reg::kWatchdog, 0);
    Timeline line = timeline_of(bench, job, reads_from, writes_from);
    check_store_run(bench, job, line, uint32_t(limit), false, false);
    ++(job.status == pri::ST_WATCHDOG ? counts.watchdog : counts.late);
    ++counts.runs;
  }
  good_job(format("mul%u_after_limits", bits));
}

void run_compute_stops(Bench& bench, const StopPlan& plan) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  h.mem.config.latency_min = 3;
  h.mem.config.latency_max = 5;
  sw.setup_ring(0, 4);
  StopCounts counts;
  for (unsigned bits : plan.sizes) {
    StopCounts before = counts;
    sweep_compute_stops(bench, bits, plan, counts);
    std::printf("MOD_MUL-%u: %u stops, %u ABORTED, %u WATCHDOG, %u too late\n", bits,
                counts.runs - before.runs, counts.aborted - before.aborted,
                counts.watchdog - before.watchdog, counts.late - before.late);
  }
  TB_CHECK(counts.aborted > 0 && counts.watchdog > 0,
           "no stop fell in the compute stage (%u ABORTED, %u WATCHDOG)", counts.aborted,
           counts.watchdog);
}

}  // namespace

TOP_TEST(compute_stop, 1000000) {
  StopPlan plan;
  plan.sizes = {160};
  plan.follow_every = 16;
  plan.limit_step = 32;
  run_compute_stops(bench, plan);
}

TOP_TEST(compute_stop_long, 40000000) {
  StopPlan plan;
  for (unsigned bits = 160; bits <= 400; bits += 30) plan.sizes.push_back(bits);
  plan.follow_every = 4;
  plan.limit_step = 4;
  run_compute_stops(bench, plan);
}

// =============================================================================
// Rejected key loads back to back
// =============================================================================

TOP_TEST(key_reject_run, 200000) {
  Harness& h = bench.h;
  bring_up(bench);
  h.key.gap = 0.0;
  h.reg_write(reg::kIrqEnable, reg::kIrqKeyLoadError);
  std::vector<uint64_t> beat_cycles;
  uint64_t beats_seen = 0;
  h.monitors.push_back([&h, &beat_cycles, &beats_seen](uint64_t cycle) {
    if (h.key.accepted_beats() != beats_seen) {
      beats_seen = h.key.accepted_beats();
      beat_cycles.push_back(cycle);
    }
  });
  auto p256 = [&] {
    std::vector<uint64_t> beats{key_header(pri::KEY_ECC, 0, pri::CURVE_P256, 4)};
    for (unsigned i = 0; i < 4; ++i) beats.push_back(h.rng.next());
    return beats;
  };
  const std::vector<uint64_t> bare{key_header(pri::KEY_ECC, 0, pri::CURVE_P256, 4)};

  // Loads queued together go out on consecutive cycles while key_ready_o
  // stays high, which the cases of back-to-back loads need
  auto queue = [&](const std::vector<std::pair<unsigned, std::vector<uint64_t>>>& loads,
                   const char* what, bool back_to_back) {
    std::printf("%s from cycle %llu\n", what, (unsigned long long)h.cycle());
    size_t first = beat_cycles.size();
    size_t beats = 0;
    for (const auto& load : loads) {
      h.key.load(load.first, load.second);
      beats += load.second.size();
    }
    h.wait([&] { return h.key.idle(); }, 2000, what);
    h.step(8);
    TB_CHECK(beat_cycles.size() == first + beats, "%s: %zu beats accepted, %zu sent", what,
             beat_cycles.size() - first, beats);
    for (size_t i = first + 1; back_to_back && i < beat_cycles.size(); ++i)
      TB_CHECK(beat_cycles[i] == beat_cycles[i - 1] + 1,
               "%s: key_ready_o fell between beats, so the loads were not back to back", what);
    unsigned rejected = 0;
    for (const auto& load : loads)
      if (!h.model.key_load(load.first, load.second)) ++rejected;
    return rejected;
  };
  auto expect = [&](unsigned rejected, const char* what) {
    uint32_t count = h.reg_read(reg::kKeyStatus);
    TB_CHECK(count == rejected, "%s: KEY_STATUS %u, expected %u", what, count, rejected);
    uint32_t irq = h.reg_read(reg::kIrqStatus);
    TB_CHECK(bool(irq & reg::kIrqKeyLoadError) == (rejected > 0),
             "%s: IRQ_STATUS %03x with %u rejected loads", what, irq, rejected);
    TB_CHECK(h.irq_error() == (rejected > 0), "%s: irq_error_o %d", what, h.irq_error());
    uint32_t slots = h.reg_read(reg::kSlotStatus);
    TB_CHECK(slots == h.model.slot_status(), "%s: SLOT_STATUS %04x, expected %04x", what, slots,
             h.model.slot_status());
    h.reg_write(reg::kKeyStatus, 0);
    h.reg_write(reg::kIrqStatus, reg::kIrqKeyLoadError);
  };
  auto preload = [&](std::initializer_list<unsigned> slots) {
    for (unsigned slot : slots) TB_CHECK(h.key_load(slot, p256()), "the model refused a P-256 key");
    TB_CHECK(h.reg_read(reg::kSlotStatus) == h.model.slot_status(), "SLOT_STATUS after the preload");
  };

  // Two header beats with key_last_i and no data beat
  preload({3, 5});
  unsigned rejected = queue({{3, bare}, {5, bare}}, "two bare headers", true);
  TB_CHECK(rejected == 2 && !h.model.slot_loaded(3) && !h.model.slot_loaded(5),
           "the model accepts a bare header");
  expect(rejected, "two bare headers");

  // Three in a row
  preload({3, 5, 7});
  rejected = queue({{3, bare}, {5, bare}, {7, bare}}, "three bare headers", true);
  TB_CHECK(rejected == 3, "the model accepts a bare header");
  expect(rejected, "three bare headers");

  // An accepted load, then a rejected one in the next cycle
  preload({5});
  rejected = queue({{3, p256()}, {5, bare}}, "accepted then rejected", true);
  TB_CHECK(rejected == 1 && h.model.slot_loaded(3) && !h.model.slot_loaded(5),
           "the model's view of the accepted and rejected pair");
  expect(rejected, "accepted then rejected");

  // A good load afterwards
  rejected = queue({{5, p256()}}, "good load after the rejections", false);
  TB_CHECK(rejected == 0, "the model refused a P-256 key");
  expect(0, "good load after the rejections");
}

}  // namespace tb
