// =============================================================================
// tb_pri_guard.cpp : release gate, fault path and state compare testbench
// =============================================================================

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vpri_guard.h"
#include "Vpri_guard___024root.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDefaultSeed = 20261221;
constexpr unsigned kStateSources = 15;

// State sources of the point sequencer: engine, slot table, program,
// double-scalar unit and constant writer
constexpr int kSourceEcc = 7;
constexpr int kSourceEccSlots = 11;
constexpr int kSourceEccProgram = 12;
constexpr int kSourceEccShamir = 13;
constexpr int kSourceEccWriter = 14;
constexpr int kEccSources[] = {kSourceEcc, kSourceEccSlots, kSourceEccProgram, kSourceEccShamir,
                               kSourceEccWriter};

#ifndef GUARD_HALTS
#define GUARD_HALTS 1
#endif
constexpr unsigned kHalts = GUARD_HALTS;
constexpr unsigned kAllHalts = (1u << kHalts) - 1;
constexpr unsigned kUnits = 5;
constexpr unsigned kAllIdle = (1u << kUnits) - 1;

// Bounds in cycles
constexpr unsigned kDoneLatency = 3;   // seq_done to compute_done
constexpr unsigned kHaltLatency = 3;   // fault to halt_o
constexpr unsigned kIdleToDone = 3;    // last unit idle to compute_done

// Opcodes
constexpr unsigned kOpRsaPub = 0x01;
constexpr unsigned kOpRsaCrt = 0x02;
constexpr unsigned kOpDh = 0x03;
constexpr unsigned kOpEcdsaSign = 0x10;
constexpr unsigned kOpEcdsaVerify = 0x11;
constexpr unsigned kOpEcdh = 0x12;
constexpr unsigned kOpX25519 = 0x13;
constexpr unsigned kOpModMul = 0x20;
constexpr unsigned kOpModExp = 0x21;
constexpr unsigned kOpModInv = 0x22;
constexpr unsigned kOpModRed = 0x23;

// Status codes
constexpr unsigned kStOk = 0x00;
constexpr unsigned kStSigInvalid = 0x01;
constexpr unsigned kStSignRetry = 0x02;
constexpr unsigned kStZeroModulus = 0x10;
constexpr unsigned kStOperandRange = 0x13;
constexpr unsigned kStOpmemParity = 0x42;
constexpr unsigned kStAborted = 0x45;
constexpr unsigned kStWatchdog = 0x46;
constexpr unsigned kStVerifyFail = 0x47;
constexpr unsigned kStResultRange = 0x48;
constexpr unsigned kStCurveRecheck = 0x49;
constexpr unsigned kStStateMismatch = 0x4a;
constexpr unsigned kStSlotOwner = 0x4b;
constexpr unsigned kStWindowAddr = 0x4c;

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

std::string format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(buffer, sizeof(buffer), fmt, args);
  va_end(args);
  return buffer;
}

#define CHECK(cond, ...)                                  \
  do {                                                    \
    if (!(cond)) throw TestFailure(format(__VA_ARGS__));  \
  } while (0)

// =============================================================================
// Expected release status
// =============================================================================

// Checks each opcode must pass before its result leaves, from the
// specification's opcode table and release check orders. ECDSA_SIGN and ECDH
// recheck the point on the curve before the range compare, X25519 compares
// the range before its Kummer-line check. Unknown opcodes need both and
// cannot pass.
struct Rule {
  bool range;
  bool verify;
  unsigned verify_status;
  bool verify_first;
};

Rule rule_of(unsigned opcode) {
  switch (opcode) {
    case kOpRsaPub:
    case kOpModMul:
    case kOpModExp:
    case kOpModInv:
    case kOpModRed: return {true, false, 0, false};
    case kOpRsaCrt:
    case kOpDh:
    case kOpX25519: return {true, true, kStVerifyFail, false};
    case kOpEcdsaSign:
    case kOpEcdh: return {true, true, kStCurveRecheck, true};
    case kOpEcdsaVerify: return {false, false, 0, false};
    default: return {true, true, kStVerifyFail, false};
  }
}

