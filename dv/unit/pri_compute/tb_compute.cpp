// =============================================================================
// tb_compute.cpp : compute-cluster testbench against OpenSSL BIGNUM
// =============================================================================

#include <openssl/bn.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_compute.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr int kLanes = 4;
constexpr int kWindowWords = 1024;
constexpr int kMinWords = 3;
constexpr int kWidthRegister = 4;
constexpr int kFixedRegions = 8;
constexpr uint64_t kSweepTimeout = 2000;
constexpr uint64_t kTransferTimeout = 20000;
constexpr uint64_t kJobTimeout = 6000000;  // cycles from start to done
constexpr uint64_t kDefaultSeed = 0x636f6d70;

enum Opcode : uint8_t {
  kRsaPub = 0x01,
  kRsaCrt = 0x02,
  kModMul = 0x20,
  kModExp = 0x21,
  kModInv = 0x22,
  kModRed = 0x23,
};

enum Status : uint8_t {
  kOk = 0x00,
  kZeroModulus = 0x10,
  kEvenModulus = 0x11,
  kOperandRange = 0x13,
  kZeroExponent = 0x14,
  kBadOpcode = 0x1e,
  kModulusLength = 0x22,
  kNotInvertible = 0x23,
};

enum Region { kRegN = 0, kRegA = 1, kRegB = 2, kRegRes = 6 };

using Words = std::vector<uint64_t>;

// =============================================================================
// BIGNUM helpers
// =============================================================================

struct BnDeleter {
  void operator()(BIGNUM *bn) const { BN_free(bn); }
};
using Bn = std::unique_ptr<BIGNUM, BnDeleter>;

Bn bn_new() { return Bn(BN_new()); }
Bn bn_copy(const BIGNUM *bn) { return Bn(BN_dup(bn)); }

Bn bn_from_words(const Words &words) {
  std::vector<unsigned char> bytes(words.size() * 8);
  for (size_t i = 0; i < words.size(); i++) {
    for (int b = 0; b < 8; b++) bytes[i * 8 + b] = uint8_t(words[i] >> (8 * b));
  }
  return Bn(BN_lebin2bn(bytes.data(), int(bytes.size()), nullptr));
}

Words bn_to_words(const BIGNUM *bn, int count) {
  std::vector<unsigned char> bytes(size_t(count) * 8);
  if (BN_bn2lebinpad(bn, bytes.data(), int(bytes.size())) < 0) {
    printf("FAIL test-pri_compute: operand does not fit %d words\n", count);
    exit(1);
  }
  Words words(count, 0);
  for (int i = 0; i < count; i++) {
    for (int b = 0; b < 8; b++) words[i] |= uint64_t(bytes[i * 8 + b]) << (8 * b);
  }
  return words;
}

std::string bn_hex(const BIGNUM *bn) {
  char *text = BN_bn2hex(bn);
  std::string result(text);
  OPENSSL_free(text);
  return result;
}

// Sizes and widths as the job pipeline derives them
int words_of(int bits) {
  int words = (bits + 63) / 64;
  return words < kMinWords ? kMinWords : words;
}
int pad4(int words) { return (words + 3) & ~3; }
int max_width(int words) {
  int width = 2;
  for (int candidate = 2; candidate <= 6; candidate++) {
    if ((kFixedRegions + (1 << (candidate - 1))) * pad4(words) <= kWindowWords) width = candidate;
  }
  return width;
}
int effective_width(int reg, int words) {
  int width = reg < 2 ? 2 : (reg > 6 ? 6 : reg);
  return width < max_width(words) ? width : max_width(words);
}
int region_base(int window, int region, int words) {
  return window * kWindowWords + region * pad4(words);
}

// =============================================================================
// Testbench
// =============================================================================

struct Job {
  std::string name;
  int opcode = kModMul;
  int size_bits = 1024;
  int width_register = kWidthRegister;
  int window = 0;
  Bn n, a, b;
  int expected_status = kOk;
  Bn expected;
};

