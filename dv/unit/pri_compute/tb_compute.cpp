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
  kDh = 0x03,
  kEcdsaSign = 0x10,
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
  kVerifyFail = 0x47,
  kResultRange = 0x48,
};

constexpr int kRandomOffset = 992;

enum Region { kRegN = 0, kRegA = 1, kRegB = 2, kRegRes = 6, kRegTable = 8 };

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

// Width the compute stage builds its table for: the load-stage width limited
// by the significant bits of the exponent scanned (e, or N - 2 for MOD_INV)
int exponent_width(int exponent_bits) {
  if (exponent_bits <= 23) return 2;
  if (exponent_bits <= 79) return 3;
  if (exponent_bits <= 239) return 4;
  if (exponent_bits <= 671) return 5;
  return 6;
}
int table_width(int reg, int words, int exponent_bits) {
  int width = effective_width(reg, words);
  return width < exponent_width(exponent_bits) ? width : exponent_width(exponent_bits);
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

// RSA_CRT key in slot order, or a DH key in p and x
struct PrivateJob {
  std::string name;
  int opcode = kRsaCrt;
  int size_bits = 1024;
  int window = 0;
  Bn p, q, dp, dq, qinv, n, e;  // DH: p and x (in dp)
  Bn input;                      // m or g
  uint64_t random[2] = {0, 0};
  int expected_status = kOk;
  Bn expected;
};

int prime_words_of(int bits) { return ((bits + 1) / 2 + 63) / 64; }

Bn mod_exp(const BIGNUM *a, const BIGNUM *e, const BIGNUM *n);
Bn blinded(const BIGNUM *d, uint64_t r, const BIGNUM *m);

struct Outcome {
  bool done = false;
  int status = -1;
  bool range_checked = false, range_ok = false;
  bool verify_checked = false, verify_ok = false;
  uint64_t cycles = 0;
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
  int max_jobs = 1 << 30;  // +max_jobs= for a short debug run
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
    top->svc_valid_i = 0;
    top->other_cmd_valid_i = 0;
    top->owner_map_i = 0;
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

  // Start a job whose operands are in place and wait for its done
  Outcome execute(const std::string &name, int opcode, int size_bits, int window, int width,
                  int in0_bits, int in1_bits, int in2_bits) {
    Outcome outcome;
    top->job_opcode_i = opcode;
    top->job_size_bits_i = size_bits;
    top->job_words_i = words_of(size_bits);
    top->job_width_i = width;
    top->job_window_i = window;
    top->job_in0_bits_i = in0_bits;
    top->job_in1_bits_i = in1_bits;
    top->job_in2_bits_i = in2_bits;
    top->compute_active_i = 1;
    top->start_i = 1;
    step();
    top->start_i = 0;
    uint64_t start = cycle - 1;
    while (cycle - start < kJobTimeout && failure.empty()) {
      top->clk_i = 0;
      top->eval();
      if (top->fault_o) fail(name + ": fault raised by the array or operand memory");
      if (top->done_valid_o) {
        outcome.done = true;
        outcome.status = top->done_status_o;
        outcome.range_checked = top->done_range_checked_o;
        outcome.range_ok = top->done_range_ok_o;
        outcome.verify_checked = top->done_verify_checked_o;
        outcome.verify_ok = top->done_verify_ok_o;
        step();
        break;
      }
      step();
    }
    outcome.cycles = cycle - start;
    top->compute_active_i = 0;
    step();
    if (!outcome.done) fail(name + ": watchdog, no done within " + std::to_string(kJobTimeout));
    return outcome;
  }

  // RSA_CRT and DH: window as the load stage leaves it, the job, then the
  // status the release gate would give and the result
  // Window as the load stage leaves it; returns the result offset
  int load_private(const PrivateJob &job) {
    int sn = words_of(job.size_bits);
    int sp = prime_words_of(job.size_bits);
    int s_pad = pad4(sn), p_pad = pad4(sp);
    int base = job.window * kWindowWords;
    int result_offset;
    write_words(base, bn_to_words(job.input.get(), s_pad));
    if (job.opcode == kRsaCrt) {
      int key = base + s_pad;
      write_words(key, bn_to_words(job.p.get(), p_pad));
      write_words(key + p_pad, bn_to_words(job.q.get(), p_pad));
      write_words(key + 2 * p_pad, bn_to_words(job.dp.get(), p_pad));
      write_words(key + 3 * p_pad, bn_to_words(job.dq.get(), p_pad));
      write_words(key + 4 * p_pad, bn_to_words(job.qinv.get(), p_pad));
      write_words(key + 5 * p_pad, bn_to_words(job.n.get(), s_pad));
      write_words(key + 5 * p_pad + s_pad, bn_to_words(job.e.get(), 4));
      write_words(base + kRandomOffset, Words{job.random[0], job.random[1]});
      result_offset = 3 * s_pad + 5 * p_pad + 4;
    } else {
      write_words(base + s_pad, bn_to_words(job.p.get(), s_pad));
      write_words(base + 2 * s_pad, bn_to_words(job.dp.get(), s_pad));
      write_words(base + kRandomOffset, Words{job.random[0]});
      result_offset = 7 * s_pad;
    }
    Words poison(sn);
    for (auto &word : poison) word = rng();
    write_words(base + result_offset, poison);
    return result_offset;
  }

  uint64_t run_private(const PrivateJob &job) {
    if (jobs_run >= max_jobs) return 0;
    jobs_run++;
    int sn = words_of(job.size_bits);
    int base = job.window * kWindowWords;
    int result_offset = load_private(job);

    Outcome outcome = execute(job.name, job.opcode, job.size_bits, job.window,
                              effective_width(kWidthRegister, sn), BN_num_bits(job.input.get()),
                              0, 0);
    if (!outcome.done) return outcome.cycles;

    // Release gate: the range outranks the verify
    int status = outcome.status;
    if (status == kOk) {
      if (!outcome.range_checked || !outcome.range_ok) {
        status = kResultRange;
      } else if (!outcome.verify_checked || !outcome.verify_ok) {
        status = kVerifyFail;
      }
    }
    std::string verdict;
    if (status != job.expected_status) {
      char text[120];
      snprintf(text, sizeof text, "status 0x%02x, expected 0x%02x", status, job.expected_status);
      verdict = text;
    } else if (status == kOk) {
      Bn result = bn_from_words(read_words(base + result_offset, sn));
      if (BN_cmp(result.get(), job.expected.get()) != 0) {
        verdict = "result " + bn_hex(result.get()) + ", expected " + bn_hex(job.expected.get());
      }
    } else if (outcome.status != kOk && (outcome.range_checked || outcome.verify_checked)) {
      verdict = "checks reported for a job that failed its input checks";
    }
    if (!verdict.empty()) {
      failed_jobs.push_back(job.name + ": " + verdict);
      printf("  %-44s FAIL %s\n", job.name.c_str(), verdict.substr(0, 200).c_str());
      if (job.opcode == kRsaCrt && job.expected_status == kOk) diagnose_crt(job);
    } else {
      jobs_passed++;
      printf("  %-44s ok, %llu cycles\n", job.name.c_str(), (unsigned long long)outcome.cycles);
    }
    return outcome.cycles;
  }

  // Registers an RSA_CRT job leaves in its window against their reference
  // values, in program order
  void diagnose_crt(const PrivateJob &job) {
    BN_CTX *bn_ctx = BN_CTX_new();
    int sn = words_of(job.size_bits), sp = prime_words_of(job.size_bits);
    int s_pad = pad4(sn), p_pad = pad4(sp), e_pad = pad4(sp + 2);
    int base = job.window * kWindowWords;
    int area = base + 4 * s_pad + 5 * p_pad + 4;
    auto power = [&](int bits, const BIGNUM *m) {
      Bn value = bn_new();
      BN_set_bit(value.get(), bits);
      BN_nnmod(value.get(), value.get(), m, bn_ctx);
      return value;
    };
    auto report = [&](const char *name, int addr, int words, const BIGNUM *expected) {
      Bn seen = bn_from_words(read_words(addr, words));
      printf("    %-28s %s\n", name, BN_cmp(seen.get(), expected) ? "wrong" : "right");
      if (BN_cmp(seen.get(), expected)) {
        printf("      seen     %s\n      expected %s\n", bn_hex(seen.get()).substr(0, 80).c_str(),
               bn_hex(expected).substr(0, 80).c_str());
      }
    };
    Bn r2n = power(128 * sn, job.n.get());
    report("R^2 mod N", base + 2 * s_pad + 5 * p_pad + 4, sn, r2n.get());
    Bn dp = blinded(job.dp.get(), job.random[0], job.p.get());
    Bn dq = blinded(job.dq.get(), job.random[1], job.q.get());
    report("dp blinded", area, sp + 2, dp.get());
    report("dq blinded", area + e_pad, sp + 2, dq.get());
    Bn y = power(256 * sp, job.n.get());
    Bn y_high = bn_new();
    BN_rshift(y_high.get(), y.get(), 64 * sp);
    report("y high", area + 2 * e_pad, sp, y_high.get());
    Bn m_high = bn_new();
    BN_rshift(m_high.get(), job.input.get(), 64 * sp);
    report("m high", area + 3 * e_pad, sp, m_high.get());
    Bn r2p = power(128 * sp, job.p.get());
    report("R^2 mod p", area + 8 * e_pad, sp, r2p.get());
    report("one", area + 9 * e_pad, sp, BN_value_one());
    Bn r2q = power(128 * sp, job.q.get());
    report("R^2 mod q", area + 10 * e_pad, sp, r2q.get());
    Bn rp = power(64 * sp, job.p.get()), rq = power(64 * sp, job.q.get());
    Bn sp_m = mod_exp(job.input.get(), dp.get(), job.p.get());
    Bn sq_m = mod_exp(job.input.get(), dq.get(), job.q.get());
    Bn lp = bn_new(), lq = bn_new();
    BN_mod_mul(lp.get(), sp_m.get(), rp.get(), job.p.get(), bn_ctx);
    BN_mod_mul(lq.get(), sq_m.get(), rq.get(), job.q.get(), bn_ctx);
    report("ladder p R0", area + 11 * e_pad, sp, lp.get());
    report("ladder q R0", area + 13 * e_pad, sp, lq.get());
    BN_CTX_free(bn_ctx);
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

  // The first prime at or above a seeded random start, so the run repeats.
  // With both top bits set the product of two such primes has full length.
  Bn prime(int bits, bool top_two = false) {
    Bn value = random_bits(bits, true, true);
    if (top_two) BN_set_bit(value.get(), bits - 2);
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

// Table entries a job leaves in its window. The region of the largest table
// of the size is poisoned before the job. The first 2^(w-1) entries must
// hold the odd powers a^d R mod N of the width the exponent allows, and the
// rest must keep the poison.
void width_job(Bench &bench, Job job) {
  int s = words_of(job.size_bits);
  int stride = pad4(s);
  int entries = 1 << (max_width(s) - 1);
  int table = region_base(job.window, kRegTable, s);
  Bn exponent = bn_copy(job.opcode == kModInv ? job.n.get() : job.b.get());
  if (job.opcode == kModInv) BN_sub_word(exponent.get(), 2);
  int width = table_width(job.width_register, s, BN_num_bits(exponent.get()));
  job.expected = mod_exp(job.a.get(), exponent.get(), job.n.get());
  job.name += ", width " + std::to_string(width);

  Words poison(size_t(entries) * stride);
  for (auto &word : poison) word = bench.rng();
  bench.write_words(table, poison);
  bench.run(job);
  if (!bench.failure.empty()) return;

  BN_CTX *bn_ctx = BN_CTX_new();
  Bn r = bn_new(), power = bn_new(), square = bn_new();
  BN_set_bit(r.get(), 64 * s);
  BN_mod_mul(power.get(), job.a.get(), r.get(), job.n.get(), bn_ctx);
  BN_mod_sqr(square.get(), job.a.get(), job.n.get(), bn_ctx);
  Words seen = bench.read_words(table, entries * stride);
  std::string verdict;
  for (int entry = 0; entry < entries && verdict.empty(); entry++) {
    Words words(seen.begin() + entry * stride, seen.begin() + (entry + 1) * stride);
    Words kept(poison.begin() + entry * stride, poison.begin() + (entry + 1) * stride);
    if (entry < (1 << (width - 1))) {
      // An entry is s words, and the padding up to the stride is not written
      words.resize(s);
      if (BN_cmp(bn_from_words(words).get(), power.get()) != 0) {
        verdict = "entry " + std::to_string(entry) + " is not a^" + std::to_string(2 * entry + 1) +
                  " R mod N";
      }
    } else if (words != kept) {
      verdict = "entry " + std::to_string(entry) + " written, table wider than width " +
                std::to_string(width);
    }
    BN_mod_mul(power.get(), power.get(), square.get(), job.n.get(), bn_ctx);
  }
  BN_CTX_free(bn_ctx);

  bench.jobs_run++;
  std::string name = job.name + " table";
  if (!verdict.empty()) {
    bench.failed_jobs.push_back(name + ": " + verdict);
    printf("  %-44s FAIL %s\n", name.c_str(), verdict.c_str());
  } else {
    bench.jobs_passed++;
    printf("  %-44s ok, %d of %d entries\n", name.c_str(), 1 << (width - 1), entries);
  }
}

Job width_exp(Bench &bench, int opcode, int bits, int exponent_bits, int width_register) {
  Job job;
  job.opcode = opcode;
  job.size_bits = bits;
  job.width_register = width_register;
  job.n = bench.random_bits(bits, true, true);
  job.a = bench.random_below(job.n.get());
  job.b = bench.random_bits(exponent_bits, true, false);
  job.window = int(bench.rng() & 1);
  job.name = std::string(opcode == kRsaPub ? "RSA_PUB " : "MOD_EXP ") + std::to_string(bits) +
             " e of " + std::to_string(exponent_bits) + " bits, WIDTH " +
             std::to_string(width_register);
  return job;
}

// MOD_INV scans N - 2, one bit shorter than N for N = 2^(bits - 1) + 1
Job width_inv(Bench &bench, int bits, bool short_exponent, int width_register) {
  Job job;
  job.opcode = kModInv;
  job.size_bits = bits;
  job.width_register = width_register;
  if (short_exponent) {
    job.n = bn_new();
    BN_set_bit(job.n.get(), bits - 1);
    BN_add_word(job.n.get(), 1);
  } else {
    job.n = bench.prime(bits);
  }
  job.a = bench.random_below(job.n.get());
  if (BN_is_zero(job.a.get())) BN_one(job.a.get());
  job.window = int(bench.rng() & 1);
  job.name = "MOD_INV " + std::to_string(bits) + (short_exponent ? " N = 2^" : " prime") +
             (short_exponent ? std::to_string(bits - 1) + " + 1" : "") + ", WIDTH " +
             std::to_string(width_register);
  return job;
}

// The same RSA_PUB job at two WIDTH values that the exponent limits to one
// width takes the same cycles
void width_cycles(Bench &bench, int bits, int low, int high) {
  Job first;
  first.opcode = kRsaPub;
  first.size_bits = bits;
  first.n = bench.random_bits(bits, true, true);
  first.a = bench.random_below(first.n.get());
  first.b = word_value(65537);
  first.expected = mod_exp(first.a.get(), first.b.get(), first.n.get());
  Job second;
  second.opcode = kRsaPub;
  second.size_bits = bits;
  second.n = bn_copy(first.n.get());
  second.a = bn_copy(first.a.get());
  second.b = bn_copy(first.b.get());
  second.expected = bn_copy(first.expected.get());
  first.width_register = low;
  second.width_register = high;
  first.name = "RSA_PUB " + std::to_string(bits) + " e = 65537, WIDTH " + std::to_string(low);
  second.name = "RSA_PUB " + std::to_string(bits) + " e = 65537, WIDTH " + std::to_string(high);
  uint64_t low_cycles = bench.run(first);
  uint64_t high_cycles = bench.run(second);
  if (!bench.failure.empty()) return;
  printf("MEASURE pri_compute RSA_PUB-%d e=65537 WIDTH %d compute cycles %llu\n", bits, high,
         (unsigned long long)high_cycles);
  bench.jobs_run++;
  std::string name = "RSA_PUB " + std::to_string(bits) + " e = 65537 cycles by WIDTH";
  if (low_cycles != high_cycles) {
    std::string verdict = std::to_string(low_cycles) + " cycles at WIDTH " + std::to_string(low) +
                          ", " + std::to_string(high_cycles) + " at WIDTH " + std::to_string(high);
    bench.failed_jobs.push_back(name + ": " + verdict);
    printf("  %-44s FAIL %s\n", name.c_str(), verdict.c_str());
  } else {
    bench.jobs_passed++;
    printf("  %-44s ok, %llu cycles at both\n", name.c_str(), (unsigned long long)low_cycles);
  }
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

  Job opcode = base(kEcdsaSign);
  opcode.expected_status = kBadOpcode;
  opcode.name = "ECDSA_SIGN refused by this sequencer";
  bench.run(opcode);
}

// =============================================================================
// RSA_CRT and DH
// =============================================================================

struct CrtKey {
  Bn p, q, dp, dq, qinv, n, e;
};

// Primes with both top bits set, so N has exactly bits bits. p_below_q
// orders the primes as asked.
CrtKey crt_key(Bench &bench, int bits, uint64_t e, bool p_below_q) {
  BN_CTX *bn_ctx = BN_CTX_new();
  CrtKey key;
  key.e = word_value(e);
  while (true) {
    key.p = bench.prime(bits / 2, true);
    key.q = bench.prime(bits - bits / 2, true);
    if ((BN_cmp(key.p.get(), key.q.get()) < 0) != p_below_q) std::swap(key.p, key.q);
    Bn p1 = bn_copy(key.p.get()), q1 = bn_copy(key.q.get()), phi = bn_new(), d = bn_new();
    BN_sub_word(p1.get(), 1);
    BN_sub_word(q1.get(), 1);
    BN_mul(phi.get(), p1.get(), q1.get(), bn_ctx);
    if (!BN_mod_inverse(d.get(), key.e.get(), phi.get(), bn_ctx)) continue;
    key.n = bn_new();
    BN_mul(key.n.get(), key.p.get(), key.q.get(), bn_ctx);
    if (BN_num_bits(key.n.get()) != bits || BN_cmp(key.p.get(), key.q.get()) == 0) continue;
    key.dp = bn_new();
    key.dq = bn_new();
    key.qinv = bn_new();
    BN_nnmod(key.dp.get(), d.get(), p1.get(), bn_ctx);
    BN_nnmod(key.dq.get(), d.get(), q1.get(), bn_ctx);
    BN_mod_inverse(key.qinv.get(), key.q.get(), key.p.get(), bn_ctx);
    break;
  }
  BN_CTX_free(bn_ctx);
  return key;
}

// Blinded exponent d + r (m - 1)
Bn blinded(const BIGNUM *d, uint64_t r, const BIGNUM *m) {
  BN_CTX *bn_ctx = BN_CTX_new();
  Bn m1 = bn_copy(m), product = bn_new(), result = bn_new();
  BN_sub_word(m1.get(), 1);
  Bn rb = word_value(r);
  BN_mul(product.get(), rb.get(), m1.get(), bn_ctx);
  BN_add(result.get(), d, product.get());
  BN_CTX_free(bn_ctx);
  return result;
}

// The result and status the specification gives, from the blinded exponents
void crt_expect(PrivateJob &job) {
  BN_CTX *bn_ctx = BN_CTX_new();
  Bn dp = blinded(job.dp.get(), job.random[0], job.p.get());
  Bn dq = blinded(job.dq.get(), job.random[1], job.q.get());
  Bn sp = mod_exp(job.input.get(), dp.get(), job.p.get());
  Bn sq = mod_exp(job.input.get(), dq.get(), job.q.get());
  Bn sq_p = bn_new(), diff = bn_new(), h = bn_new(), hq = bn_new(), s = bn_new();
  BN_nnmod(sq_p.get(), sq.get(), job.p.get(), bn_ctx);
  BN_mod_sub(diff.get(), sp.get(), sq_p.get(), job.p.get(), bn_ctx);
  BN_mod_mul(h.get(), job.qinv.get(), diff.get(), job.p.get(), bn_ctx);
  BN_mul(hq.get(), h.get(), job.q.get(), bn_ctx);
  BN_add(s.get(), sq.get(), hq.get());
  BN_nnmod(s.get(), s.get(), job.n.get(), bn_ctx);
  Bn check = mod_exp(s.get(), job.e.get(), job.n.get());
  job.expected_status = BN_cmp(check.get(), job.input.get()) == 0 ? kOk : kVerifyFail;
  job.expected = std::move(s);
  BN_CTX_free(bn_ctx);
}

PrivateJob crt_job(Bench &bench, const CrtKey &key, int bits, Bn m, const std::string &name) {
  PrivateJob job;
  job.opcode = kRsaCrt;
  job.size_bits = bits;
  job.window = int(bench.rng() & 1);
  job.p = bn_copy(key.p.get());
  job.q = bn_copy(key.q.get());
  job.dp = bn_copy(key.dp.get());
  job.dq = bn_copy(key.dq.get());
  job.qinv = bn_copy(key.qinv.get());
  job.n = bn_copy(key.n.get());
  job.e = bn_copy(key.e.get());
  job.input = std::move(m);
  job.random[0] = bench.rng();
  job.random[1] = bench.rng();
  job.name = name;
  return job;
}

uint64_t run_crt(Bench &bench, PrivateJob job) {
  if (job.expected_status == kOk) crt_expect(job);
  return bench.run_private(job);
}

PrivateJob dh_job(Bench &bench, int bits, const std::string &name) {
  PrivateJob job;
  job.opcode = kDh;
  job.size_bits = bits;
  job.window = int(bench.rng() & 1);
  job.p = bench.prime(bits);
  job.dp = bench.random_bits(bits, false, false);
  if (BN_is_zero(job.dp.get())) BN_one(job.dp.get());
  job.input = bench.random_below(job.p.get());
  job.random[0] = bench.rng();
  job.name = name;
  return job;
}

uint64_t run_dh(Bench &bench, PrivateJob job) {
  if (job.expected_status == kOk) {
    Bn x = blinded(job.dp.get(), job.random[0], job.p.get());
    job.expected = mod_exp(job.input.get(), x.get(), job.p.get());
  }
  return bench.run_private(job);
}

// Results, edge messages and blinding words at one size, and the cycle
// count of every job, which must not move
void crt_size(Bench &bench, int bits, bool measure, bool full) {
  std::string size = std::to_string(bits);
  CrtKey key = crt_key(bench, bits, 65537, false);
  CrtKey low_p = crt_key(bench, bits, 3, true);
  std::vector<uint64_t> cycles;

  // The short run keeps one job per corner: m = N - 1 with all-ones random
  // words, m = 1 with zero random words on the key with p below q
  auto run = [&](PrivateJob job) { cycles.push_back(run_crt(bench, std::move(job))); };
  run(crt_job(bench, key, bits, bench.random_below(key.n.get()), "RSA_CRT " + size + " random m"));
  if (full) run(crt_job(bench, key, bits, word_value(0), "RSA_CRT " + size + " m = 0"));
  if (full) run(crt_job(bench, key, bits, word_value(1), "RSA_CRT " + size + " m = 1"));
  Bn top = bn_copy(key.n.get());
  BN_sub_word(top.get(), 1);
  PrivateJob top_job = crt_job(bench, key, bits, std::move(top),
                               "RSA_CRT " + size + " m = N - 1, random words all ones");
  top_job.random[0] = top_job.random[1] = ~0ull;
  run(std::move(top_job));
  PrivateJob low_job = crt_job(bench, low_p, bits, word_value(1),
                               "RSA_CRT " + size + " p below q, e = 3, m = 1, words 0");
  low_job.random[0] = low_job.random[1] = 0;
  run(std::move(low_job));
  if (full) {
    PrivateJob zero_r = crt_job(bench, key, bits, bench.random_below(key.n.get()),
                                "RSA_CRT " + size + " random words 0");
    zero_r.random[0] = zero_r.random[1] = 0;
    run(std::move(zero_r));
    CrtKey wide_e = crt_key(bench, bits, 0xffffffffffffffc5ull, false);
    run(crt_job(bench, wide_e, bits, bench.random_below(wide_e.n.get()),
                "RSA_CRT " + size + " e of 64 bits"));
  }

  // A key whose qinv is wrong signs wrongly, and the verify refuses it
  PrivateJob bad = crt_job(bench, key, bits, bench.random_below(key.n.get()),
                           "RSA_CRT " + size + " wrong qinv");
  BN_add_word(bad.qinv.get(), 1);
  run(std::move(bad));

  bool constant = true;
  for (uint64_t count : cycles) constant = constant && count == cycles.front();
  bench.jobs_run++;
  if (constant) {
    bench.jobs_passed++;
    printf("  %-44s ok, %llu cycles for all %zu jobs\n", ("RSA_CRT " + size + " cycle count").c_str(),
           (unsigned long long)cycles.front(), cycles.size());
  } else {
    bench.failed_jobs.push_back("RSA_CRT " + size + " cycle count varies");
    printf("  %-44s FAIL cycle count varies:", ("RSA_CRT " + size + " cycle count").c_str());
    for (uint64_t count : cycles) printf(" %llu", (unsigned long long)count);
    printf("\n");
  }
  if (measure) {
    printf("MEASURE pri_compute RSA_CRT-%d compute cycles %llu (blinding and verify included)\n",
           bits, (unsigned long long)cycles.front());
  }
}

void dh_size(Bench &bench, int bits, bool full) {
  std::string size = std::to_string(bits);
  std::vector<uint64_t> cycles;
  auto run = [&](PrivateJob job) { cycles.push_back(run_dh(bench, std::move(job))); };
  run(dh_job(bench, bits, "DH " + size + " random g"));
  if (full) {
    PrivateJob zero = dh_job(bench, bits, "DH " + size + " g = 0, random word 0");
    zero.input = word_value(0);
    zero.random[0] = 0;
    run(std::move(zero));
    PrivateJob one = dh_job(bench, bits, "DH " + size + " g = 1, random word all ones");
    one.input = word_value(1);
    one.random[0] = ~0ull;
    run(std::move(one));
  }
  PrivateJob top = dh_job(bench, bits, "DH " + size + " g = p - 1, x of all ones");
  top.input = bn_copy(top.p.get());
  BN_sub_word(top.input.get(), 1);
  Words ones(words_of(bits), ~0ull);
  top.dp = bn_from_words(ones);
  top.random[0] = ~0ull;
  run(std::move(top));

  bool constant = true;
  for (uint64_t count : cycles) constant = constant && count == cycles.front();
  bench.jobs_run++;
  if (constant) {
    bench.jobs_passed++;
    printf("  %-44s ok, %llu cycles for all %zu jobs\n", ("DH " + size + " cycle count").c_str(),
           (unsigned long long)cycles.front(), cycles.size());
  } else {
    bench.failed_jobs.push_back("DH " + size + " cycle count varies");
    printf("  %-44s FAIL cycle count varies\n", ("DH " + size + " cycle count").c_str());
  }
}

// Compute checks of RSA_CRT and DH, each code and the order between two
void private_errors(Bench &bench) {
  const int bits = 1024;
  CrtKey key = crt_key(bench, bits, 65537, false);
  auto crt = [&](const std::string &name, int status) {
    PrivateJob job = crt_job(bench, key, bits, bench.random_below(key.n.get()), "RSA_CRT " + name);
    job.expected_status = status;
    return job;
  };
  {
    PrivateJob job = crt("p = 0", kZeroModulus);
    BN_zero(job.p.get());
    run_crt(bench, std::move(job));
  }
  {
    PrivateJob job = crt("q = 0, N even", kZeroModulus);
    BN_zero(job.q.get());
    BN_clear_bit(job.n.get(), 0);
    run_crt(bench, std::move(job));
  }
  {
    PrivateJob job = crt("N = 0", kZeroModulus);
    BN_zero(job.n.get());
    run_crt(bench, std::move(job));
  }
  {
    PrivateJob job = crt("p even", kEvenModulus);
    BN_clear_bit(job.p.get(), 0);
    run_crt(bench, std::move(job));
  }
  {
    PrivateJob job = crt("q even, dp = 0", kEvenModulus);
    BN_clear_bit(job.q.get(), 0);
    BN_zero(job.dp.get());
    run_crt(bench, std::move(job));
  }
  {
    PrivateJob job = crt("N even", kEvenModulus);
    BN_clear_bit(job.n.get(), 0);
    run_crt(bench, std::move(job));
  }
  {
    PrivateJob job = crt("N short", kModulusLength);
    BN_rshift(job.n.get(), job.n.get(), 9);
    BN_set_bit(job.n.get(), 0);
    BN_copy(job.input.get(), BN_value_one());
    run_crt(bench, std::move(job));
  }
  {
    PrivateJob job = crt("m = N", kOperandRange);
    BN_copy(job.input.get(), job.n.get());
    run_crt(bench, std::move(job));
  }
  {
    PrivateJob job = crt("m = N + 1, e = 0", kOperandRange);
    BN_add(job.input.get(), job.n.get(), BN_value_one());
    BN_zero(job.e.get());
    run_crt(bench, std::move(job));
  }
  for (int which = 0; which < 3; which++) {
    const char *names[] = {"dp = 0", "dq = 0", "e = 0"};
    PrivateJob job = crt(names[which], kZeroExponent);
    BN_zero(which == 0 ? job.dp.get() : which == 1 ? job.dq.get() : job.e.get());
    run_crt(bench, std::move(job));
  }

  // A size that is not a multiple of 64 checks N against 2^size_bits too
  {
    const int odd_bits = 1100;
    CrtKey odd = crt_key(bench, odd_bits, 65537, false);
    PrivateJob ok = crt_job(bench, odd, odd_bits, bench.random_below(odd.n.get()),
                            "RSA_CRT 1100 random m");
    run_crt(bench, std::move(ok));
    PrivateJob job = crt_job(bench, odd, odd_bits, word_value(5), "RSA_CRT 1100 N of 1101 bits");
    BN_set_bit(job.n.get(), odd_bits);
    job.expected_status = kModulusLength;
    run_crt(bench, std::move(job));
  }

  auto dh = [&](const std::string &name, int status) {
    PrivateJob job = dh_job(bench, bits, "DH " + name);
    job.expected_status = status;
    return job;
  };
  {
    PrivateJob job = dh("p = 0", kZeroModulus);
    BN_zero(job.p.get());
    run_dh(bench, std::move(job));
  }
  {
    PrivateJob job = dh("p even, x = 0", kEvenModulus);
    BN_clear_bit(job.p.get(), 0);
    BN_zero(job.dp.get());
    run_dh(bench, std::move(job));
  }
  {
    PrivateJob job = dh("p short", kModulusLength);
    BN_rshift(job.p.get(), job.p.get(), 1);
    BN_set_bit(job.p.get(), 0);
    BN_zero(job.input.get());
    run_dh(bench, std::move(job));
  }
  {
    PrivateJob job = dh("g = p", kOperandRange);
    BN_copy(job.input.get(), job.p.get());
    run_dh(bench, std::move(job));
  }
  {
    PrivateJob job = dh("x = 0", kZeroExponent);
    BN_zero(job.dp.get());
    run_dh(bench, std::move(job));
  }
}

// Halt during an exponentiation: no done, every unit idle, and the next job
// runs normally
void halt_job(Bench &bench) {
  // RSA_CRT halted in its checks, its blinding and its ladders
  {
    CrtKey key = crt_key(bench, 1024, 65537, false);
    for (int delay : {30, 2500, 40000}) {
      PrivateJob job = crt_job(bench, key, 1024, bench.random_below(key.n.get()), "halt");
      bench.load_private(job);
      bench.top->job_opcode_i = kRsaCrt;
      bench.top->job_size_bits_i = 1024;
      bench.top->job_words_i = words_of(1024);
      bench.top->job_width_i = effective_width(kWidthRegister, words_of(1024));
      bench.top->job_window_i = job.window;
      bench.top->job_in0_bits_i = BN_num_bits(job.input.get());
      bench.top->job_in1_bits_i = 0;
      bench.top->job_in2_bits_i = 0;
      bench.top->compute_active_i = 1;
      bench.top->start_i = 1;
      bench.step();
      bench.top->start_i = 0;
      bool done_seen = false;
      for (int i = 0; i < delay; i++) {
        bench.step();
        if (bench.top->done_valid_o) done_seen = true;
      }
      bench.top->halt_i = 1;
      int waited = 0;
      while (bench.top->idle_o != 0xf) {
        bench.step();
        if (bench.top->done_valid_o) done_seen = true;
        if (++waited > 2000) break;
      }
      bench.jobs_run++;
      std::string name = "RSA_CRT 1024 halted after " + std::to_string(delay) + " cycles";
      if (bench.top->idle_o != 0xf || done_seen) {
        std::string verdict = done_seen ? "done pulsed" : "units not idle 2000 cycles after halt";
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

#include "tb_compute_svc.h"

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  uint64_t seed = kDefaultSeed;
  std::string steps;
  std::string skip;
  std::string only;
  uint64_t job_timeout = kJobTimeout;
  bool long_run = false;
  int max_jobs = 1 << 30;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6), nullptr, 0);
    if (arg.rfind("+steps=", 0) == 0) steps = "," + arg.substr(7) + ",";
    if (arg.rfind("+skip=", 0) == 0) skip = "," + arg.substr(6) + ",";
    if (arg.rfind("+job_timeout=", 0) == 0) job_timeout = std::stoull(arg.substr(13));
    if (arg.rfind("+only=", 0) == 0) only = arg.substr(6);
    if (arg == "+long") long_run = true;
    if (arg.rfind("+max_jobs=", 0) == 0) max_jobs = std::stoi(arg.substr(10));
  }
  setvbuf(stdout, nullptr, _IOLBF, 0);
  printf("pri_compute testbench, seed 0x%llx\n", (unsigned long long)seed);

  Bench bench(context.get(), seed);
  bench.max_jobs = max_jobs;
  bench.job_timeout = job_timeout;
  bench.reset();

  // +steps= runs only the named steps and +skip= all but the named steps,
  // spaces in a name written as '_', and +only= the steps whose name starts
  // with its text
  auto step = [&](const char *name, auto body) {
    if (!bench.failure.empty()) return;
    if (!only.empty() && std::string(name).rfind(only, 0) != 0) return;
    std::string key = name;
    std::replace(key.begin(), key.end(), ' ', '_');
    if (!steps.empty() && steps.find("," + key + ",") == std::string::npos) return;
    if (skip.find("," + key + ",") != std::string::npos) return;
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
  step("Window width", [&] {
    width_job(bench, width_exp(bench, kRsaPub, 1024, 17, 6));
    width_job(bench, width_exp(bench, kRsaPub, 2048, 17, 6));
    for (int exponent_bits : {23, 24, 79, 80, 239, 240, 671, 672}) {
      width_job(bench, width_exp(bench, kModExp, 1024, exponent_bits, 6));
    }
    width_job(bench, width_exp(bench, kModExp, 1024, 200, 3));
    width_job(bench, width_exp(bench, kModExp, 1600, 672, 7));
    width_job(bench, width_inv(bench, 240, true, 6));
    width_job(bench, width_inv(bench, 240, false, 6));
    width_job(bench, width_inv(bench, 672, true, 6));
    width_job(bench, width_inv(bench, 672, false, 6));
    width_job(bench, width_inv(bench, 672, false, 4));
    width_cycles(bench, 1024, 2, 6);
    width_cycles(bench, 2048, 2, 6);
  });
  step("MOD_RED", [&] {
    for (int bits : {129, 200, 256, 300, 1024, 4096}) mod_red(bench, bits, bits % 2 == 0);
    mod_red(bench, 300, true);
  });
  step("Input errors", [&] { input_errors(bench); });
  step("Halt", [&] { halt_job(bench); });
  step("RSA_CRT 1024", [&] { crt_size(bench, 1024, false, long_run); });
  step("DH 1024", [&] { dh_size(bench, 1024, long_run); });
  step("Private-key input errors", [&] { private_errors(bench); });
  step("Inversion service", [&] {
    svc_inversions(bench, long_run);
    svc_halt(bench);
  });
  step("Grant at start", [&] { grant_at_start(bench); });
  if (long_run) {
    step("RSA_CRT 2048", [&] { crt_size(bench, 2048, true, true); });
    step("DH 2048", [&] { dh_size(bench, 2048, true); });
  }

  printf("%d of %d jobs passed, %llu cycles\n", bench.jobs_passed, bench.jobs_run,
         (unsigned long long)bench.cycle);
  if (!bench.failure.empty()) {
    printf("FAIL test-pri_compute: %s\n", bench.failure.c_str());
    return 1;
  }
  if (bench.jobs_run == 0) {
    printf("FAIL test-pri_compute: no job ran, steps '%s'\n", steps.c_str());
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
