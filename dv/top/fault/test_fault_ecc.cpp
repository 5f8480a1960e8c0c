// =============================================================================
// test_fault_ecc.cpp : single-bit faults during P-256 signatures
// =============================================================================

#include <map>

#include "curve_openssl.h"
#include "ecc_bench.h"
#include "fault_targets.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace tb {
namespace {

constexpr uint64_t kJobBound = 3000000;
constexpr uint64_t kWord = 0x5d3a9c61e2b7408full;

// =============================================================================
// Runs
// =============================================================================

// Every random word is one constant, so every run signs with the same nonce
// and the fault-free signature is the reference
struct Runner {
  Bench& bench;
  CurveKey key;
  Octets digest;
  uint32_t watchdog = 0;

  Job& run(const std::function<void()>& at_offset, uint64_t offset) {
    Harness& h = bench.h;
    Software& sw = bench.sw;
    h.ent.constant = kWord;
    bring_up(bench);
    sw.forget();
    sw.setup_ring(0, 2);
    load_curve_key(bench, 0, key, 0x01);
    h.reg_write(reg::kWatchdog, watchdog);
    h.model.set_random_words(
        std::vector<uint64_t>(pri::curve_random_words(pri::OP_ECDSA_SIGN, key.curve), kWord));
    pri::Descriptor fields = sign_fields(bench, key.curve, 0, digest);
    Job& job = sw.submit(0, fields, "fault_sign");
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

void run_ecc_faults(Bench& bench, unsigned flips) {
  Harness& h = bench.h;
  Runner runner{bench, make_curve_key(h.rng, pri::CURVE_P256), h.rng.bytes(32)};
  const unsigned result_length = pri::curve_result_bytes(pri::OP_ECDSA_SIGN, pri::CURVE_P256);

  Job& reference = runner.run(nullptr, 0);
  TB_CHECK(reference.status == pri::ST_OK, "fault-free P-256 signature ended with %s",
           pri::status_name(reference.status));
  Octets expected = h.mem.peek(reference.fields.result_addr, result_length);
  uint64_t first_write = 0;
  for (const auto& burst : h.mem.write_log()) {
    if (burst.addr >= reference.fields.result_addr &&
        burst.accept_cycle > reference.doorbell_cycle) {
      first_write = burst.accept_cycle - reference.doorbell_cycle;
      break;
    }
  }
  TB_CHECK(first_write > reference.cycles, "no result write after the compute stage");
  uint64_t compute_start = first_write - reference.cycles;
  runner.watchdog = uint32_t(3 * (reference.record_cycle - reference.doorbell_cycle));
  std::printf("P-256 sign reference: %u compute cycles from about +%llu\n", reference.cycles,
              (unsigned long long)compute_start);

  Targets targets = find_targets(h);
  std::printf("targets: %zu array registers, %zu storage arrays, %zu data-path registers\n",
              targets.array.size(), targets.memory.size(), targets.datapath.size());

  unsigned detected = 0, harmless = 0, missed = 0;
  std::map<std::string, unsigned> codes;
  for (unsigned run = 0; run < flips; ++run) {
    uint64_t offset = h.rng.range(compute_start + reference.cycles / 20,
                                  compute_start + reference.cycles * 17 / 20);
    unsigned draw = unsigned(h.rng.range(0, 19));
    Group group = draw < 10 ? GROUP_ARRAY : draw < 17 ? GROUP_WINDOW : GROUP_DATAPATH;
    std::string where;
    Job& job = runner.run([&] { where = flip_bit(h.rng, targets, group); }, offset);
    TB_CHECK(!where.empty(), "run %u: the job ended before its flip at +%llu", run,
             (unsigned long long)offset);
    Octets seen = h.mem.peek(job.fields.result_addr, result_length);
    std::string outcome;
    if (job.status != pri::ST_OK) {
      ++detected;
      ++codes[pri::status_name(job.status)];
      outcome = format("detected (%s)", pri::status_name(job.status));
    } else if (seen == expected) {
      ++harmless;
      outcome = "harmless";
    } else {
      ++missed;
      outcome = "MISSED, wrong signature released";
      std::printf("MISS P-256 run %u: %s %s at +%llu: result %s, expected %s\n", run,
                  kGroupNames[group], where.c_str(), (unsigned long long)offset,
                  hex(seen, 200).c_str(), hex(expected, 200).c_str());
    }
    std::printf("flip %u: %s %s at +%llu: %s\n", run, kGroupNames[group], where.c_str(),
                (unsigned long long)offset, outcome.c_str());
  }

  std::string code_list;
  for (const auto& [name, count] : codes) code_list += format(" %s %u", name.c_str(), count);
  std::printf("P-256 sign faults: %u runs, %u detected, %u harmless, %u missed; codes:%s\n", flips,
              detected, harmless, missed, code_list.c_str());
  measure("fault_ecc_runs", flips);
  measure("fault_ecc_detected", detected);
  measure("fault_ecc_harmless", harmless);
  measure("fault_ecc_missed", missed);
  TB_CHECK(100 * (detected + harmless) >= 95 * flips,
           "%u of %u faulted P-256 signatures were caught, below 95%%", detected + harmless, flips);
}

}  // namespace

// Three P-256 flips, a check of the fault build for the curve path
TOP_TEST(fault_ecc_smoke, 40000000) { run_ecc_faults(bench, 3); }

// 300 P-256 signatures, each with one flipped bit
TOP_TEST(fault_ecc_300, 2000000000) { run_ecc_faults(bench, 300); }

}  // namespace tb