struct SeqDone {
  unsigned status;
  bool range_checked;
  bool range_ok;
  bool verify_checked;
  bool verify_ok;
};

unsigned expected_release(unsigned opcode, const SeqDone& done) {
  if (done.status != kStOk) return done.status;
  Rule rule = rule_of(opcode);
  bool verify_failed = rule.verify && !(done.verify_checked && done.verify_ok);
  if (rule.verify_first && verify_failed) return rule.verify_status;
  if (rule.range && !(done.range_checked && done.range_ok)) return kStResultRange;
  if (verify_failed) return rule.verify_status;
  return kStOk;
}

// =============================================================================
// Bench
// =============================================================================

struct Done {
  bool valid;
  unsigned status;
  unsigned checks;  // range_checked, range_ok, verify_checked, verify_ok from bit 3
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : context_(context), dut_(new Vpri_guard(context)), rng_(seed) {
    for (auto& entry : state_) entry = {0, 0xffffffffu};
  }
  ~Bench() { dut_->final(); }

  Vpri_guard& dut() { return *dut_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  std::vector<std::pair<uint64_t, Done>>& dones() { return dones_; }

  // State copies: a consistent pair changes every cycle unless frozen
  struct Entry {
    uint32_t value;
    uint32_t value_n;
  };
  Entry state_[kStateSources];
  int corrupt_source = -1;
  int corrupt_other = -1;
  uint32_t corrupt_mask = 0;

  void reset() {
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    dut_->job_i[0] = dut_->job_i[1] = dut_->job_i[2] = dut_->job_i[3] = 0;
    dut_->compute_active_i = 0;
    dut_->compute_abort_i = 0;
    dut_->seq_done_i = 0;
    dut_->mont_fault_i = 0;
    dut_->opmem_fault_i = 0;
    dut_->units_idle_i = kAllIdle;
    drive_state();
    dut_->eval();
    for (int i = 0; i < 3; ++i) {
      dut_->clk_i = 1;
      dut_->eval();
      dut_->clk_i = 0;
      dut_->eval();
    }
    dut_->rst_ni = 1;
    dut_->eval();
  }

  void set_job(unsigned opcode, unsigned window) {
    // job_t is 129 bits: opcode at [81:74], window at [42]
    for (int i = 0; i < 5; ++i) dut_->job_i[i] = uint32_t(rng_());
    dut_->job_i[4] &= 0x1u;
    set_bits(dut_->job_i, 74, 8, opcode);
    set_bits(dut_->job_i, 42, 1, window);
  }

  static void set_bits(VlWide<5>& wide, unsigned lsb, unsigned width, uint32_t value) {
    for (unsigned bit = 0; bit < width; ++bit) {
      unsigned index = lsb + bit;
      uint32_t mask = 1u << (index % 32);
      if ((value >> bit) & 1u) {
        wide[index / 32] |= mask;
      } else {
        wide[index / 32] &= ~mask;
      }
    }
  }

  void drive_state() {
    for (unsigned k = 0; k < kStateSources; ++k) {
      uint32_t value = state_[k].value;
      uint32_t value_n = state_[k].value_n;
      if (int(k) == corrupt_source || int(k) == corrupt_other) value_n ^= corrupt_mask;
      dut_->state_chk_i[2 * k] = value_n;
      dut_->state_chk_i[2 * k + 1] = value;
    }
  }

  // One cycle. Pulse inputs set by the caller are cleared after the edge.
  void step() {
    for (auto& entry : state_) {
      uint32_t next = uint32_t(rng_());
      entry = {next, ~next};
    }
    drive_state();
    dut_->eval();
    if (dut_->compute_done_o >> 12 & 1) {
      unsigned raw = dut_->compute_done_o;
      dones_.push_back({cycle_, {true, (raw >> 4) & 0xff, raw & 0xf}});
    }
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->seq_done_i = 0;
    dut_->mont_fault_i = 0;
    dut_->opmem_fault_i = 0;
    dut_->compute_abort_i = 0;
    corrupt_source = -1;
    corrupt_other = -1;
    dut_->eval();
    ++cycle_;
    if (context_->gotError() && expect_assertions) {
      // The simulator stops reporting after the first failure until both
      // flags are cleared
      ++assertions_seen;
      context_->gotError(false);
      context_->gotFinish(false);
    }
    CHECK(!context_->gotError(), "assertion failed in the design");
  }

  // Flips one halt copy between two edges
  void flip_halt_copy(unsigned copy) {
    dut_->rootp->pri_guard__DOT__halt_copy_q ^= uint8_t(1u << copy);
    dut_->eval();
  }

  bool expect_assertions = false;
  unsigned assertions_seen = 0;

  void pulse_seq_done(const SeqDone& done) {
    dut_->seq_done_i = (1u << 12) | (done.status << 4) | (unsigned(done.range_checked) << 3) |
                       (unsigned(done.range_ok) << 2) | (unsigned(done.verify_checked) << 1) |
                       unsigned(done.verify_ok);
  }

  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
  }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vpri_guard> dut_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  std::vector<std::pair<uint64_t, Done>> dones_;
};

