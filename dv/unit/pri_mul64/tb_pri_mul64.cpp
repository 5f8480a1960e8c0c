// =============================================================================
// tb_pri_mul64.cpp : 64x64 multiplier testbench
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpri_mul64.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDefaultSeed = 20261221;
constexpr uint64_t kDefaultCount = 200000;
constexpr unsigned kLatency = 5;  // registered stages from the operands to p_o

using u128 = unsigned __int128;

struct Operands {
  uint64_t a;
  uint64_t b;
};

// =============================================================================
// Operand classes
// =============================================================================

// Directed operands: the extremes, single bits and runs of ones that carry
// through every 16-bit chunk of the final add
std::vector<Operands> directed() {
  std::vector<Operands> list;
  const uint64_t ones = ~uint64_t(0);
  const uint64_t values[] = {0,
                             1,
                             2,
                             ones,
                             ones - 1,
                             uint64_t(1) << 63,
                             0x8000000000000001ull,
                             0x00000000ffffffffull,
                             0xffffffff00000000ull,
                             0x0000ffff0000ffffull,
                             0xffff0000ffff0000ull,
                             0x5555555555555555ull,
                             0xaaaaaaaaaaaaaaaaull,
                             0x0001000100010001ull,
                             0xfffefffefffefffeull};
  for (uint64_t a : values) {
    for (uint64_t b : values) list.push_back({a, b});
  }
  for (unsigned i = 0; i < 64; ++i) {
    for (unsigned j = 0; j < 64; j += 7) {
      list.push_back({uint64_t(1) << i, uint64_t(1) << j});
      list.push_back({ones >> i, ones << j});
    }
  }
  return list;
}

// Random operands, a quarter of them with long runs of ones or zeros
Operands random_operands(std::mt19937_64& rng) {
  Operands operands{rng(), rng()};
  switch (rng() % 8) {
    case 0: operands.a |= ~uint64_t(0) << (rng() % 64); break;
    case 1: operands.b &= ~uint64_t(0) >> (rng() % 64); break;
    default: break;
  }
  return operands;
}

// =============================================================================
// Bench
// =============================================================================

u128 product_of(const Vpri_mul64& dut) {
  u128 value = 0;
  for (int word = 3; word >= 0; --word) value = (value << 32) | dut.p_o[word];
  return value;
}

std::string hex128(u128 value) {
  char text[40];
  std::snprintf(text, sizeof text, "%016llx%016llx", (unsigned long long)(value >> 64),
                (unsigned long long)value);
  return text;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  uint64_t seed = kDefaultSeed;
  uint64_t count = kDefaultCount;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+count=", 0) == 0) count = std::stoull(arg.substr(7));
  }
  std::printf("seed %llu\n", (unsigned long long)seed);
  std::mt19937_64 rng(seed);

  std::vector<Operands> stimulus = directed();
  size_t directed_count = stimulus.size();
  for (uint64_t i = 0; i < count; ++i) stimulus.push_back(random_operands(rng));

  // One operand pair enters every cycle, and each product is compared with
  // the compiler's 128-bit product at the edge kLatency - 1 cycles later
  auto dut = std::make_unique<Vpri_mul64>(context.get());
  std::deque<u128> expected;
  uint64_t checked = 0;
  uint64_t errors = 0;
  dut->clk_i = 0;
  for (size_t cycle = 0; cycle + 1 < stimulus.size() + kLatency; ++cycle) {
    Operands operands = cycle < stimulus.size() ? stimulus[cycle] : Operands{0, 0};
    dut->a_i = operands.a;
    dut->b_i = operands.b;
    dut->eval();
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
    expected.push_back(u128(operands.a) * operands.b);
    if (expected.size() == kLatency) {
      u128 want = expected.front();
      expected.pop_front();
      u128 got = product_of(*dut);
      if (got != want) {
        if (errors < 10) {
          const Operands& bad = stimulus[cycle + 1 - kLatency];
          std::printf("mismatch: %016llx * %016llx = %s, expected %s\n",
                      (unsigned long long)bad.a, (unsigned long long)bad.b, hex128(got).c_str(),
                      hex128(want).c_str());
        }
        ++errors;
      }
      ++checked;
    }
  }

  std::printf("products: %llu checked (%zu directed), %llu wrong\n", (unsigned long long)checked,
              directed_count, (unsigned long long)errors);
  int result = 0;
  if (checked != stimulus.size() || errors != 0) {
    std::printf("FAIL pri_mul64: %llu of %llu products wrong\n", (unsigned long long)errors,
                (unsigned long long)checked);
    result = 1;
  } else {
    std::printf("PASS pri_mul64\n");
  }
  dut->final();
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  return result;
}