struct Bench {
  VerilatedContext *context;
  Vtb_compute *top;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t job_timeout = kJobTimeout;
  std::string failure;
  int jobs_run = 0;
  int jobs_passed = 0;
  std::vector<std::string> failed_jobs;
  std::deque<int> read_addr[kLanes];
  std::vector<std::pair<int, uint64_t>> read_data;

  Bench(VerilatedContext *ctx, uint64_t seed) : context(ctx), top(new Vtb_compute(ctx)), rng(seed) {}
  ~Bench() {
    top->final();
    delete top;
  }

  void fail(const std::string &reason) {
    if (failure.empty()) failure = reason;
  }

  static void set_word(VlWide<8> &wide, int lane, uint64_t value) {
    wide[2 * lane] = uint32_t(value);
    wide[2 * lane + 1] = uint32_t(value >> 32);
  }
  static uint64_t get_word(const VlWide<8> &wide, int lane) {
    return uint64_t(wide[2 * lane]) | (uint64_t(wide[2 * lane + 1]) << 32);
  }

  void step() {
    top->clk_i = 0;
    top->eval();
    if (top->rst_ni && !top->state_ok_o) fail("complement state copy mismatch");
    top->clk_i = 1;
    top->eval();
    context->timeInc(1);
    cycle++;
    for (int lane = 0; lane < kLanes; lane++) {
      if ((top->dma_rvalid_o >> lane) & 1) {
        if (read_addr[lane].empty()) {
          fail("read data without a read");
          continue;
        }
        read_data.push_back({read_addr[lane].front(), get_word(top->dma_rdata_o, lane)});
        read_addr[lane].pop_front();
      }
    }
    if (context->gotError()) fail("assertion failed in the design");
  }

  void reset() {
    top->rst_ni = 0;
    top->start_i = 0;
    top->halt_i = 0;
    top->compute_active_i = 0;
    top->dma_valid_i = 0;
    for (int i = 0; i < 4; i++) step();
    top->rst_ni = 1;
    uint64_t start = cycle;
    while (!top->sweep_done_o) {
      step();
      if (cycle - start > kSweepTimeout) {
        fail("watchdog: reset sweep not done");
        return;
      }
    }
  }

  // Load-side transfer: one word per lane per cycle, repeated until granted
  void transfer(int addr, Words *words, bool write) {
    std::deque<int> todo[kLanes];
    for (size_t i = 0; i < words->size(); i++) todo[(addr + i) & 3].push_back(int(i));
    read_data.clear();
    uint64_t start = cycle;
    while (true) {
      bool any = false;
      top->dma_valid_i = 0;
      top->dma_write_i = 0;
      uint64_t addresses = 0;
      for (int lane = 0; lane < kLanes; lane++) {
        if (todo[lane].empty()) continue;
        any = true;
        int index = todo[lane].front();
        top->dma_valid_i |= 1u << lane;
        if (write) top->dma_write_i |= 1u << lane;
        addresses |= uint64_t(addr + index) << (11 * lane);
        set_word(top->dma_wdata_i, lane, write ? (*words)[index] : 0);
      }
      top->dma_addr_i = addresses;
      if (!any) break;
      top->clk_i = 0;
      top->eval();
      uint32_t grant = top->dma_gnt_o;
      for (int lane = 0; lane < kLanes; lane++) {
        if ((grant >> lane) & 1) {
          if (!write) read_addr[lane].push_back(addr + todo[lane].front());
          todo[lane].pop_front();
        }
      }
      step();
      if (cycle - start > kTransferTimeout) {
        fail("watchdog: operand transfer not granted");
        break;
      }
    }
    top->dma_valid_i = 0;
    for (int i = 0; i < 4; i++) step();
    if (!write) {
      for (auto &item : read_data) (*words)[item.first - addr] = item.second;
      if (read_data.size() != words->size()) fail("read-back lost words");
    }
  }

