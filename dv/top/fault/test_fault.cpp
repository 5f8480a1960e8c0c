// =============================================================================
// test_fault.cpp : single-bit faults in the array and operand memory
// =============================================================================

#include <algorithm>
#include <cstdlib>
#include <cstring>
#include <map>

#include "bench.h"
#include "fault_targets.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace tb {
namespace {

constexpr uint64_t kJobBound = 3000000;

struct Flip {
  Group group = GROUP_ARRAY;
  std::string where;
};

// =============================================================================
// Runs
// =============================================================================

struct Score {
  unsigned runs = 0;
  unsigned detected = 0;
  unsigned harmless = 0;
  unsigned missed = 0;
  std::map<std::string, unsigned> codes;
};

// One private-key job of `opcode` on a fresh block, with an optional flip
// at `offset` cycles after its doorbell
struct Runner {
  Bench& bench;
  uint8_t opcode;
  std::vector<uint64_t> beats;
  Bytes input;
  unsigned bits;
  uint32_t watchdog = 0;

  Job& run(const std::function<void()>& at_offset, uint64_t offset) {
    Harness& h = bench.h;
    Software& sw = bench.sw;
    bring_up(bench);
    sw.forget();
    sw.setup_ring(0, 2);
    TB_CHECK(h.key_load(0, beats), "fault run key refused");
    h.reg_write(reg::kSlotGrant, 0x01);
    h.reg_write(reg::kWatchdog, watchdog);
    Job& job = submit_op(bench, 0, opcode, uint16_t(bits), {input}, "fault_job",
                         JobOptions().key_slot(0));
    job.scored = bool(at_offset);
    if (at_offset) {
      while (h.cycle() < job.doorbell_cycle + offset && !job.done) {
        h.step(8);
        sw.poll_all();
      }
      if (!job.done) at_offset();
    }
    sw.wait_jobs({&job}, kJobBound);
    return job;
  }
};

// Runs +fault_first=N to N + +fault_runs=M - 1 of the test. Every run draws
// from its own seed, so shards of one test run side by side and together
// give the runs of the whole test.
std::pair<unsigned, unsigned> run_range(Harness& h, unsigned flips) {
  auto value = [&](const char* name, unsigned fallback) {
    std::string arg = h.context()->commandArgsPlusMatch(name);
    size_t equals = arg.find('=');
    return equals == std::string::npos ? fallback
                                       : unsigned(std::strtoul(arg.c_str() + equals + 1, nullptr, 0));
  };
  unsigned first = std::min(value("fault_first=", 0), flips);
  unsigned count = value("fault_runs=", flips);
  return {first, first + std::min(count, flips - first)};
}

void run_faults(Bench& bench, uint8_t opcode, unsigned flips, bool must_not_miss) {
  Harness& h = bench.h;
  const unsigned bits = 1024;
  Runner runner{bench, opcode, {}, {}, bits};
  Bytes key_p;
  if (opcode == pri::OP_RSA_CRT) {
    RsaKey key = seeded_rsa_key(h.rng, bits);
    runner.beats = rsa_crt_beats(key, bits);
    runner.input = random_below(h.rng, key.n);
  } else {
    Bytes p = seeded_prime(h.rng, bits);
    runner.beats = dh_beats(p, random_below(h.rng, p), bits);
    runner.input = random_below(h.rng, p);
  }
  const char* op = opcode == pri::OP_RSA_CRT ? "RSA_CRT" : "DH";

  // Fault-free reference: result, compute cycles, and the first result write
  Job& reference = runner.run(nullptr, 0);
  TB_CHECK(reference.status == pri::ST_OK, "fault-free %s-1024 ended with %s", op,
           pri::status_name(reference.status));
  Bytes expected = h.mem.peek(reference.fields.result_addr, result_bytes(bits));
  uint64_t first_write = 0;
  for (const auto& burst : h.mem.write_log()) {
    if (burst.addr >= reference.fields.result_addr && burst.accept_cycle > reference.doorbell_cycle) {
      first_write = burst.accept_cycle - reference.doorbell_cycle;
      break;
    }
  }
  TB_CHECK(first_write > reference.cycles, "no result write after the compute stage");
  uint64_t compute_start = first_write - reference.cycles;
  runner.watchdog = uint32_t(3 * (reference.record_cycle - reference.doorbell_cycle));
  std::printf("%s-1024 reference: %u compute cycles from about +%llu\n", op, reference.cycles,
              (unsigned long long)compute_start);

  Targets targets = find_targets(h);
  std::printf("targets: %zu array registers, %zu storage arrays, %zu data-path registers\n",
              targets.array.size(), targets.memory.size(), targets.datapath.size());

  Score score;
  auto [first, last] = run_range(h, flips);
  for (unsigned run = first; run < last; ++run) {
    Rng draws(bench.seed * 0x9e3779b97f4a7c15ULL + run + 1);
    uint64_t low = compute_start + reference.cycles / 20;
    uint64_t high = compute_start + reference.cycles * 17 / 20;
    uint64_t offset = draws.range(low, high);
    unsigned draw = unsigned(draws.range(0, 19));
    Group group = draw < 10 ? GROUP_ARRAY : draw < 17 ? GROUP_WINDOW : GROUP_DATAPATH;
    Flip flip;
    bool flipped = false;
    Job& job = runner.run(
        [&] {
          flip.group = group;
          flip.where = flip_bit(draws, targets, group);
          flipped = true;
        },
        offset);
    TB_CHECK(flipped, "run %u: the job ended before its flip at +%llu", run,
             (unsigned long long)offset);
    Bytes seen = h.mem.peek(job.fields.result_addr, result_bytes(bits));
    std::string outcome;
    if (job.status != pri::ST_OK) {
      ++score.detected;
      ++score.codes[pri::status_name(job.status)];
      outcome = format("detected (%s)", pri::status_name(job.status));
    } else if (seen == expected) {
      ++score.harmless;
      outcome = "harmless";
    } else {
      ++score.missed;
      outcome = "MISSED, wrong result released";
      std::printf("MISS %s run %u: %s %s at +%llu: result %s, expected %s\n", op, run,
                  kGroupNames[group], flip.where.c_str(), (unsigned long long)offset,
                  hex(seen).c_str(), hex(expected).c_str());
    }
    ++score.runs;
    std::printf("flip %u: %s %s at +%llu: %s\n", run, kGroupNames[group], flip.where.c_str(),
                (unsigned long long)offset, outcome.c_str());
  }

  std::string codes;
  for (const auto& [name, count] : score.codes) codes += format(" %s %u", name.c_str(), count);
  std::printf("%s-1024 faults: %u runs, %u detected, %u harmless, %u missed; codes:%s\n", op,
              score.runs, score.detected, score.harmless, score.missed, codes.c_str());
  std::string label = opcode == pri::OP_RSA_CRT ? "crt" : "dh";
  measure("fault_" + label + "_runs", score.runs);
  measure("fault_" + label + "_detected", score.detected);
  measure("fault_" + label + "_harmless", score.harmless);
  measure("fault_" + label + "_missed", score.missed);
  if (must_not_miss) {
    TB_CHECK(score.missed == 0, "%u of %u faulted %s jobs released a wrong result", score.missed,
             score.runs, op);
  }
}

}  // namespace

// Fault injection in the CI share: two RSA-1024 CRT flips
TOP_TEST(fault_smoke, 40000000) { run_faults(bench, pri::OP_RSA_CRT, 2, true); }

// 300 RSA-1024 CRT signatures, each with one flipped bit
TOP_TEST(fault_crt_300, 2000000000) { run_faults(bench, pri::OP_RSA_CRT, 300, true); }

// 60 DH-1024 jobs, each with one flipped bit; misses are printed and counted
TOP_TEST(fault_dh, 400000000) { run_faults(bench, pri::OP_DH, 60, false); }

}  // namespace tb
