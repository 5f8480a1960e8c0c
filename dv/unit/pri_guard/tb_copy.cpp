// =============================================================================
// tb_copy.cpp : folded state copy testbench, single and double flips
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_copy.h"
#include "verilated.h"

namespace {

constexpr unsigned kNarrowBits = 200;
constexpr unsigned kWideBits = 512;
constexpr unsigned kFoldBits = 32;
constexpr unsigned kCleanCycles = 2000;

// The guard's rule: a pair is consistent when value ^ value_n is all ones
bool consistent(uint64_t chk) {
  uint32_t value = uint32_t(chk >> 32);
  uint32_t value_n = uint32_t(chk);
  return (value ^ value_n) == 0xffffffffu;
}

using Bits = std::vector<uint32_t>;

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : dut_(new Vtb_copy(context)), rng_(seed) {}
  ~Bench() { dut_->final(); }

  void reset() {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    drive(zeros(), zeros(), zeros(), zeros());
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    dut_->eval();
    current_ = zeros();
    next_ = random_bits();
  }

  Bits zeros() const { return Bits(kWideBits / 32, 0); }

  Bits random_bits() {
    Bits bits(kWideBits / 32);
    for (auto& word : bits) word = uint32_t(rng_());
    return bits;
  }

  // One cycle. Both instances follow the same consistent stream and only the
  // one under test takes the flips. Returns its check pair before the edge.
  uint64_t step(bool wide, const Bits& value_mask, const Bits& next_mask) {
    Bits value = current_;
    Bits next = next_;
    for (size_t i = 0; i < value.size(); ++i) {
      value[i] ^= value_mask[i];
      next[i] ^= next_mask[i];
    }
    drive(wide ? current_ : value, wide ? next_ : next, wide ? value : current_,
          wide ? next : next_);
    dut_->eval();
    uint64_t seen = wide ? dut_->wide_chk_o : dut_->narrow_chk_o;
    uint64_t other = wide ? dut_->narrow_chk_o : dut_->wide_chk_o;
    if (!consistent(other)) idle_mismatch_ = true;
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    current_ = next_;
    next_ = random_bits();
    return seen;
  }

  bool idle_mismatch() const { return idle_mismatch_; }

 private:
  void drive(const Bits& narrow_value, const Bits& narrow_next, const Bits& wide_value,
             const Bits& wide_next) {
    for (unsigned i = 0; i < (kNarrowBits + 31) / 32; ++i) {
      uint32_t mask = (i == kNarrowBits / 32) ? (1u << (kNarrowBits % 32)) - 1 : 0xffffffffu;
      dut_->narrow_value_i[i] = narrow_value[i] & mask;
      dut_->narrow_next_i[i] = narrow_next[i] & mask;
    }
    for (unsigned i = 0; i < kWideBits / 32; ++i) {
      dut_->wide_value_i[i] = wide_value[i];
      dut_->wide_next_i[i] = wide_next[i];
    }
  }

  std::unique_ptr<Vtb_copy> dut_;
  std::mt19937_64 rng_;
  Bits current_;
  Bits next_;
  bool idle_mismatch_ = false;
};

struct Tally {
  uint64_t cases = 0;
  uint64_t missed = 0;
  uint64_t false_alarms = 0;
  uint64_t plain_fold_misses = 0;
  std::string first_miss;
};

void set_bit(Bits& bits, int index) {
  if (index >= 0) bits[unsigned(index) / 32] ^= 1u << (unsigned(index) % 32);
}