// Ends a job: compute_active falls the cycle after compute_done
void end_job(Bench& bench) {
  bench.dut().compute_active_i = 0;
  bench.step();
  bench.step();
}

// =============================================================================
// Release gate
// =============================================================================

void test_gate(Bench& bench) {
  auto& dut = bench.dut();
  const unsigned opcodes[] = {kOpRsaPub,   kOpRsaCrt, kOpDh,     kOpEcdsaSign,
                              kOpEcdsaVerify, kOpEcdh,   kOpX25519, kOpModMul,
                              kOpModExp,   kOpModInv, kOpModRed, 0x00,
                              0x7f};
  const unsigned statuses[] = {kStOk, kStSigInvalid, kStSignRetry, kStZeroModulus,
                               kStOperandRange};
  unsigned jobs = 0;
  for (unsigned opcode : opcodes) {
    for (unsigned status : statuses) {
      for (unsigned checks = 0; checks < 16; ++checks) {
        SeqDone done{status, (checks & 8) != 0, (checks & 4) != 0, (checks & 2) != 0,
                     (checks & 1) != 0};
        unsigned expected = expected_release(opcode, done);
        bench.set_job(opcode, unsigned(bench.rng()() & 1));
        bench.dones().clear();
        dut.units_idle_i = 0;
        dut.compute_active_i = 1;
        unsigned run = 1 + unsigned(bench.rng()() % 12);
        for (unsigned i = 0; i < run; ++i) {
          bench.step();
          CHECK(!dut.halt_o, "halt without a fault");
        }
        CHECK(bench.dones().empty(), "compute_done before seq_done");
        bench.pulse_seq_done(done);
        uint64_t issued = bench.cycle();
        while (bench.dones().empty()) {
          bench.step();
          CHECK(!dut.halt_o, "halt without a fault");
          CHECK(bench.cycle() - issued <= kDoneLatency, "no compute_done %u cycles after seq_done",
                kDoneLatency);
        }
        for (int i = 0; i < 4; ++i) bench.step();
        CHECK(bench.dones().size() == 1, "compute_done pulsed %zu times", bench.dones().size());
        const Done& seen = bench.dones().front().second;
        CHECK(seen.status == expected,
              "opcode %02x status %02x checks %x released %02x, expected %02x", opcode, status,
              checks, seen.status, expected);
        CHECK(seen.checks == checks, "check flags %x passed as %x", checks, seen.checks);
        dut.units_idle_i = kAllIdle;
        end_job(bench);
        ++jobs;
      }
    }
  }
  std::printf("gate: %u jobs over %zu opcodes, statuses and check flags\n", jobs,
              sizeof(opcodes) / sizeof(opcodes[0]));
}

// =============================================================================
// Faults
// =============================================================================

enum class Source { Mont, Parity, WindowAddr, Abort, Watchdog, Mismatch };

