// =============================================================================
// tb_pri_mont_quotient.cpp : block quotient and low-sum testbench
// =============================================================================

#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpri_mont_quotient.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr unsigned kDigits = BLOCK_DIGITS;
constexpr unsigned kFirst = FIRST_PRODUCTS;
constexpr unsigned kProducts = kDigits * (kDigits + 1) / 2;
constexpr unsigned kLate = kProducts - kFirst;
constexpr unsigned kSumLatency = 2;
constexpr unsigned kResultLatency = 3;
constexpr uint64_t kDefaultSeed = 20261221;
constexpr unsigned kDefaultCycles = 100000;

using u128 = unsigned __int128;
using Block = std::array<uint64_t, kDigits>;

// =============================================================================
// Block arithmetic modulo 2^(64 kDigits)
// =============================================================================

Block add(const Block& x, const Block& y) {
  Block sum{};
  unsigned carry = 0;
  for (unsigned k = 0; k < kDigits; ++k) {
    u128 word = u128(x[k]) + y[k] + carry;
    sum[k] = uint64_t(word);
    carry = unsigned(word >> 64);
  }
  return sum;
}

// Low block of x * y + addend, by schoolbook rows
Block low_product(const Block& x, const Block& y, const Block& addend) {
  Block result = addend;
  for (unsigned i = 0; i < kDigits; ++i) {
    Block row{};
    uint64_t carry = 0;
    for (unsigned j = 0; i + j < kDigits; ++j) {
      u128 word = u128(x[j]) * y[i] + carry;
      row[i + j] = uint64_t(word);
      carry = uint64_t(word >> 64);
    }
    result = add(result, row);
  }
  return result;
}

// Digit pair of partial product l: the first factor's digit counts up, and
// for each of them the second factor's digits that stay inside the block
std::pair<unsigned, unsigned> pair_of(unsigned index) {
  unsigned count = 0;
  for (unsigned a = 0; a < kDigits; ++a) {
    for (unsigned b = 0; b < kDigits - a; ++b) {
      if (count == index) return {a, b};
      ++count;
    }
  }
  return {0, 0};
}

// =============================================================================
// Stimulus
// =============================================================================

uint64_t random_digit(std::mt19937_64& rng) {
  switch (rng() % 8) {
    case 0: return ~uint64_t(0);
    case 1: return 0;
    case 2: return uint64_t(1) << (rng() % 64);
    case 3: return ~uint64_t(0) << (rng() % 64);
    default: return rng();
  }
}

Block random_block(std::mt19937_64& rng) {
  Block block{};
  bool ones = rng() % 8 == 0;
  for (auto& digit : block) digit = ones ? ~uint64_t(0) : random_digit(rng);
  return block;
}

template <typename Wide>
void set_wide(Wide& port, const uint64_t* words, unsigned count) {
  for (unsigned k = 0; k < count; ++k) {
    port[2 * k] = uint32_t(words[k]);
    port[2 * k + 1] = uint32_t(words[k] >> 32);
  }
}

// A block of one digit is a plain 64-bit port
void set_wide(uint64_t& port, const uint64_t* words, unsigned) { port = words[0]; }

Block get_block(const uint64_t& port) {
  Block block{};
  block[0] = port;
  return block;
}

template <typename Wide>
Block get_block(const Wide& port) {
  Block block{};
  for (unsigned k = 0; k < kDigits; ++k) {
    block[k] = uint64_t(port[2 * k]) | uint64_t(port[2 * k + 1]) << 32;
  }
  return block;
}

void set_product(Vpri_mont_quotient& dut, unsigned index, u128 product) {
  uint64_t words[2] = {uint64_t(product), uint64_t(product >> 64)};
  if (index < kFirst) {
    set_wide(dut.prod_i[index], words, 2);
  } else {
    set_wide(dut.late_i[index - kFirst], words, 2);
  }
}