// A flip of the copy enters through next_i one cycle ahead of the compare,
// a flip of the state through value_i in the compared cycle. The direct fold
// shows the compare in that cycle, the registered fold one cycle later, and
// both must be consistent in the cycles around it.
void run_case(Bench& bench, bool wide, int state_a, int state_b, int copy_a, int copy_b,
              Tally& tally) {
  Bits clean = bench.zeros();
  Bits state_mask = clean;
  Bits copy_mask = clean;
  set_bit(state_mask, state_a);
  set_bit(state_mask, state_b);
  set_bit(copy_mask, copy_a);
  set_bit(copy_mask, copy_b);

  uint64_t seen[4];
  seen[0] = bench.step(wide, clean, copy_mask);
  seen[1] = bench.step(wide, state_mask, clean);
  seen[2] = bench.step(wide, clean, clean);
  seen[3] = bench.step(wide, clean, clean);
  unsigned flagged = wide ? 2 : 1;
  ++tally.cases;
  if (consistent(seen[flagged])) {
    ++tally.missed;
    if (tally.first_miss.empty()) {
      char text[96];
      std::snprintf(text, sizeof(text), "state %d %d, copy %d %d", state_a, state_b, copy_a,
                    copy_b);
      tally.first_miss = text;
    }
  }
  for (unsigned i = 0; i < 4; ++i) {
    if (i != flagged && !consistent(seen[i])) ++tally.false_alarms;
  }

  // The plain exclusive-or fold cancels two flips in the same position
  int flips[4] = {state_a, state_b, copy_a, copy_b};
  uint32_t plain = 0;
  for (int flip : flips) {
    if (flip >= 0) plain ^= 1u << (unsigned(flip) % kFoldBits);
  }
  if (plain == 0) ++tally.plain_fold_misses;
}

bool sweep(Bench& bench, bool wide, unsigned bits) {
  const char* name = wide ? "registered fold" : "direct fold";
  Tally single;
  Tally both;
  for (int bit = 0; bit < int(bits); ++bit) {
    run_case(bench, wide, bit, -1, -1, -1, single);
    run_case(bench, wide, -1, -1, bit, -1, single);
  }
  for (int first = 0; first < int(bits); ++first) {
    for (int second = first + 1; second < int(bits); ++second) {
      run_case(bench, wide, first, second, -1, -1, both);
      run_case(bench, wide, -1, -1, first, second, both);
    }
    // A state and a copy flip in one position leave a consistent pair, which
    // no compare can see, so only different positions are flipped
    for (int second = 0; second < int(bits); ++second) {
      if (second != first) run_case(bench, wide, first, -1, second, -1, both);
    }
  }
  std::printf("%s, %u bits: %llu single flips, %llu missed; %llu double flips, %llu missed, "
              "%llu of them cancelled by a plain fold; %llu false alarms\n",
              name, bits, (unsigned long long)single.cases, (unsigned long long)single.missed,
              (unsigned long long)both.cases, (unsigned long long)both.missed,
              (unsigned long long)both.plain_fold_misses,
              (unsigned long long)(single.false_alarms + both.false_alarms));
  bool good = single.missed == 0 && both.missed == 0 && single.false_alarms == 0 &&
              both.false_alarms == 0 && both.plain_fold_misses > 0;
  if (!single.first_miss.empty()) std::printf("first missed single flip: %s\n", single.first_miss.c_str());
  if (!both.first_miss.empty()) std::printf("first missed double flip: %s\n", both.first_miss.c_str());
  return good;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  uint64_t seed = 20261221;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
  }

  Bench bench(context.get(), seed);
  bench.reset();
  bool good = true;

  // A consistent stream raises nothing, from reset on
  Bits clean = bench.zeros();
  unsigned alarms = 0;
  for (unsigned cycle = 0; cycle < kCleanCycles; ++cycle) {
    bool wide = cycle % 2 == 1;
    if (!consistent(bench.step(wide, clean, clean))) ++alarms;
  }
  std::printf("consistent stream: %u cycles, %u mismatches\n", kCleanCycles, alarms);
  good = good && alarms == 0;

  good = sweep(bench, false, kNarrowBits) && good;
  good = sweep(bench, true, kWideBits) && good;
  good = good && !bench.idle_mismatch() && !context->gotError();

  std::printf(good ? "PASS pri_ecc_copy\n" : "FAIL pri_ecc_copy\n");
  return good ? 0 : 1;
}