struct FaultCase {
  Source source;
  unsigned expected;
  int state_entry;
  int other_entry = -1;
};

void apply_fault(Bench& bench, const FaultCase& fault, unsigned window) {
  auto& dut = bench.dut();
  switch (fault.source) {
    case Source::Mont: dut.mont_fault_i = (1u << 8) | kStSlotOwner; break;
    case Source::Parity: dut.opmem_fault_i = (1u << 2) | window; break;
    case Source::WindowAddr: dut.opmem_fault_i = (1u << 1) | window; break;
    case Source::Abort: dut.compute_abort_i = (1u << 8) | kStAborted; break;
    case Source::Watchdog: dut.compute_abort_i = (1u << 8) | kStWatchdog; break;
    case Source::Mismatch:
      bench.corrupt_source = fault.state_entry;
      bench.corrupt_other = fault.other_entry;
      bench.corrupt_mask = 1u << (bench.rng()() % 32);
      break;
  }
}

const char* source_name(Source source) {
  switch (source) {
    case Source::Mont: return "mont fault";
    case Source::Parity: return "parity";
    case Source::WindowAddr: return "window address";
    case Source::Abort: return "abort";
    case Source::Watchdog: return "watchdog";
    case Source::Mismatch: return "state mismatch";
  }
  return "?";
}

// One faulted job: the fault at a random cycle, units leave idle one by one
void run_fault_job(Bench& bench, const FaultCase& fault, bool send_late_done) {
  auto& dut = bench.dut();
  unsigned window = unsigned(bench.rng()() & 1);
  bench.set_job(kOpRsaCrt, window);
  bench.dones().clear();
  dut.units_idle_i = 0;
  dut.compute_active_i = 1;
  unsigned run = 1 + unsigned(bench.rng()() % 10);
  for (unsigned i = 0; i < run; ++i) bench.step();

  apply_fault(bench, fault, window);
  uint64_t fault_cycle = bench.cycle();
  bench.step();
  while (dut.halt_o != kAllHalts) {
    bench.step();
    CHECK(bench.cycle() - fault_cycle <= kHaltLatency, "%s: no halt %u cycles after the fault",
          source_name(fault.source), kHaltLatency);
  }

  // Units drop their work in a random order, one every few cycles
  unsigned idle = 0;
  std::vector<unsigned> order = {0, 1, 2, 3, 4};
  std::shuffle(order.begin(), order.end(), bench.rng());
  for (unsigned unit : order) {
    unsigned busy = unsigned(bench.rng()() % 8);
    for (unsigned i = 0; i < busy; ++i) {
      if (send_late_done && i == 0) bench.pulse_seq_done({kStOk, true, true, true, true});
      bench.step();
      CHECK(dut.halt_o == kAllHalts, "%s: halt dropped with units busy", source_name(fault.source));
      CHECK(bench.dones().empty(), "%s: compute_done with units busy",
            source_name(fault.source));
    }
    idle |= 1u << unit;
    dut.units_idle_i = idle;
  }
  uint64_t all_idle = bench.cycle();
  while (bench.dones().empty()) {
    bench.step();
    CHECK(bench.cycle() - all_idle <= kIdleToDone, "%s: no compute_done %u cycles after idle",
          source_name(fault.source), kIdleToDone);
  }
  CHECK(!dut.halt_o, "%s: halt still high after compute_done", source_name(fault.source));
  for (int i = 0; i < 6; ++i) bench.step();
  CHECK(bench.dones().size() == 1, "%s: compute_done pulsed %zu times", source_name(fault.source),
        bench.dones().size());
  CHECK(bench.dones().front().second.status == fault.expected, "%s: status %02x, expected %02x",
        source_name(fault.source), bench.dones().front().second.status, fault.expected);
  CHECK(bench.dones().front().second.checks == 0, "%s: check flags set on a fault",
        source_name(fault.source));
  end_job(bench);
}

