// =============================================================================
// tb_mont_small.cpp : narrow-digit core, exhaustive small moduli
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>

#include "Vtb_mont_small.h"
#include "verilated.h"

#ifndef BLOCK_DIGITS
#error "BLOCK_DIGITS must be defined"
#endif
#ifndef MAX_DIGITS
#error "MAX_DIGITS must be defined"
#endif

namespace {

constexpr int kDigitW = 4;
constexpr uint64_t kWatchdog = 2000;  // cycles per core operation
constexpr int kSelA = 0, kSelB = 1, kSelN = 3;
constexpr int kOpNprime = 0, kOpProduct = 1;

// A * B * 2^(-4s) mod N by plain integer arithmetic
uint64_t inverse_mod(uint64_t value, uint64_t modulus) {
  int64_t t = 0, new_t = 1;
  int64_t r = static_cast<int64_t>(modulus), new_r = static_cast<int64_t>(value % modulus);
  while (new_r != 0) {
    int64_t q = r / new_r;
    int64_t tmp = t - q * new_t;
    t = new_t;
    new_t = tmp;
    tmp = r - q * new_r;
    r = new_r;
    new_r = tmp;
  }
  if (r != 1) return 0;
  if (t < 0) t += static_cast<int64_t>(modulus);
  return static_cast<uint64_t>(t);
}

uint64_t mont_ref(uint64_t a, uint64_t b, uint64_t n, int s) {
  uint64_t r = (uint64_t{1} << (kDigitW * s)) % n;
  uint64_t r_inv = inverse_mod(r, n);
  return static_cast<uint64_t>((static_cast<unsigned __int128>((a * b) % n) * r_inv) % n);
}

class Harness {
 public:
  Harness() {
    dut_ = std::make_unique<Vtb_mont_small>();
    dut_->clear_i = 0;
    dut_->start_i = 0;
    dut_->write_valid_i = 0;
    dut_->rst_ni = 1;
    dut_->clk_i = 0;
    dut_->eval();
    dut_->rst_ni = 0;
    for (int i = 0; i < 4; ++i) step();
    dut_->rst_ni = 1;
    step();
  }
  ~Harness() { dut_->final(); }

  void step() {
    dut_->clk_i = 0;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    ++cycles_;
  }

  void write(int sel, uint64_t value, int s) {
    for (int i = 0; i < s; ++i) {
      dut_->write_valid_i = 1;
      dut_->write_sel_i = sel;
      dut_->write_index_i = i;
      dut_->write_data_i = (value >> (kDigitW * i)) & 0xf;
      step();
    }
    dut_->write_valid_i = 0;
  }

  // Returns false on a watchdog expiry
  bool run(int op, int s, uint64_t* result) {
    dut_->op_i = op;
    dut_->words_i = s;
    dut_->start_i = 1;
    step();
    dut_->start_i = 0;
    for (uint64_t i = 0; i < kWatchdog; ++i) {
      step();
      if (dut_->done_o) {
        uint64_t value = 0;
        for (int k = 0; k < MAX_DIGITS; ++k) {
          value |= static_cast<uint64_t>((dut_->result_o >> (kDigitW * k)) & 0xf) << (kDigitW * k);
        }
        *result = value;
        step();
        return true;
      }
    }
    return false;
  }

  void clear() {
    dut_->clear_i = 1;
    step();
    dut_->clear_i = 0;
    for (uint64_t i = 0; i < kWatchdog && dut_->busy_o; ++i) step();
  }

  uint64_t cycles() const { return cycles_; }

 private:
  std::unique_ptr<Vtb_mont_small> dut_;
  uint64_t cycles_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  uint64_t seed = 1;
  if (seed_arg && *seed_arg) seed = std::strtoull(seed_arg + 6, nullptr, 0);
  std::mt19937_64 rng(seed);
  char name[64];
  std::snprintf(name, sizeof name, "test-pri_mont small K=%d", BLOCK_DIGITS);
  std::printf("seed %llu, 4-bit digits, blocks of %d, up to %d digits\n",
              static_cast<unsigned long long>(seed), BLOCK_DIGITS, MAX_DIGITS);

  Harness h;
  int errors = 0;
  long products = 0;
  long moduli = 0;

  // Every modulus of the exhaustive size, a random sample of the others
  const int exhaustive = BLOCK_DIGITS == 2 ? 3 : 5;
  for (int s = 3; s <= MAX_DIGITS && errors < 10; ++s) {
    uint64_t low = uint64_t{1} << (kDigitW * (s - 1));
    uint64_t high = uint64_t{1} << (kDigitW * s);
    long count = (s == exhaustive && s <= 3) ? static_cast<long>((high - low) / 2) : 600;
    for (long index = 0; index < count && errors < 10; ++index) {
      uint64_t n = (s == exhaustive && s <= 3) ? low + 1 + 2 * static_cast<uint64_t>(index)
                                                : ((low + rng() % (high - low)) | 1);
      h.write(kSelN, n, s);
      uint64_t unused = 0;
      if (!h.run(kOpNprime, s, &unused)) {
        std::printf("ERROR: N' watchdog for N=%llx\n", static_cast<unsigned long long>(n));
        ++errors;
        continue;
      }
      ++moduli;
      uint64_t pairs[6][2] = {{n - 1, n - 1}, {0, n - 1}, {1, 1}, {rng() % n, rng() % n},
                              {rng() % n, n - 1}, {rng() % n, rng() % n}};
      for (auto& pair : pairs) {
        h.write(kSelA, pair[0], s);
        h.write(kSelB, pair[1], s);
        uint64_t got = 0;
        if (!h.run(kOpProduct, s, &got)) {
          std::printf("ERROR: product watchdog N=%llx\n", static_cast<unsigned long long>(n));
          ++errors;
          continue;
        }
        uint64_t want = mont_ref(pair[0], pair[1], n, s);
        if (got != want || got >= n) {
          std::printf("ERROR: s=%d N=%llx A=%llx B=%llx expected %llx got %llx\n", s,
                      static_cast<unsigned long long>(n), static_cast<unsigned long long>(pair[0]),
                      static_cast<unsigned long long>(pair[1]),
                      static_cast<unsigned long long>(want), static_cast<unsigned long long>(got));
          ++errors;
        }
        ++products;
      }
      if (index == count / 2) h.clear();
    }
    if (s == exhaustive && s > 3) {
      std::printf("note: s=%d sampled, not exhaustive\n", s);
    }
  }

  std::printf("%ld moduli, %ld products in %llu cycles\n", moduli, products,
              static_cast<unsigned long long>(h.cycles()));
  if (errors) {
    std::printf("FAIL %s: %d errors\n", name, errors);
    return 1;
  }
  std::printf("PASS %s\n", name);
  return 0;
}