  void write_words(int addr, Words words) { transfer(addr, &words, true); }
  Words read_words(int addr, int count) {
    Words words(count, 0);
    transfer(addr, &words, false);
    return words;
  }

  // Load operands as the load stage does, run the job and check it
  uint64_t run(const Job &job) {
    jobs_run++;
    int s = words_of(job.size_bits);
    int window = job.window;
    write_words(region_base(window, kRegN, s), bn_to_words(job.n.get(), s));
    int in1_words = job.opcode == kModRed ? 2 * s : s;
    write_words(region_base(window, kRegA, s), bn_to_words(job.a.get(), in1_words));
    if (job.opcode != kModRed && job.opcode != kModInv) {
      write_words(region_base(window, kRegB, s), bn_to_words(job.b.get(), s));
    }
    Words poison(s);
    for (auto &word : poison) word = rng();
    write_words(region_base(window, kRegRes, s), poison);

    top->job_opcode_i = job.opcode;
    top->job_size_bits_i = job.size_bits;
    top->job_words_i = s;
    top->job_width_i = effective_width(job.width_register, s);
    top->job_window_i = window;
    top->job_in0_bits_i = BN_num_bits(job.n.get());
    top->job_in1_bits_i = BN_num_bits(job.a.get());
    top->job_in2_bits_i = job.b ? BN_num_bits(job.b.get()) : 0;
    top->compute_active_i = 1;
    top->start_i = 1;
    step();
    top->start_i = 0;
    uint64_t start = cycle - 1;
    bool done = false;
    int status = -1;
    bool range_checked = false, range_ok = false;
    while (cycle - start < job_timeout && failure.empty()) {
      top->clk_i = 0;
      top->eval();
      if (top->fault_o) fail(job.name + ": fault raised by the array or operand memory");
      if (top->done_valid_o) {
        done = true;
        status = top->done_status_o;
        range_checked = top->done_range_checked_o;
        range_ok = top->done_range_ok_o;
        step();
        break;
      }
      step();
    }
    uint64_t cycles = cycle - start;
    top->compute_active_i = 0;
    step();
    if (!done) {
      fail(job.name + ": watchdog, no done within " + std::to_string(job_timeout) + " cycles");
      return cycles;
    }
    std::string verdict;
    if (status != job.expected_status) {
      char text[120];
      snprintf(text, sizeof text, "status 0x%02x, expected 0x%02x", status, job.expected_status);
      verdict = text;
    } else if (job.expected_status == kOk) {
      Bn result = bn_from_words(read_words(region_base(window, kRegRes, s), s));
      if (!range_checked || !range_ok) {
        verdict = "range check not reported as passed";
      } else if (BN_cmp(result.get(), job.expected.get()) != 0) {
        verdict = "result " + bn_hex(result.get()) + ", expected " + bn_hex(job.expected.get());
      }
    } else if (range_checked) {
      verdict = "range check reported for a failed job";
    }
    if (!verdict.empty()) {
      failed_jobs.push_back(job.name + ": " + verdict);
      printf("  %-44s FAIL %s\n", job.name.c_str(), verdict.substr(0, 200).c_str());
      if (job.expected_status == kOk && status == kOk) diagnose(job);
    } else {
      jobs_passed++;
      printf("  %-44s ok, %llu cycles\n", job.name.c_str(), (unsigned long long)cycles);
    }
    return cycles;
  }