void test_faults(Bench& bench) {
  std::vector<FaultCase> cases = {
      {Source::Mont, kStSlotOwner, -1},       {Source::Parity, kStOpmemParity, -1},
      {Source::WindowAddr, kStWindowAddr, -1}, {Source::Abort, kStAborted, -1},
      {Source::Watchdog, kStWatchdog, -1},
  };
  for (unsigned k = 0; k < kStateSources; ++k) {
    cases.push_back({Source::Mismatch, kStStateMismatch, int(k)});
  }

  // The same bit flipped in two pairs of one unit, which must not cancel:
  // the exponent sequencers (1, 8, 9), the array halves and front end (2, 10)
  // and every two pairs of the point sequencer (7, 11 to 14)
  const int kSameUnit[][2] = {{1, 8}, {1, 9}, {8, 9}, {2, 10}};
  for (const auto& pair : kSameUnit) {
    cases.push_back({Source::Mismatch, kStStateMismatch, pair[0], pair[1]});
  }
  for (int first : kEccSources) {
    for (int second : kEccSources) {
      if (first < second) cases.push_back({Source::Mismatch, kStStateMismatch, first, second});
    }
  }
  unsigned jobs = 0;
  for (unsigned repeat = 0; repeat < 8; ++repeat) {
    for (const FaultCase& fault : cases) {
      bool mismatch_before = bench.dut().alarm_o;
      run_fault_job(bench, fault, repeat % 2 == 1);
      CHECK(bench.dut().alarm_o == (mismatch_before || fault.source == Source::Mismatch),
            "%s: alarm %d", source_name(fault.source), bench.dut().alarm_o);
      ++jobs;
    }
  }
  std::printf("faults: %u faulted jobs over %zu sources, halt held until idle\n", jobs,
              cases.size());
}

// Parity and window faults of the other window belong to the loading job
void test_other_window(Bench& bench) {
  auto& dut = bench.dut();
  for (unsigned window = 0; window < 2; ++window) {
    bench.set_job(kOpModExp, window);
    bench.dones().clear();
    dut.units_idle_i = 0;
    dut.compute_active_i = 1;
    bench.step();
    dut.opmem_fault_i = (1u << 2) | (window ^ 1);
    bench.step();
    dut.opmem_fault_i = (1u << 1) | (window ^ 1);
    for (int i = 0; i < 4; ++i) {
      bench.step();
      CHECK(!dut.halt_o, "fault of the other window halted the job");
    }
    bench.pulse_seq_done({kStOk, true, true, false, false});
    for (int i = 0; i < 5; ++i) bench.step();
    CHECK(bench.dones().size() == 1 && bench.dones().front().second.status == kStOk,
          "job with faults only on the other window did not complete OK");
    dut.units_idle_i = kAllIdle;
    end_job(bench);
  }
  std::printf("other window: parity and window faults of the loading window ignored\n");
}

// First fault wins, in successive cycles and in one cycle
void test_first_fault(Bench& bench) {
  auto& dut = bench.dut();

  // Successive cycles: the earlier one is reported
  bench.set_job(kOpRsaPub, 0);
  bench.dones().clear();
  dut.units_idle_i = 0;
  dut.compute_active_i = 1;
  bench.step();
  dut.compute_abort_i = (1u << 8) | kStAborted;
  bench.step();
  dut.mont_fault_i = (1u << 8) | kStSlotOwner;
  bench.step();
  bench.corrupt_source = 3;
  bench.corrupt_mask = 1;
  bench.step();
  dut.units_idle_i = kAllIdle;
  for (int i = 0; i < 8; ++i) bench.step();
  CHECK(bench.dones().size() == 1 && bench.dones().front().second.status == kStAborted,
        "successive faults: expected the first (aborted)");
  end_job(bench);

  // One cycle: state mismatch, parity, window address, array fault, abort
  struct Same {
    bool mismatch, parity, window_addr, mont, abort;
    unsigned expected;
  };
  const Same same[] = {
      {true, true, true, true, true, kStStateMismatch},
      {false, true, true, true, true, kStOpmemParity},
      {false, false, true, true, true, kStWindowAddr},
      {false, false, false, true, true, kStSlotOwner},
  };
  for (const Same& item : same) {
    bench.set_job(kOpDh, 1);
    bench.dones().clear();
    dut.units_idle_i = 0;
    dut.compute_active_i = 1;
    bench.step();
    if (item.mismatch) {
      bench.corrupt_source = 0;
      bench.corrupt_mask = 0x80000000u;
    }
    dut.opmem_fault_i = (item.parity ? 4u : 0u) | (item.window_addr ? 2u : 0u) | 1u;
    if (item.mont) dut.mont_fault_i = (1u << 8) | kStSlotOwner;
    if (item.abort) dut.compute_abort_i = (1u << 8) | kStAborted;
    bench.pulse_seq_done({kStOk, true, true, true, true});
    bench.step();
    dut.units_idle_i = kAllIdle;
    for (int i = 0; i < 8; ++i) bench.step();
    CHECK(bench.dones().size() == 1 && bench.dones().front().second.status == item.expected,
          "same-cycle faults: expected %02x, got %02x", item.expected,
          bench.dones().empty() ? 0xffu : bench.dones().front().second.status);
    end_job(bench);
  }
  std::printf("first fault: earlier fault wins, same-cycle order checked, fault beats done\n");
}