struct Expected {
  unsigned due;
  Block value;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  uint64_t seed = kDefaultSeed;
  unsigned cycles = kDefaultCycles;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+cycles=", 0) == 0) cycles = unsigned(std::stoul(arg.substr(8)));
  }
  std::printf("seed %llu, block of %u digits, %u products, %u late\n", (unsigned long long)seed,
              kDigits, kProducts, kLate);
  std::mt19937_64 rng(seed);
  auto dut = std::make_unique<Vpri_mont_quotient>(context.get());

  // Reset from random state, with a falling edge that the model sees
  dut->clk_i = 0;
  dut->rst_ni = 1;
  dut->sum_valid_i = 0;
  dut->prod_valid_i = 0;
  dut->eval();
  dut->rst_ni = 0;
  dut->eval();
  for (unsigned edge = 0; edge < 2; ++edge) {
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
  }
  dut->rst_ni = 1;
  dut->eval();

  // A block product is offered in one cycle and its late products follow in
  // the next, so a new product starts at most every other cycle when some
  // products are late. Low sums may come every cycle.
  std::deque<Expected> sums;
  std::deque<Expected> results;
  Block late_x{};
  Block late_y{};
  bool late_due = false;
  uint64_t sums_checked = 0;
  uint64_t results_checked = 0;
  uint64_t errors = 0;
  unsigned sum_soon_seen = 0;
  unsigned result_soon_seen = 0;

  auto fail = [&](const char* what, unsigned cycle, const Block& got, const Block& want) {
    if (errors < 10) {
      std::printf("cycle %u: %s", cycle, what);
      for (unsigned k = kDigits; k-- > 0;) std::printf(" %016llx", (unsigned long long)got[k]);
      std::printf(", expected");
      for (unsigned k = kDigits; k-- > 0;) std::printf(" %016llx", (unsigned long long)want[k]);
      std::printf("\n");
    }
    ++errors;
  };

  for (unsigned cycle = 0; cycle < cycles + 8; ++cycle) {
    bool active = cycle < cycles;

    // Low sum
    bool sum_valid = active && rng() % 3 != 0;
    Block sum_a = random_block(rng);
    Block sum_b = random_block(rng);
    set_wide(dut->sum_a_i, sum_a.data(), kDigits);
    set_wide(dut->sum_b_i, sum_b.data(), kDigits);
    dut->sum_valid_i = sum_valid;
    if (sum_valid) sums.push_back({cycle + kSumLatency, add(sum_a, sum_b)});

    // Block product: late products of the previous one, then a new one
    for (unsigned l = 0; l < kProducts; ++l) set_product(*dut, l, u128(rng()) << 64 | rng());
    if (late_due) {
      for (unsigned l = kFirst; l < kProducts; ++l) {
        auto [a, b] = pair_of(l);
        set_product(*dut, l, u128(late_x[a]) * late_y[b]);
      }
    }
    bool prod_valid = active && !late_due && rng() % 3 != 0;
    late_due = false;
    dut->prod_valid_i = prod_valid;
    if (prod_valid) {
      Block x = random_block(rng);
      Block y = random_block(rng);
      Block addend{};
      addend[0] = rng() % 2 ? 2 : 0;
      set_wide(dut->addend_i, addend.data(), kDigits);
      for (unsigned l = 0; l < kFirst; ++l) {
        auto [a, b] = pair_of(l);
        set_product(*dut, l, u128(x[a]) * y[b]);
      }
      results.push_back({cycle + kResultLatency, low_product(x, y, addend)});
      late_x = x;
      late_y = y;
      late_due = kLate != 0;
    } else {
      Block junk = random_block(rng);
      set_wide(dut->addend_i, junk.data(), kDigits);
    }

    dut->eval();
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();

    // Outputs after edge cycle + 1; an entry is due when its cycle is reached
    unsigned now = cycle + 1;
    bool sum_due = !sums.empty() && sums.front().due == now;
    bool result_due = !results.empty() && results.front().due == now;
    bool sum_soon_due = !sums.empty() && sums.front().due == now + 1;
    bool result_soon_due = !results.empty() && results.front().due == now + 1;
    if (sum_due && sums.size() > 1 && sums[1].due == now + 1) sum_soon_due = true;
    if (result_due && results.size() > 1 && results[1].due == now + 1) result_soon_due = true;
    if (bool(dut->sum_valid_o) != sum_due) {
      std::printf("cycle %u: sum_valid_o %u, expected %u\n", now, dut->sum_valid_o, sum_due);
      ++errors;
    }
    if (bool(dut->result_valid_o) != result_due) {
      std::printf("cycle %u: result_valid_o %u, expected %u\n", now, dut->result_valid_o,
                  result_due);
      ++errors;
    }
    if (bool(dut->sum_soon_o) != sum_soon_due || bool(dut->result_soon_o) != result_soon_due) {
      std::printf("cycle %u: soon outputs %u %u, expected %u %u\n", now, dut->sum_soon_o,
                  dut->result_soon_o, sum_soon_due, result_soon_due);
      ++errors;
    }
    sum_soon_seen += dut->sum_soon_o;
    result_soon_seen += dut->result_soon_o;
    if (sum_due) {
      Block got = get_block(dut->sum_o);
      if (got != sums.front().value) fail("low sum", now, got, sums.front().value);
      sums.pop_front();
      ++sums_checked;
    }
    if (result_due) {
      Block got = get_block(dut->result_o);
      if (got != results.front().value) fail("block product", now, got, results.front().value);
      results.pop_front();
      ++results_checked;
    }
  }

  std::printf("low sums: %llu checked, block products: %llu checked, %llu errors\n",
              (unsigned long long)sums_checked, (unsigned long long)results_checked,
              (unsigned long long)errors);
  int status = 0;
  if (errors != 0 || !sums.empty() || !results.empty() || sums_checked < cycles / 2 ||
      results_checked < cycles / 4 || sum_soon_seen == 0 || result_soon_seen == 0) {
    std::printf("FAIL pri_mont_quotient (block of %u digits, %u first products)\n", kDigits, kFirst);
    status = 1;
  } else {
    std::printf("PASS pri_mont_quotient (block of %u digits, %u first products)\n", kDigits, kFirst);
  }
  dut->final();
  return status;
}
