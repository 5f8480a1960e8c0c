// =============================================================================
// tb_fv_mont.cpp : random operands for the array proof harness
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "Vfv_mont_core.h"
#include "Vfv_mont_core___024root.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr unsigned kDigitW = 4;
constexpr unsigned kWords = WORDS;
constexpr unsigned kBlockDigits = BLOCK_DIGITS;
constexpr unsigned kValueW = kDigitW * kWords;
constexpr unsigned kBlockW = kDigitW * kBlockDigits;
constexpr uint64_t kDefaultSeed = 20261221;

uint64_t mask(unsigned width) { return (uint64_t(1) << width) - 1; }

// -N^-1 modulo 2^kBlockW by Newton steps from the inverse modulo 2^3
uint64_t nprime_of(uint64_t modulus) {
  uint64_t inverse = modulus;
  for (unsigned i = 0; i < 6; ++i) inverse = inverse * (2 - modulus * inverse);
  return (0 - inverse) & mask(kBlockW);
}

void step(Vfv_mont_core& dut) {
  dut.clk_i = 1;
  dut.eval();
  dut.clk_i = 0;
  dut.eval();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  uint64_t seed = kDefaultSeed;
  unsigned products = 400;
  unsigned cycles = 2 * DONE_BOUND + 8;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+products=", 0) == 0) products = unsigned(std::stoul(arg.substr(10)));
  }
  std::mt19937_64 rng(seed);
  auto dut = std::make_unique<Vfv_mont_core>(context.get());
  auto& nprime = dut->rootp->fv_mont_core__DOT__u_half__DOT__g_context__BRA__0__KET____DOT__u_seq__DOT__nprime_q;

  // One product a reset. N' is written into context 0 as a MOD_LOAD leaves
  // it, which the proof assumes, and the operands are below N.
  unsigned run = 0;
  for (; run < products && !context->gotError(); ++run) {
    uint64_t modulus = (rng() & mask(kValueW)) | 1;
    if (run % 4 == 0) modulus |= uint64_t(1) << (kValueW - 1);
    if (run % 16 == 1) modulus = mask(kValueW);
    uint64_t a = rng() % modulus;
    uint64_t b = rng() % modulus;
    if (run % 16 == 2) a = b = modulus - 1;

    dut->clk_i = 0;
    dut->rst_ni = 1;
    dut->eval();
    dut->rst_ni = 0;
    dut->eval();
    step(*dut);
    step(*dut);
    nprime = nprime_of(modulus);
    dut->rst_ni = 1;

    for (unsigned cycle = 0; cycle < cycles && !context->gotError(); ++cycle) {
      bool first = cycle == 0;
      dut->n_i = first ? modulus : rng() & mask(kValueW);
      dut->a_i = first ? a : rng() & mask(kValueW);
      dut->b_i = first ? b : rng() & mask(kValueW);
      dut->other_start_i = rng() % 3 == 0;
      dut->other_nprime_i = rng() % 4 == 0;
      dut->other_long_i = rng() % 2;
      for (unsigned p = 0; p < 4; ++p) dut->other_data_i[p] = rng() & mask(kDigitW);
      dut->eval();
      step(*dut);
    }
  }
  dut->final();

  if (context->gotError()) {
    std::printf("FAIL fv_mont: an assertion of the harness failed in product %u\n", run);
    return 1;
  }
  std::printf("PASS fv_mont: %u products, %u digits in blocks of %u\n", run, kWords, kBlockDigits);
  return 0;
}