  // Compare the intermediate regions a failed job leaves behind with their
  // reference values, to tell which step went wrong
  void diagnose(const Job &job) {
    int s = words_of(job.size_bits);
    BN_CTX *bn_ctx = BN_CTX_new();
    Bn r2 = bn_new();
    BN_set_bit(r2.get(), 128 * s);
    BN_nnmod(r2.get(), r2.get(), job.n.get(), bn_ctx);
    Bn seen_r2 = bn_from_words(read_words(region_base(job.window, 3, s), s));
    Bn seen_one = bn_from_words(read_words(region_base(job.window, 7, s), s));
    printf("    R^2 mod N %s, one %s\n", BN_cmp(r2.get(), seen_r2.get()) ? "wrong" : "right",
           BN_is_one(seen_one.get()) ? "right" : "wrong");
    if (job.opcode == kModMul) {
      Bn entered = bn_new(), r = bn_new();
      BN_set_bit(r.get(), 64 * s);
      BN_mod_mul(entered.get(), job.a.get(), r.get(), job.n.get(), bn_ctx);
      Bn seen = bn_from_words(read_words(region_base(job.window, 5, s), s));
      printf("    a R mod N %s\n", BN_cmp(entered.get(), seen.get()) ? "wrong" : "right");
    }
    BN_CTX_free(bn_ctx);
  }

  // ===========================================================================
  // Operands
  // ===========================================================================

  Bn random_bits(int bits, bool top, bool odd) {
    int words = (bits + 63) / 64;
    Words value(words);
    for (auto &word : value) word = rng();
    int spare = words * 64 - bits;
    if (spare) value[words - 1] &= ~0ull >> spare;
    if (top) value[(bits - 1) / 64] |= 1ull << ((bits - 1) % 64);
    if (odd) value[0] |= 1;
    return bn_from_words(value);
  }

  Bn random_below(const BIGNUM *bound) {
    Bn value = random_bits(BN_num_bits(bound) + 32, false, false);
    BN_CTX *bn_ctx = BN_CTX_new();
    BN_nnmod(value.get(), value.get(), bound, bn_ctx);
    BN_CTX_free(bn_ctx);
    return value;
  }

  // The first prime at or above a seeded random start, so the run repeats
  Bn prime(int bits) {
    Bn value = random_bits(bits, true, true);
    BN_CTX *bn_ctx = BN_CTX_new();
    while (BN_check_prime(value.get(), bn_ctx, nullptr) != 1) BN_add_word(value.get(), 2);
    BN_CTX_free(bn_ctx);
    return value;
  }
};

Bn mod_exp(const BIGNUM *a, const BIGNUM *e, const BIGNUM *n) {
  Bn result = bn_new();
  BN_CTX *bn_ctx = BN_CTX_new();
  BN_mod_exp(result.get(), a, e, n, bn_ctx);
  BN_CTX_free(bn_ctx);
  return result;
}

Bn word_value(uint64_t value) {
  Bn result = bn_new();
  BN_set_word(result.get(), value);
  return result;
}

// =============================================================================
// Jobs
// =============================================================================

void rsa_pub(Bench &bench, int bits, const char *label, Bn e, bool measure) {
  Job job;
  job.opcode = kRsaPub;
  job.size_bits = bits;
  job.n = bench.random_bits(bits, true, true);
  job.a = bench.random_below(job.n.get());
  job.b = std::move(e);
  job.expected = mod_exp(job.a.get(), job.b.get(), job.n.get());
  job.name = "RSA_PUB " + std::to_string(bits) + " e = " + label;
  job.window = int(bench.rng() & 1);
  uint64_t cycles = bench.run(job);
  if (measure) {
    printf("MEASURE pri_compute RSA_PUB-%d e=%s compute cycles %llu\n", bits, label,
           (unsigned long long)cycles);
  }
}

void mod_mul(Bench &bench, int bits) {
  Job job;
  job.opcode = kModMul;
  job.size_bits = bits;
  job.n = bench.random_bits(bits, true, true);
  job.a = bench.random_below(job.n.get());
  job.b = bench.random_below(job.n.get());
  job.expected = bn_new();
  BN_CTX *bn_ctx = BN_CTX_new();
  BN_mod_mul(job.expected.get(), job.a.get(), job.b.get(), job.n.get(), bn_ctx);
  BN_CTX_free(bn_ctx);
  job.name = "MOD_MUL " + std::to_string(bits);
  bench.run(job);
}