// Faults outside compute and after the done are not reported
void test_outside_compute(Bench& bench) {
  auto& dut = bench.dut();
  bench.dones().clear();
  dut.compute_active_i = 0;
  dut.units_idle_i = kAllIdle;
  dut.mont_fault_i = (1u << 8) | kStSlotOwner;
  bench.step();
  dut.compute_abort_i = (1u << 8) | kStAborted;
  bench.step();
  dut.opmem_fault_i = 4;
  bench.step();
  bench.pulse_seq_done({kStOk, true, true, true, true});
  for (int i = 0; i < 6; ++i) {
    bench.step();
    CHECK(!dut.halt_o, "fault outside compute raised halt");
  }
  CHECK(bench.dones().empty(), "compute_done outside compute");

  // After the job's done, while compute_active is still high
  bench.set_job(kOpModMul, 0);
  dut.compute_active_i = 1;
  bench.step();
  bench.pulse_seq_done({kStOk, true, true, false, false});
  uint64_t issued = bench.cycle();
  while (bench.dones().empty()) {
    bench.step();
    CHECK(bench.cycle() - issued <= kDoneLatency, "no compute_done %u cycles after seq_done",
          kDoneLatency);
  }
  dut.mont_fault_i = (1u << 8) | kStSlotOwner;
  for (int i = 0; i < 5; ++i) {
    bench.step();
    CHECK(!dut.halt_o, "fault after compute_done raised halt");
  }
  CHECK(bench.dones().size() == 1, "second compute_done after a late fault");
  end_job(bench);
  std::printf("outside compute: faults and done pulses ignored\n");
}

// Idle flags already high: halt still lasts long enough for units to see it
void test_halt_minimum(Bench& bench) {
  auto& dut = bench.dut();
  bench.set_job(kOpX25519, 0);
  bench.dones().clear();
  dut.units_idle_i = kAllIdle;
  dut.compute_active_i = 1;
  bench.step();
  dut.compute_abort_i = (1u << 8) | kStWatchdog;
  unsigned halt_cycles = 0;
  for (int i = 0; i < 10; ++i) {
    bench.step();
    halt_cycles += dut.halt_o == kAllHalts;
  }
  CHECK(halt_cycles >= 2, "halt lasted %u cycles with units idle", halt_cycles);
  CHECK(bench.dones().size() == 1 && bench.dones().front().second.status == kStWatchdog,
        "watchdog with idle units not reported");
  end_job(bench);
  std::printf("halt minimum: %u cycles with every unit already idle\n", halt_cycles);
}

