// =============================================================================
// tb_pri_mont_column.cpp : column sum testbench
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vpri_mont_column.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr unsigned kTerms = TERMS;
constexpr unsigned kDigitW = 64;
constexpr unsigned kCarryW = 4;
constexpr unsigned kStageLevels = 3;
constexpr uint64_t kDefaultSeed = 20261221;
constexpr unsigned kRandomSums = 100000;

using u128 = unsigned __int128;

// A column's sum is below 2^(DigitW + CarryW), so no term goes above its
// share of that range
constexpr u128 kSumLimit = u128(1) << (kDigitW + kCarryW);
constexpr u128 kTermLimit = (kSumLimit - 1) / kTerms;

// Registered stages: one per StageLevels levels of the 3:2 tree, at least
// one, and the word resolve after them
unsigned latency() {
  unsigned count = kTerms;
  unsigned levels = 0;
  while (count > 2) {
    count -= count / 3;
    ++levels;
  }
  unsigned stages = (levels + kStageLevels - 1) / kStageLevels;
  return (stages == 0 ? 1 : stages) + 1;
}

u128 random_term(std::mt19937_64& rng) {
  u128 value = (u128(rng()) << 64 | rng()) % (kTermLimit + 1);
  switch (rng() % 8) {
    case 0: return kTermLimit;  // largest share
    case 1: return 0;
    case 2: {  // low word all ones
      u128 ones = value | ((u128(1) << kDigitW) - 1);
      return ones > kTermLimit ? (u128(1) << kDigitW) - 1 : ones;
    }
    case 3:
    case 4: return value >> (4 + rng() % 68);  // small, so that many sums stay in one word
    default: return value;
  }
}

void drive(Vpri_mont_column& dut, const u128 (&terms)[kTerms]) {
  for (unsigned k = 0; k < kTerms; ++k) {
    dut.terms_i[k][0] = uint32_t(terms[k]);
    dut.terms_i[k][1] = uint32_t(terms[k] >> 32);
    dut.terms_i[k][2] = uint32_t(terms[k] >> 64);
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = kDefaultSeed;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
  }
  std::printf("seed %llu, %u terms, latency %u\n", (unsigned long long)seed, kTerms, latency());
  std::mt19937_64 rng(seed);
  auto dut = std::make_unique<Vpri_mont_column>(context.get());

  // One set of terms a cycle, each sum compared with the 128-bit sum of the
  // same terms latency() edges later
  std::deque<u128> expected;
  uint64_t checked = 0;
  uint64_t errors = 0;
  unsigned carries_out = 0;
  dut->clk_i = 0;
  for (unsigned cycle = 0; cycle + 1 < kRandomSums + latency(); ++cycle) {
    u128 terms[kTerms] = {};
    u128 sum = 0;
    if (cycle < kRandomSums) {
      bool small = cycle % 4 == 0;
      for (unsigned k = 0; k < kTerms; ++k) {
        terms[k] = small ? random_term(rng) >> 8 : random_term(rng);
        sum += terms[k];
      }
    }
    drive(*dut, terms);
    dut->eval();
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
    expected.push_back(sum);
    if (expected.size() == latency()) {
      u128 want = expected.front();
      expected.pop_front();
      uint64_t want_word = uint64_t(want);
      unsigned want_carry = unsigned(want >> kDigitW) & ((1u << kCarryW) - 1);
      uint64_t got_word = dut->word_o;
      unsigned got_carry = dut->carry_o;
      carries_out += want_carry != 0;
      if (got_word != want_word || got_carry != want_carry) {
        if (errors < 10) {
          std::printf("sum %llu: word %016llx carry %x, expected %016llx carry %x\n",
                      (unsigned long long)checked, (unsigned long long)got_word, got_carry,
                      (unsigned long long)want_word, want_carry);
        }
        ++errors;
      }
      ++checked;
    }
  }

  std::printf("sums: %llu checked, %u with a carry out, %llu wrong\n", (unsigned long long)checked,
              carries_out, (unsigned long long)errors);
  int result = 0;
  if (errors != 0 || checked != kRandomSums) {
    std::printf("FAIL pri_mont_column: %llu of %llu sums wrong\n", (unsigned long long)errors,
                (unsigned long long)checked);
    result = 1;
  } else {
    std::printf("PASS pri_mont_column\n");
  }
  dut->final();
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  return result;
}