void mod_exp_job(Bench &bench, int bits, int exponent_bits, int width_register) {
  Job job;
  job.opcode = kModExp;
  job.size_bits = bits;
  job.width_register = width_register;
  job.n = bench.random_bits(bits, true, true);
  job.a = bench.random_below(job.n.get());
  job.b = bench.random_bits(exponent_bits, true, false);
  job.expected = mod_exp(job.a.get(), job.b.get(), job.n.get());
  job.name = "MOD_EXP " + std::to_string(bits) + " e of " + std::to_string(exponent_bits) +
             " bits, width register " + std::to_string(width_register);
  bench.run(job);
}

void mod_inv(Bench &bench, int bits) {
  Job job;
  job.opcode = kModInv;
  job.size_bits = bits;
  job.n = bench.prime(bits);
  job.a = bench.random_below(job.n.get());
  if (BN_is_zero(job.a.get())) BN_one(job.a.get());
  job.expected = bn_new();
  BN_CTX *bn_ctx = BN_CTX_new();
  BN_mod_inverse(job.expected.get(), job.a.get(), job.n.get(), bn_ctx);
  BN_CTX_free(bn_ctx);
  job.name = "MOD_INV " + std::to_string(bits);
  bench.run(job);
}

// N = 2^(bits-1) + 1 makes N - 2 one bit shorter than N
void mod_inv_short_exponent(Bench &bench, int bits) {
  Job job;
  job.opcode = kModInv;
  job.size_bits = bits;
  job.n = bn_new();
  BN_set_bit(job.n.get(), bits - 1);
  BN_add_word(job.n.get(), 1);
  job.a = bench.random_below(job.n.get());
  Bn exponent = bn_copy(job.n.get());
  BN_sub_word(exponent.get(), 2);
  job.expected = mod_exp(job.a.get(), exponent.get(), job.n.get());
  job.name = "MOD_INV " + std::to_string(bits) + " N = 2^" + std::to_string(bits - 1) + " + 1";
  bench.run(job);
}

void mod_red(Bench &bench, int bits, bool full) {
  Job job;
  job.opcode = kModRed;
  job.size_bits = bits;
  job.n = bench.random_bits(bits, true, true);
  int s = words_of(bits);
  job.a = full ? bench.random_bits(128 * s, true, false) : bench.random_bits(2 * bits, true, false);
  job.expected = bn_new();
  BN_CTX *bn_ctx = BN_CTX_new();
  BN_nnmod(job.expected.get(), job.a.get(), job.n.get(), bn_ctx);
  BN_CTX_free(bn_ctx);
  job.name = "MOD_RED " + std::to_string(bits) + (full ? " x of 2s words" : " x of 2 size bits");
  bench.run(job);
}

