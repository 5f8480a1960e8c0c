// =============================================================================
// test_width_edge.cpp : exponent window width by length and stage
// =============================================================================

#include <algorithm>

#include "bench.h"
#include "width_rule.h"

namespace tb {
namespace {

constexpr uint64_t kJobBound = 3000000;

void set_width(Harness& h, uint32_t width) {
  h.reg_write(reg::kWidth, width);
  uint32_t seen = h.reg_read(reg::kWidth);
  TB_CHECK(seen == width, "WIDTH reads %u after writing %u", seen, width);
}

Job& submit_good(Bench& bench, unsigned ring, uint8_t opcode, uint16_t bits,
                 const std::vector<Bytes>& inputs, const std::string& name,
                 const JobOptions& options = {}) {
  Job& job = submit_op(bench, ring, opcode, bits, inputs, name, options);
  TB_CHECK(job.expected.status == pri::ST_OK, "job %s is not a good job for the model (%s: %s)",
           job.name.c_str(), pri::status_name(job.expected.status), job.expected.note.c_str());
  return job;
}

// WIDTH is written with the engine idle, then the job runs alone
Job& run_alone(Bench& bench, unsigned ring, uint32_t width, uint8_t opcode, uint16_t bits,
               const std::vector<Bytes>& inputs, const std::string& name,
               const JobOptions& options = {}) {
  set_width(bench.h, width);
  Job& job = submit_good(bench, ring, opcode, bits, inputs, name, options);
  bench.sw.wait_jobs({&job}, kJobBound);
  TB_CHECK(job.status == pri::ST_OK, "job %s ended with %s", job.name.c_str(),
           pri::status_name(job.status));
  return job;
}

// Last R beat of the reads that cover every input beat of a job, 0 while
// any beat has not been returned
uint64_t inputs_read(const Harness& h, const Job& job) {
  const pri::Descriptor& f = job.fields;
  const std::pair<uint64_t, uint32_t> inputs[] = {
      {f.in0_addr, f.in0_len}, {f.in1_addr, f.in1_len}, {f.in2_addr, f.in2_len}};
  uint64_t last = 0;
  for (const auto& [addr, length] : inputs) {
    for (uint64_t beat = addr & ~uint64_t(15); beat < addr + length; beat += 16) {
      bool returned = false;
      for (const auto& burst : h.mem.read_log()) {
        uint64_t low = burst.ar.addr;
        uint64_t high = low + 16ULL * (burst.ar.len + 1u);
        if (beat < low || beat >= high || burst.last_cycle == 0) continue;
        returned = true;
        last = std::max(last, burst.last_cycle);
      }
      if (!returned) return 0;
    }
  }
  return last;
}

}  // namespace

// Runs of one job at several WIDTH values must take equal compute cycles
// where the rule gives one width and different cycles where it gives two.
// Each run is held against the first run of its width, and the first runs
// of the widths against each other.
void compare_runs(Harness& h, const std::string& group, const std::vector<WidthRun>& runs) {
  std::vector<const WidthRun*> firsts;
  for (const WidthRun& run : runs) {
    auto first = std::find_if(firsts.begin(), firsts.end(),
                              [&](const WidthRun* seen) { return seen->width == run.width; });
    if (first == firsts.end()) {
      for (const WidthRun* other : firsts) {
        if (other->cycles == run.cycles) {
          h.defer_failure(group + ": " + other->label + " / " + run.label,
                          format("%s: %s (w = %u) and %s (w = %u) both took %u compute cycles, "
                                 "different counts expected",
                                 group.c_str(), other->label.c_str(), other->width,
                                 run.label.c_str(), run.width, run.cycles));
        }
      }
      firsts.push_back(&run);
    } else if ((*first)->cycles != run.cycles) {
      h.defer_failure(group + ": " + (*first)->label + " / " + run.label,
                      format("%s: %s took %u compute cycles and %s %u, equal counts expected "
                             "(w = %u for both)",
                             group.c_str(), (*first)->label.c_str(), (*first)->cycles,
                             run.label.c_str(), run.cycles, run.width));
    }
  }
}

// =============================================================================
// Exponent length by value
// =============================================================================

TOP_TEST(width_leading_zeros, 3000000) {
  Harness& h = bench.h;
  bring_up(bench);
  h.mem.config.latency_min = h.mem.config.latency_max = 20;
  bench.sw.setup_ring(0, 5);
  Bytes n = random_bits(h.rng, 1024, true, true);
  Bytes m = random_below(h.rng, n);

  // 65537 as 3, 8 and 128 bytes at every WIDTH from 2 to 6
  Bytes e = from_u64(65537);
  std::vector<WidthRun> runs;
  for (size_t length : {size_t(3), size_t(8), size_t(128)}) {
    Bytes encoded = with_leading_zeros(e, length - e.size());
    for (uint32_t width = 2; width <= 6; ++width) {
      Job& job = run_alone(bench, 0, width, pri::OP_RSA_PUB, 1024, {n, m, encoded},
                           format("e65537_%zu_bytes_width%u", length, width));
      unsigned expected = window_width(width, 1024, bit_length(encoded));
      std::printf("RSA_PUB-1024 e = 65537 in %3zu bytes, WIDTH %u: w = %u, %u compute cycles\n",
                  length, width, expected, job.cycles);
      runs.push_back({format("%zu-byte e at WIDTH %u", length, width), expected, job.cycles});
    }
  }
  compare_runs(h, "RSA_PUB-1024 e = 65537", runs);

  // A count by bytes would give 65537 the width of a 24-bit exponent. The
  // sparse 24-bit exponent 2^23 + 1 shows that its width 3 costs more cycles
  // at this size than width 2, so the equal counts above can fail.
  Bytes sparse = from_u64((1u << 23) + 1);
  std::vector<WidthRun> sparse_runs;
  for (uint32_t width : {2u, 3u, 6u}) {
    Job& job = run_alone(bench, 0, width, pri::OP_RSA_PUB, 1024, {n, m, sparse},
                         format("e24_width%u", width));
    unsigned expected = window_width(width, 1024, bit_length(sparse));
    std::printf("RSA_PUB-1024 e = 2^23 + 1, WIDTH %u: w = %u, %u compute cycles\n", width,
                expected, job.cycles);
    sparse_runs.push_back({format("WIDTH %u", width), expected, job.cycles});
  }
  compare_runs(h, "RSA_PUB-1024 e = 2^23 + 1", sparse_runs);
  TB_CHECK(sparse_runs[1].cycles > sparse_runs[0].cycles,
           "RSA_PUB-1024 e = 2^23 + 1 took %u compute cycles at WIDTH 3 and %u at WIDTH 2, "
           "more at WIDTH 3 expected",
           sparse_runs[1].cycles, sparse_runs[0].cycles);
  set_width(h, 6);
}

// =============================================================================
// MOD_INV length at the row edge
// =============================================================================

// b is the length of N - 2 for MOD_INV. N = 2^239 + 1 makes N - 2 one bit
// shorter than N, so the width is 4 where a width taken from size_bits would
// be 5. N need not be prime: the job returns a^(N-2) mod N, checked by
// BN_mod_exp.
TOP_TEST(width_mod_inv_edge, 3000000) {
  Harness& h = bench.h;
  bring_up(bench);
  h.mem.config.latency_min = h.mem.config.latency_max = 20;
  bench.sw.setup_ring(1, 5);

  struct Case {
    std::string name;
    Bytes n;
    uint16_t bits;
    std::vector<uint32_t> widths;
  };
  std::vector<Case> cases;

  Bytes edge(30, 0);
  edge.front() = 0x80;
  edge.back() = 0x01;
  cases.push_back({"inv240_edge", edge, 240, {6, 5, 4, 3}});

  // Primes whose N - 2 costs different products at the widths compared
  Bytes prime240;
  do prime240 = seeded_prime(h.rng, 240);
  while (!widths_apart(minus_one(minus_one(prime240)), {4, 5}));
  cases.push_back({"inv240_prime", prime240, 240, {6, 5, 4}});
  Bytes prime200;
  do prime200 = seeded_prime(h.rng, 200);
  while (!widths_apart(minus_one(minus_one(prime200)), {3, 4}));
  cases.push_back({"inv200_prime", prime200, 200, {6, 5, 4, 3}});

  for (const Case& c : cases) {
    Bytes a = random_below(h.rng, c.n);
    if (bit_length(a) == 0) a = from_u64(2);
    Bytes n = c.n;
    std::vector<WidthRun> runs;
    for (uint32_t width : c.widths) {
      set_width(h, width);
      Job& job = submit_good(bench, 1, pri::OP_MOD_INV, c.bits, {n, a},
                             format("%s_width%u", c.name.c_str(), width));
      job.check = [&h, n, a](const Job& done) {
        unsigned bytes = result_bytes(done.fields.size_bits);
        Bytes seen = h.mem.peek(done.fields.result_addr, bytes);
        Bytes want = openssl_mod_exp(a, minus_one(minus_one(n)), n, bytes);
        TB_CHECK(seen == want, "job %s: result %s, BN_mod_exp gives %s", done.name.c_str(),
                 hex(seen).c_str(), hex(want).c_str());
      };
      bench.sw.wait_jobs({&job}, kJobBound);
      TB_CHECK(job.status == pri::ST_OK, "job %s ended with %s", job.name.c_str(),
               pri::status_name(job.status));
      unsigned expected = window_width(width, c.bits, bit_length(minus_one(minus_one(n))));
      std::printf("MOD_INV-%u %s (N - 2 of %u bits), WIDTH %u: w = %u, %u compute cycles\n",
                  c.bits, c.name.c_str(), bit_length(minus_one(minus_one(n))), width, expected,
                  job.cycles);
      runs.push_back({format("WIDTH %u", width), expected, job.cycles});
    }
    compare_runs(h, "MOD_INV " + c.name, runs);
  }
  set_width(h, 6);
}

// =============================================================================
// WIDTH written between the load and compute stages
// =============================================================================

// Job B loads at WIDTH 6 while job A computes in the other window, and
// WIDTH 2 is written while B waits for the compute stage. B must keep the
// width it took in its load stage.
TOP_TEST(width_stage_race, 4000000) {
  Harness& h = bench.h;
  bring_up(bench);
  h.mem.config.latency_min = h.mem.config.latency_max = 20;
  bench.sw.setup_ring(2, 4);

  Bytes n = random_bits(h.rng, 1024, true, true);
  Bytes a = random_below(h.rng, n);
  Bytes e = random_bits(h.rng, 672, true, false);
  const std::vector<Bytes> inputs_b = {n, a, e};
  TB_CHECK(window_width(6, 1024, bit_length(e)) == 6 && window_width(2, 1024, bit_length(e)) == 2,
           "B's exponent of %u bits does not reach widths 2 and 6", bit_length(e));

  // B alone at both widths
  Job& alone6 = run_alone(bench, 2, 6, pri::OP_MOD_EXP, 1024, inputs_b, "b_alone_width6",
                          JobOptions().exp_check());
  Job& alone2 = run_alone(bench, 2, 2, pri::OP_MOD_EXP, 1024, inputs_b, "b_alone_width2",
                          JobOptions().exp_check());
  std::printf("B alone: %u compute cycles at WIDTH 6, %u at WIDTH 2\n", alone6.cycles,
              alone2.cycles);
  TB_CHECK(alone6.cycles != alone2.cycles,
           "B took %u compute cycles at both WIDTH 6 and WIDTH 2, the race cannot be judged",
           alone6.cycles);
  set_width(h, 6);

  // A then B with one doorbell
  Bytes n_a = random_bits(h.rng, 1024, true, true);
  Job& job_a = submit_good(bench, 2, pri::OP_MOD_EXP, 1024,
                           {n_a, random_below(h.rng, n_a), random_bits(h.rng, 64, true, false)},
                           "a", JobOptions().deferred().exp_check());
  Job& job_b = submit_good(bench, 2, pri::OP_MOD_EXP, 1024, inputs_b, "b_race",
                           JobOptions().exp_check());

  // WIDTH 2 in the cycle after B's last input beat. The job takes WIDTH two
  // cycles after it enters its load stage, so the write comes after that,
  // and as early as possible, so that a sample at the end of the load stage
  // would also see it.
  uint64_t b_loaded = 0;
  h.wait([&] { return (b_loaded = inputs_read(h, job_b)) != 0; }, 200000, "B's input reads");
  TB_CHECK(!h.mem.written(job_a.fields.result_addr, job_a.fields.result_addr + 128),
           "A wrote its result before B's inputs were read");
  uint64_t a_loaded = inputs_read(h, job_a);
  TB_CHECK(a_loaded != 0 && a_loaded < b_loaded, "A's inputs read at cycle %llu, B's at %llu",
           (unsigned long long)a_loaded, (unsigned long long)b_loaded);
  size_t handle = h.axil.write(reg::kWidth, 2);
  h.wait([&] { return h.axil.op(handle).done; }, 2000, "WIDTH write");
  const AxilDriver::Op& write = h.axil.op(handle);
  TB_CHECK(write.resp == kRespOkay, "WIDTH write answered %u", write.resp);
  h.mirror_write(reg::kWidth, 2);
  uint32_t width_after = h.reg_read(reg::kWidth);
  TB_CHECK(width_after == 2, "WIDTH reads %u after writing 2", width_after);
  bench.sw.wait_jobs({&job_a, &job_b}, kJobBound);

  // The write takes effect when its response rises, which is after both its
  // address and data handshakes. A enters compute no earlier than its last
  // input beat, so B, which waits for A to leave the compute stage, enters
  // it no earlier than that beat plus A's compute cycles.
  uint64_t write_first = std::min(write.aw_cycle, write.w_cycle);
  uint64_t b_compute_earliest = a_loaded + job_a.cycles;
  std::printf("B's inputs read by cycle %llu, WIDTH write handshakes at %llu and %llu, response "
              "at %llu\n",
              (unsigned long long)b_loaded, (unsigned long long)write.aw_cycle,
              (unsigned long long)write.w_cycle, (unsigned long long)write.end_cycle);
  std::printf("A's inputs read by cycle %llu, A computes %u cycles, so B enters compute at cycle "
              "%llu or later\n",
              (unsigned long long)a_loaded, job_a.cycles, (unsigned long long)b_compute_earliest);
  std::printf("B in the race: %u compute cycles (alone: %u at WIDTH 6, %u at WIDTH 2)\n",
              job_b.cycles, alone6.cycles, alone2.cycles);
  TB_CHECK(write_first > b_loaded, "WIDTH write handshake at cycle %llu, not after B's load",
           (unsigned long long)write_first);
  TB_CHECK(write.end_cycle < b_compute_earliest,
           "WIDTH write response at cycle %llu, not before B's compute stage (cycle %llu)",
           (unsigned long long)write.end_cycle, (unsigned long long)b_compute_earliest);
  TB_CHECK(job_a.record_cycle < job_b.record_cycle, "B's record came before A's");
  if (job_b.cycles != alone6.cycles) {
    h.defer_failure("race width", format("B took %u compute cycles after WIDTH 2 was written "
                                         "while it waited for compute, %u expected as alone at "
                                         "WIDTH 6 (%u at WIDTH 2)",
                                         job_b.cycles, alone6.cycles, alone2.cycles));
  }
  set_width(h, 6);
}

}  // namespace tb