void test_alarm(Bench& bench) {
  auto& dut = bench.dut();
  CHECK(dut.alarm_o, "alarm not set by the mismatch faults before");
  bench.reset();
  bench.step();
  CHECK(!dut.alarm_o, "alarm survived reset");

  // A consistent pair never raises it
  for (int i = 0; i < 200; ++i) bench.step();
  CHECK(!dut.alarm_o, "alarm set with consistent state copies");

  // Outside compute: alarm only
  bench.dones().clear();
  bench.corrupt_source = 5;
  bench.corrupt_mask = 0x10;
  for (int i = 0; i < 4; ++i) bench.step();
  CHECK(dut.alarm_o, "alarm not set by a mismatch outside compute");
  CHECK(!dut.halt_o && bench.dones().empty(), "mismatch outside compute ended a job");

  // Sticky across jobs
  bench.set_job(kOpModExp, 1);
  dut.compute_active_i = 1;
  bench.step();
  bench.pulse_seq_done({kStOk, true, true, false, false});
  for (int i = 0; i < 5; ++i) bench.step();
  CHECK(bench.dones().size() == 1 && bench.dones().front().second.status == kStOk,
        "job after the alarm did not complete");
  CHECK(dut.alarm_o, "alarm cleared by a later job");
  end_job(bench);

  std::printf("alarm: set outside compute, sticky across jobs, cleared by reset\n");
}

// Every pair of the point sequencer in every bit position, alone and with the
// same bit of another of its pairs
void test_ecc_pairs(Bench& bench) {
  auto& dut = bench.dut();
  unsigned jobs = 0;
  for (int source : kEccSources) {
    int partner = (source == kSourceEcc) ? kSourceEccSlots : kSourceEcc;
    for (unsigned bit = 0; bit < 32; ++bit) {
      for (int both = 0; both < 2; ++both) {
        bench.reset();
        bench.step();
        CHECK(!dut.alarm_o, "source %d: alarm set after reset", source);
        bench.set_job(kOpEcdsaSign, bit & 1);
        bench.dones().clear();
        dut.units_idle_i = 0;
        dut.compute_active_i = 1;
        bench.step();
        bench.corrupt_source = source;
        bench.corrupt_other = both ? partner : -1;
        bench.corrupt_mask = 1u << bit;
        bench.step();
        uint64_t flipped = bench.cycle();
        while (dut.halt_o != kAllHalts) {
          bench.step();
          CHECK(bench.cycle() - flipped <= kHaltLatency, "source %d bit %u%s: no halt", source,
                bit, both ? " with its partner" : "");
        }
        CHECK(dut.alarm_o, "source %d bit %u%s: no alarm", source, bit,
              both ? " with its partner" : "");
        dut.units_idle_i = kAllIdle;
        for (int i = 0; i < 6; ++i) bench.step();
        CHECK(bench.dones().size() == 1 &&
                  bench.dones().front().second.status == kStStateMismatch,
              "source %d bit %u%s: status %02x, expected %02x", source, bit,
              both ? " with its partner" : "",
              bench.dones().empty() ? 0xffu : bench.dones().front().second.status,
              kStStateMismatch);
        end_job(bench);
        ++jobs;
      }
    }
  }
  std::printf("point sequencer pairs: %u jobs, a flip in each bit of each of its %zu pairs, "
              "alone and with another pair, halts with a state mismatch\n",
              jobs, sizeof(kEccSources) / sizeof(kEccSources[0]));
}