// Input checks, one job per code, and the order between two failing checks
void input_errors(Bench &bench) {
  const int bits = 1024;
  auto base = [&](int opcode) {
    Job job;
    job.opcode = opcode;
    job.size_bits = bits;
    job.n = bench.random_bits(bits, true, true);
    job.a = bench.random_below(job.n.get());
    job.b = bench.random_below(job.n.get());
    return job;
  };

  Job zero = base(kModMul);
  BN_zero(zero.n.get());
  zero.expected_status = kZeroModulus;
  zero.name = "MOD_MUL N = 0";
  bench.run(zero);

  Job even = base(kRsaPub);
  BN_clear_bit(even.n.get(), 0);
  BN_copy(even.a.get(), even.n.get());
  even.expected_status = kEvenModulus;
  even.name = "RSA_PUB N even, m = N";
  bench.run(even);

  Job length = base(kModExp);
  length.n = bench.random_bits(bits - 8, true, true);
  length.a = bench.random_below(length.n.get());
  length.expected_status = kModulusLength;
  length.name = "MOD_EXP N shorter than the size";
  bench.run(length);

  Job pub = base(kRsaPub);
  BN_copy(pub.a.get(), pub.n.get());
  BN_zero(pub.b.get());
  pub.expected_status = kOperandRange;
  pub.name = "RSA_PUB m = N, e = 0";
  bench.run(pub);

  Job mul_a = base(kModMul);
  BN_add(mul_a.a.get(), mul_a.n.get(), BN_value_one());
  mul_a.expected_status = kOperandRange;
  mul_a.name = "MOD_MUL a = N + 1";
  bench.run(mul_a);

  Job mul_b = base(kModMul);
  BN_copy(mul_b.b.get(), mul_b.n.get());
  mul_b.expected_status = kOperandRange;
  mul_b.name = "MOD_MUL b = N";
  bench.run(mul_b);

  Job exp_a = base(kModExp);
  BN_copy(exp_a.a.get(), exp_a.n.get());
  exp_a.expected_status = kOperandRange;
  exp_a.name = "MOD_EXP a = N";
  bench.run(exp_a);

  Job inv_a = base(kModInv);
  BN_copy(inv_a.a.get(), inv_a.n.get());
  inv_a.expected_status = kOperandRange;
  inv_a.name = "MOD_INV a = N";
  bench.run(inv_a);

  Job pub_e = base(kRsaPub);
  BN_zero(pub_e.b.get());
  pub_e.expected_status = kZeroExponent;
  pub_e.name = "RSA_PUB e = 0";
  bench.run(pub_e);

  Job exp_e = base(kModExp);
  BN_zero(exp_e.b.get());
  exp_e.expected_status = kZeroExponent;
  exp_e.name = "MOD_EXP e = 0";
  bench.run(exp_e);

  Job inv_zero = base(kModInv);
  BN_zero(inv_zero.a.get());
  inv_zero.expected_status = kNotInvertible;
  inv_zero.name = "MOD_INV a = 0";
  bench.run(inv_zero);

  Job opcode = base(kRsaCrt);
  opcode.expected_status = kBadOpcode;
  opcode.name = "RSA_CRT refused by this sequencer";
  bench.run(opcode);
}

// Halt during an exponentiation: no done, every unit idle, and the next job
// runs normally
void halt_job(Bench &bench) {
  for (int delay : {20, 400, 3000}) {
    int bits = 1024;
    int s = words_of(bits);
    Bn n = bench.random_bits(bits, true, true);
    Bn a = bench.random_below(n.get());
    Bn e = bench.random_bits(bits, true, false);
    bench.write_words(region_base(0, kRegN, s), bn_to_words(n.get(), s));
    bench.write_words(region_base(0, kRegA, s), bn_to_words(a.get(), s));
    bench.write_words(region_base(0, kRegB, s), bn_to_words(e.get(), s));
    bench.top->job_opcode_i = kModExp;
    bench.top->job_size_bits_i = bits;
    bench.top->job_words_i = s;
    bench.top->job_width_i = effective_width(kWidthRegister, s);
    bench.top->job_window_i = 0;
    bench.top->job_in0_bits_i = BN_num_bits(n.get());
    bench.top->job_in1_bits_i = BN_num_bits(a.get());
    bench.top->job_in2_bits_i = BN_num_bits(e.get());
    bench.top->compute_active_i = 1;
    bench.top->start_i = 1;
    bench.step();
    bench.top->start_i = 0;
    for (int i = 0; i < delay; i++) bench.step();
    bench.top->halt_i = 1;
    int waited = 0;
    bool done_seen = false;
    while (bench.top->idle_o != 0xf) {
      bench.step();
      if (bench.top->done_valid_o) done_seen = true;
      if (++waited > 2000) break;
    }
    bench.jobs_run++;
    std::string name = "MOD_EXP 1024 halted after " + std::to_string(delay) + " cycles";
    if (bench.top->idle_o != 0xf || done_seen) {
      std::string verdict = done_seen ? "done pulsed after halt" : "units not idle 2000 cycles after halt";
      bench.failed_jobs.push_back(name + ": " + verdict);
      printf("  %-44s FAIL %s\n", name.c_str(), verdict.c_str());
    } else {
      bench.jobs_passed++;
      printf("  %-44s ok, idle after %d cycles\n", name.c_str(), waited);
    }
    bench.top->halt_i = 0;
    bench.top->compute_active_i = 0;
    for (int i = 0; i < 4; i++) bench.step();
    mod_mul(bench, 1024);
  }
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  uint64_t seed = kDefaultSeed;
  std::string steps;
  uint64_t job_timeout = kJobTimeout;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6), nullptr, 0);
    if (arg.rfind("+steps=", 0) == 0) steps = "," + arg.substr(7) + ",";
    if (arg.rfind("+job_timeout=", 0) == 0) job_timeout = std::stoull(arg.substr(13));
  }
  printf("pri_compute testbench, seed 0x%llx\n", (unsigned long long)seed);

  Bench bench(context.get(), seed);
  bench.job_timeout = job_timeout;
  bench.reset();

  // +steps= runs only the named steps, spaces in a name written as '_'
  auto step = [&](const char *name, auto body) {
    if (!bench.failure.empty()) return;
    std::string key = name;
    std::replace(key.begin(), key.end(), ' ', '_');
    if (!steps.empty() && steps.find("," + key + ",") == std::string::npos) return;
    printf("%s\n", name);
    body();
  };
  step("RSA_PUB", [&] {
    rsa_pub(bench, 1024, "3", word_value(3), false);
    rsa_pub(bench, 1024, "65537", word_value(65537), false);
    rsa_pub(bench, 2048, "3", word_value(3), false);
    rsa_pub(bench, 2048, "65537", word_value(65537), true);
  });
  step("RSA_PUB random", [&] {
    rsa_pub(bench, 1024, "random 1024 bits", bench.random_bits(1024, true, true), false);
    rsa_pub(bench, 2048, "random 2048 bits", bench.random_bits(2048, true, true), false);
  });
  step("MOD_MUL", [&] {
    for (int bits : {129, 192, 256, 300, 521, 1024, 2048, 3072, 4096}) mod_mul(bench, bits);
  });
  step("MOD_EXP", [&] {
    mod_exp_job(bench, 129, 129, 2);
    mod_exp_job(bench, 256, 256, 6);
    mod_exp_job(bench, 521, 64, 3);
    mod_exp_job(bench, 1024, 1, 4);
    mod_exp_job(bench, 1024, 17, 5);
    mod_exp_job(bench, 4096, 20, 6);
  });
  step("MOD_INV", [&] {
    for (int bits : {129, 256, 521}) mod_inv(bench, bits);
    mod_inv_short_exponent(bench, 256);
  });
  step("MOD_RED", [&] {
    for (int bits : {129, 200, 256, 300, 1024, 4096}) mod_red(bench, bits, bits % 2 == 0);
    mod_red(bench, 300, true);
  });
  step("Input errors", [&] { input_errors(bench); });
  step("Halt", [&] { halt_job(bench); });

  printf("%d of %d jobs passed, %llu cycles\n", bench.jobs_passed, bench.jobs_run,
         (unsigned long long)bench.cycle);
  if (bench.jobs_run == 0) {
    printf("FAIL test-pri_compute: no job ran, steps '%s'\n", steps.c_str());
    return 1;
  }
  if (!bench.failure.empty()) {
    printf("FAIL test-pri_compute: %s\n", bench.failure.c_str());
    return 1;
  }
  if (!bench.failed_jobs.empty()) {
    printf("FAIL test-pri_compute: %zu jobs failed, first: %s\n", bench.failed_jobs.size(),
           bench.failed_jobs.front().substr(0, 300).c_str());
    return 1;
  }
  printf("PASS test-pri_compute\n");
  return 0;
}