// A flipped halt copy is a state mismatch: in a job it halts every consumer
// and ends the job, during a halt it is restored and only raises the alarm,
// and outside a job it raises the alarm alone. The guard's own assertions on
// the copies are expected to fire.
void test_halt_copies(Bench& bench) {
  auto& dut = bench.dut();
  CHECK(kHalts > 1, "the guard is built with %u halt copy", kHalts);
  for (unsigned copy = 0; copy < kHalts; ++copy) {
    // In a job
    bench.reset();
    bench.step();
    bench.expect_assertions = true;
    bench.assertions_seen = 0;
    bench.set_job(kOpRsaCrt, copy & 1);
    bench.dones().clear();
    dut.units_idle_i = 0;
    dut.compute_active_i = 1;
    for (unsigned i = 0; i < 1 + copy % 4; ++i) bench.step();
    bench.flip_halt_copy(copy);
    CHECK(dut.halt_o == (1u << copy), "copy %u: halt_o %02x after the flip", copy, dut.halt_o);
    uint64_t flipped = bench.cycle();
    while (dut.halt_o != kAllHalts) {
      bench.step();
      CHECK(bench.cycle() - flipped <= kHaltLatency, "copy %u: the other consumers not halted",
            copy);
    }
    CHECK(dut.alarm_o, "copy %u: no alarm", copy);
    for (int i = 0; i < 4; ++i) {
      bench.step();
      CHECK(dut.halt_o == kAllHalts, "copy %u: halt dropped with units busy", copy);
    }
    dut.units_idle_i = kAllIdle;
    for (int i = 0; i < 6; ++i) bench.step();
    CHECK(bench.dones().size() == 1 && bench.dones().front().second.status == kStStateMismatch,
          "copy %u: status %02x, expected %02x", copy,
          bench.dones().empty() ? 0xffu : bench.dones().front().second.status, kStStateMismatch);
    CHECK(bench.assertions_seen > 0, "copy %u: the halt copy assertion did not fire", copy);
    end_job(bench);

    // During a halt from an abort
    bench.reset();
    bench.step();
    bench.set_job(kOpDh, 0);
    bench.dones().clear();
    dut.units_idle_i = 0;
    dut.compute_active_i = 1;
    bench.step();
    dut.compute_abort_i = (1u << 8) | kStAborted;
    bench.step();
    while (dut.halt_o != kAllHalts) bench.step();
    CHECK(!dut.alarm_o, "copy %u: alarm from an abort", copy);
    bench.flip_halt_copy(copy);
    CHECK(dut.halt_o == (kAllHalts & ~(1u << copy)), "copy %u: halt_o %02x after the flip",
          copy, dut.halt_o);
    bench.step();
    CHECK(dut.halt_o == kAllHalts, "copy %u: dropped copy not restored", copy);
    bench.step();
    CHECK(dut.alarm_o, "copy %u: no alarm for a copy dropped in a halt", copy);
    dut.units_idle_i = kAllIdle;
    for (int i = 0; i < 6; ++i) bench.step();
    CHECK(bench.dones().size() == 1 && bench.dones().front().second.status == kStAborted,
          "copy %u: status %02x after a halt from an abort, expected %02x", copy,
          bench.dones().empty() ? 0xffu : bench.dones().front().second.status, kStAborted);
    end_job(bench);

    // Outside a job
    bench.reset();
    bench.step();
    bench.dones().clear();
    dut.compute_active_i = 0;
    bench.flip_halt_copy(copy);
    for (int i = 0; i < 5; ++i) {
      bench.step();
      CHECK(dut.halt_o == 0, "copy %u: halt outside a job", copy);
    }
    CHECK(dut.alarm_o, "copy %u: no alarm outside a job", copy);
    CHECK(bench.dones().empty(), "copy %u: compute_done outside a job", copy);
    bench.expect_assertions = false;
  }
  std::printf("halt copies: a flip of each of the %u copies in a job, in a halt and outside a "
              "job\n",
              kHalts);
}

void run_all(Bench& bench) {
  CHECK(!bench.dut().alarm_o, "alarm set after reset");
  test_gate(bench);
  test_faults(bench);
  test_other_window(bench);
  test_first_fault(bench);
  test_outside_compute(bench);
  test_halt_minimum(bench);
  test_alarm(bench);
  test_ecc_pairs(bench);
  test_halt_copies(bench);
}

}  // namespace

// =============================================================================
// Main
// =============================================================================

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  uint64_t seed = kDefaultSeed;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
  }
  std::printf("seed %llu\n", (unsigned long long)seed);

  int result = 0;
  try {
    Bench bench(context.get(), seed);
    bench.reset();
    run_all(bench);
    std::printf("cycles %llu\n", (unsigned long long)bench.cycle());
    std::printf("PASS pri_guard\n");
  } catch (const std::exception& error) {
    std::printf("FAIL pri_guard: %s\n", error.what());
    result = 1;
  }
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  return result;
}
