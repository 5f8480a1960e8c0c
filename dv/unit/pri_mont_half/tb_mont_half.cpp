// =============================================================================
// tb_mont_half.cpp : half engine testbench, two contexts at once
// =============================================================================

#include <openssl/bn.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_mont_half.h"
#include "verilated.h"

#ifndef DIGIT_W
#error "DIGIT_W must be defined"
#endif
#ifndef BLOCK_DIGITS
#error "BLOCK_DIGITS must be defined"
#endif
#ifndef MAX_DIGITS
#error "MAX_DIGITS must be defined"
#endif

namespace {

constexpr int kDigitW = DIGIT_W;
constexpr int kBlock = BLOCK_DIGITS;
constexpr int kMaxDigits = MAX_DIGITS;
constexpr int kContextOneMax = kMaxDigits / 4;
constexpr int kPorts = 4;
constexpr uint64_t kDigitMask = (kDigitW == 64) ? ~uint64_t{0} : ((uint64_t{1} << kDigitW) - 1);
constexpr uint64_t kWatchdog = 20000;  // cycles from start to done
constexpr uint64_t kWipeLimit = 32;
constexpr int kOpNprime = 0, kOpProduct = 1;
constexpr int kSelA = 0, kSelB = 1, kSelN = 3;
constexpr int kStateMWait = 10;  // HS_M_WAIT, entered once a block after its quotient issued

constexpr int index_width() {
  int w = 0;
  while ((1 << w) < kMaxDigits) ++w;
  return w;
}
constexpr int kIndexW = index_width();

using Digits = std::vector<uint64_t>;

// ===========================================================================
// Port access for narrow and wide signals
// ===========================================================================

template <typename T>
void set_bits(T& signal, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    T bit = static_cast<T>(T{1} << (lsb + i));
    if ((value >> i) & 1) {
      signal = static_cast<T>(signal | bit);
    } else {
      signal = static_cast<T>(signal & ~bit);
    }
  }
}

template <std::size_t N>
void set_bits(VlWide<N>& signal, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t mask = uint32_t{1} << (bit % 32);
    if ((value >> i) & 1) {
      signal[bit / 32] |= mask;
    } else {
      signal[bit / 32] &= ~mask;
    }
  }
}

template <typename T>
uint64_t get_bits(const T& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) value |= static_cast<uint64_t>((signal >> (lsb + i)) & 1) << i;
  return value;
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N>& signal, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= static_cast<uint64_t>((signal[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

// ===========================================================================
// Reference: A * B * R^-1 mod N with OpenSSL BIGNUM
// ===========================================================================

struct BnCtx {
  BN_CTX* ctx = BN_CTX_new();
  ~BnCtx() { BN_CTX_free(ctx); }
};

BIGNUM* to_bn(const Digits& digits) {
  BIGNUM* value = BN_new();
  BN_zero(value);
  for (int i = static_cast<int>(digits.size()) - 1; i >= 0; --i) {
    BN_lshift(value, value, kDigitW);
    BN_add_word(value, static_cast<BN_ULONG>(digits[i]));
  }
  return value;
}

Digits from_bn(const BIGNUM* value, int s) {
  Digits digits(s, 0);
  BIGNUM* rest = BN_dup(value);
  for (int i = 0; i < s; ++i) {
    uint64_t digit = 0;
    for (int bit = 0; bit < kDigitW; ++bit) {
      if (BN_is_bit_set(rest, bit)) digit |= uint64_t{1} << bit;
    }
    digits[i] = digit;
    BN_rshift(rest, rest, kDigitW);
  }
  BN_free(rest);
  return digits;
}

Digits mont_ref(const Digits& a, const Digits& b, const Digits& n, int s) {
  static BnCtx bn;
  BIGNUM* ba = to_bn(a);
  BIGNUM* bb = to_bn(b);
  BIGNUM* bnn = to_bn(n);
  BIGNUM* r = BN_new();
  BN_one(r);
  BN_lshift(r, r, kDigitW * s);
  BIGNUM* r_inv = BN_mod_inverse(nullptr, r, bnn, bn.ctx);
  BIGNUM* t = BN_new();
  BN_mod_mul(t, ba, bb, bnn, bn.ctx);
  BN_mod_mul(t, t, r_inv, bnn, bn.ctx);
  Digits out = from_bn(t, s);
  for (BIGNUM* x : {ba, bb, bnn, r, r_inv, t}) BN_free(x);
  return out;
}

bool less_than(const Digits& x, const Digits& y) {
  for (int i = static_cast<int>(x.size()) - 1; i >= 0; --i) {
    if (x[i] != y[i]) return x[i] < y[i];
  }
  return false;
}

std::string hex(const Digits& d) {
  std::string out;
  char buf[24];
  for (int i = static_cast<int>(d.size()) - 1; i >= 0; --i) {
    if (kDigitW == 64) {
      std::snprintf(buf, sizeof buf, "%016llx", static_cast<unsigned long long>(d[i]));
    } else {
      std::snprintf(buf, sizeof buf, "%llx", static_cast<unsigned long long>(d[i]));
    }
    out += buf;
  }
  return out;
}

// ===========================================================================
// Harness
// ===========================================================================

struct Op {
  int op = kOpProduct;
  int s = 0;
  Digits a, b, n;
  Digits expected;
  uint64_t not_before = 0;  // earliest start cycle
  std::string label;
  // filled in while running
  uint64_t start_cycle = 0;
  uint64_t done_cycle = 0;
  Digits result;
  int rows_taken = 0;
};

struct Beat {
  int operand;
  int row;
  unsigned pending;  // ports still to send
};

class Harness {
 public:
  explicit Harness(uint64_t seed) : rng_(seed) {
    dut_ = std::make_unique<Vtb_mont_half>();
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    dut_->wipe_i = 0;
    dut_->start_i = 0;
    dut_->load_valid_i = 0;
    dut_->result_ready_i = 0;
    dut_->eval();
    dut_->rst_ni = 0;
    for (int i = 0; i < 4; ++i) tick();
    dut_->rst_ni = 1;
    tick();
  }
  ~Harness() { dut_->final(); }

  int errors = 0;
  double refuse = 0.0;   // chance that a port holds its word for a cycle
  double stall = 0.0;    // chance that the result is not taken
  uint64_t cycles() const { return cycles_; }
  std::vector<uint64_t> low_entries[2];

  void error(const char* fmt, const std::string& a = "", const std::string& b = "") {
    if (errors < 20) {
      std::printf("ERROR (cycle %llu): ", static_cast<unsigned long long>(cycles_));
      std::printf(fmt, a.c_str(), b.c_str());
      std::printf("\n");
    }
    ++errors;
  }

  void queue(int context, Op op) { pending_[context].push_back(std::move(op)); }
  bool busy(int context) const { return running_[context] || !pending_[context].empty(); }

  // Runs until both contexts have finished all queued operations
  bool run_all(const std::function<void()>& each_cycle = nullptr) {
    while (busy(0) || busy(1)) {
      if (each_cycle) each_cycle();
      if (!step()) return false;
    }
    return true;
  }

  // One clock: drive, sample, check
  bool step() {
    drive_start();
    drive_load();
    dut_->result_ready_i = uniform() >= stall;
    dut_->clk_i = 0;
    dut_->eval();
    sample();
    tick_high();
    for (int c = 0; c < 2; ++c) {
      if (running_[c] && cycles_ - current_[c].start_cycle > kWatchdog) {
        error("watchdog: context %s op %s never done", std::to_string(c), current_[c].label);
        return false;
      }
    }
    return true;
  }

  // Wipe while operations run: everything queued or running is dropped
  void wipe() {
    dut_->wipe_i = 1;
    dut_->start_i = 0;
    dut_->load_valid_i = 0;
    dut_->clk_i = 0;
    dut_->eval();
    tick_high();
    dut_->wipe_i = 0;
    for (int c = 0; c < 2; ++c) {
      running_[c] = false;
      pending_[c].clear();
      beats_[c].clear();
      loaded_[c] = 0;
    }
    uint64_t waited = 0;
    while (true) {
      dut_->load_valid_i = 0;
      dut_->start_i = 0;
      dut_->result_ready_i = 1;
      dut_->clk_i = 0;
      dut_->eval();
      if (dut_->done_o != 0) error("done pulse during the wipe%s%s");
      if (dut_->result_valid_o) error("result words during the wipe%s%s");
      if (dut_->idle_o) break;
      tick_high();
      if (++waited > kWipeLimit) {
        error("no idle within 32 cycles of the wipe%s%s");
        break;
      }
    }
    wipe_cycles = waited + 1;
  }

  uint64_t wipe_cycles = 0;
  std::vector<Op> finished[2];
  bool done_hold_[2] = {false, false};

 private:
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  void tick() {
    dut_->clk_i = 0;
    dut_->eval();
    tick_high();
  }

  void tick_high() {
    dut_->clk_i = 1;
    dut_->eval();
    ++cycles_;
  }

  void drive_start() {
    dut_->start_i = 0;
    // Alternate which context may start first
    for (int k = 0; k < 2; ++k) {
      int c = (start_turn_ + k) % 2;
      if (running_[c] || pending_[c].empty() || done_hold_[c]) continue;
      if (pending_[c].front().not_before > cycles_) continue;
      const Op& next = pending_[c].front();
      // Context 1 shares the files with a context 0 of at most a quarter of the words
      int other = 1 - c;
      if (next.op == kOpNprime) {
        bool unloads = (c == 0) ? next.s > kContextOneMax : loaded_[0] > kContextOneMax;
        if (unloads && running_[other]) {
          error("schedule unloads a running context at s=%s%s", std::to_string(next.s));
        }
        if (unloads) loaded_[other] = 0;
        loaded_[c] = next.s;
      } else if (loaded_[c] != next.s) {
        error("schedule runs a product on an unloaded context at s=%s%s",
              std::to_string(next.s));
      }
      current_[c] = pending_[c].front();
      pending_[c].pop_front();
      running_[c] = true;
      Op& op = current_[c];
      op.start_cycle = cycles_;
      op.rows_taken = 0;
      op.result.assign(op.s, 0);
      dut_->start_i = 1;
      dut_->start_context_i = c;
      dut_->start_op_i = op.op;
      dut_->start_words_i = op.s;
      int rows = (op.s + kPorts - 1) / kPorts;
      beats_[c].clear();
      auto add = [&](int operand, int row) {
        unsigned mask = 0;
        for (int p = 0; p < kPorts; ++p) {
          if (row * kPorts + p < op.s) mask |= 1u << p;
        }
        beats_[c].push_back({operand, row, mask});
      };
      if (op.op == kOpNprime) {
        for (int r = 0; r < rows; ++r) add(kSelN, r);
      } else {
        // First block of B, then A, then the rest of B
        int first_rows = (kBlock + kPorts - 1) / kPorts;
        for (int r = 0; r < std::min(first_rows, rows); ++r) add(kSelB, r);
        for (int r = 0; r < rows; ++r) add(kSelA, r);
        for (int r = first_rows; r < rows; ++r) add(kSelB, r);
      }
      start_turn_ = (c + 1) % 2;
      return;
    }
  }

  void drive_load() {
    dut_->load_valid_i = 0;
    for (int k = 0; k < 2; ++k) {
      int c = (load_turn_ + k) % 2;
      if (beats_[c].empty()) continue;
      Beat& beat = beats_[c].front();
      const Op& op = current_[c];
      const Digits& src = beat.operand == kSelA ? op.a : beat.operand == kSelB ? op.b : op.n;
      unsigned sent = 0;
      for (int p = 0; p < kPorts; ++p) {
        if (!((beat.pending >> p) & 1)) continue;
        if (uniform() < refuse) continue;
        int index = beat.row * kPorts + p;
        sent |= 1u << p;
        set_bits(dut_->load_index_i, p * kIndexW, kIndexW, static_cast<uint64_t>(index));
        set_bits(dut_->load_data_i, p * kDigitW, kDigitW, src[index]);
      }
      if (sent == 0) continue;
      dut_->load_valid_i = sent;
      dut_->load_context_i = c;
      dut_->load_operand_i = beat.operand;
      beat.pending &= ~sent;
      if (beat.pending == 0) beats_[c].pop_front();
      load_turn_ = (c + 1) % 2;
      return;
    }
  }

  void sample() {
    done_hold_[0] = done_hold_[1] = false;
    if (dut_->state_o != static_cast<uint16_t>(~dut_->state_n_o)) {
      error("state copy mismatch%s%s");
    }
    for (int c = 0; c < 2; ++c) {
      int state = (dut_->state_o >> (4 * c)) & 0xf;
      if (state == kStateMWait && last_state_[c] != kStateMWait) low_entries[c].push_back(cycles_);
      last_state_[c] = state;
    }
    if (dut_->result_valid_o && dut_->result_ready_i) {
      int c = dut_->result_context_o;
      Op& op = current_[c];
      if (!running_[c] || op.op != kOpProduct) {
        error("result words for context %s with no product%s", std::to_string(c));
      } else {
        int index = static_cast<int>(dut_->result_index_o);
        if (index != op.rows_taken * kPorts) {
          error("result index %s out of order%s", std::to_string(index));
        }
        for (int p = 0; p < kPorts; ++p) {
          uint64_t word = get_bits(dut_->result_data_o, p * kDigitW, kDigitW);
          if (index + p < op.s) {
            op.result[index + p] = word;
          } else if (word != 0) {
            error("result word beyond s is not zero%s%s");
          }
        }
        ++op.rows_taken;
      }
    }
    for (int c = 0; c < 2; ++c) {
      if (!((dut_->done_o >> c) & 1)) continue;
      if (!running_[c]) {
        error("done pulse on idle context %s%s", std::to_string(c));
        continue;
      }
      Op& op = current_[c];
      op.done_cycle = cycles_;
      running_[c] = false;
      done_hold_[c] = true;  // the context is busy until the cycle after done
      if (!beats_[c].empty()) error("done before every word was written%s%s");
      if (op.op == kOpProduct) {
        int rows = (op.s + kPorts - 1) / kPorts;
        if (op.rows_taken != rows) error("done before every result row was taken%s%s");
        if (op.result != op.expected || !less_than(op.result, op.n)) {
          std::string detail = op.label + " s=" + std::to_string(op.s) + " N=" + hex(op.n) +
                               " A=" + hex(op.a) + " B=" + hex(op.b);
          error("%s expected %s", detail, hex(op.expected) + " got " + hex(op.result));
        }
      }
      finished[c].push_back(op);
    }
  }

  std::unique_ptr<Vtb_mont_half> dut_;
  std::mt19937_64 rng_;
  uint64_t cycles_ = 0;
  std::deque<Op> pending_[2];
  std::deque<Beat> beats_[2];
  Op current_[2];
  bool running_[2] = {false, false};
  int start_turn_ = 0;
  int load_turn_ = 0;
  int last_state_[2] = {0, 0};
  int loaded_[2] = {0, 0};
};

// ===========================================================================
// Stimulus
// ===========================================================================

class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng_(seed) {}

  uint64_t digit() { return rng_() & kDigitMask; }

  Digits modulus(int s) {
    Digits n(s);
    for (auto& d : n) d = digit();
    while (n[s - 1] == 0) n[s - 1] = digit();
    n[0] |= 1;
    return n;
  }

  Digits below(const Digits& n) {
    static BnCtx bn;
    BIGNUM* bnn = to_bn(n);
    BIGNUM* x = BN_new();
    BN_rand_range(x, bnn);
    Digits out = from_bn(x, static_cast<int>(n.size()));
    BN_free(x);
    BN_free(bnn);
    return out;
  }

  static Digits small(int s, uint64_t value) {
    Digits d(s, 0);
    d[0] = value & kDigitMask;
    return d;
  }

  static Digits minus_one(const Digits& n) {
    Digits d = n;
    d[0] -= 1;  // N is odd
    return d;
  }

  Op load(const Digits& n, const std::string& label) {
    Op op;
    op.op = kOpNprime;
    op.s = static_cast<int>(n.size());
    op.n = n;
    op.label = label;
    return op;
  }

  Op product(const Digits& n, const Digits& a, const Digits& b, const std::string& label) {
    Op op;
    op.op = kOpProduct;
    op.s = static_cast<int>(n.size());
    op.n = n;
    op.a = a;
    op.b = b;
    op.expected = mont_ref(a, b, n, op.s);
    op.label = label;
    return op;
  }

  // N' and the edge products for one modulus
  std::vector<Op> modulus_set(const Digits& n, int randoms) {
    std::vector<Op> ops;
    int s = static_cast<int>(n.size());
    Digits top = minus_one(n);
    ops.push_back(load(n, "load"));
    ops.push_back(product(n, top, top, "(N-1)^2"));
    ops.push_back(product(n, small(s, 1), small(s, 1), "1*1"));
    ops.push_back(product(n, small(s, 0), top, "0*(N-1)"));
    ops.push_back(product(n, below(n), top, "x*(N-1)"));
    for (int i = 0; i < randoms; ++i) ops.push_back(product(n, below(n), below(n), "random"));
    return ops;
  }

  std::mt19937_64& rng() { return rng_; }

 private:
  std::mt19937_64 rng_;
};

void queue_all(Harness& h, int context, const std::vector<Op>& ops) {
  for (const Op& op : ops) h.queue(context, op);
}

// ===========================================================================
// Runs
// ===========================================================================

// Both contexts take moduli in turn at sizes that fit context 1
void run_pairs(Harness& h, Stimulus& st, const std::vector<Digits>& moduli, int randoms,
               long* products) {
  for (std::size_t i = 0; i < moduli.size() && h.errors == 0; i += 2) {
    queue_all(h, 0, st.modulus_set(moduli[i], randoms));
    if (i + 1 < moduli.size()) queue_all(h, 1, st.modulus_set(moduli[i + 1], randoms));
    if (!h.run_all()) return;
    *products += static_cast<long>(4 + randoms) * ((i + 1 < moduli.size()) ? 2 : 1);
  }
}

// Cycles of one product from start to done, no refusal and no stall
struct Measure {
  uint64_t load = 0;
  uint64_t first = 0;
  uint64_t second = 0;
  uint64_t both = 0;
};

Measure measure(Harness& h, Stimulus& st, int s, bool two, int offset) {
  double refuse = h.refuse, stall = h.stall;
  h.refuse = 0.0;
  h.stall = 0.0;
  Measure m;
  Digits n0 = st.modulus(s);
  Digits n1 = st.modulus(s);
  h.queue(0, st.load(n0, "load"));
  if (two) h.queue(1, st.load(n1, "load"));
  h.run_all();
  m.load = h.finished[0].back().done_cycle - h.finished[0].back().start_cycle;
  uint64_t now = h.cycles() + 2;
  Op p0 = st.product(n0, st.below(n0), st.below(n0), "measure");
  p0.not_before = now;
  h.queue(0, p0);
  if (two) {
    Op p1 = st.product(n1, st.below(n1), st.below(n1), "measure");
    p1.not_before = now + offset;
    h.queue(1, p1);
  }
  h.low_entries[0].clear();
  h.low_entries[1].clear();
  h.run_all();
  const Op& r0 = h.finished[0].back();
  m.first = r0.done_cycle - r0.start_cycle;
  m.both = m.first;
  if (two) {
    const Op& r1 = h.finished[1].back();
    m.second = r1.done_cycle - r1.start_cycle;
    m.both = std::max(r0.done_cycle, r1.done_cycle) - std::min(r0.start_cycle, r1.start_cycle);
  }
  h.refuse = refuse;
  h.stall = stall;
  return m;
}

// Chains of products on both contexts, each product started in the done cycle
// of the one before, context 1 starting a fixed offset after context 0. The
// figure is the mean distance between done pulses of one context.
double measure_steps(Harness& h, Stimulus& st, int s, int steps, int offset) {
  double refuse = h.refuse, stall = h.stall;
  h.refuse = 0.0;
  h.stall = 0.0;
  Digits n0 = st.modulus(s);
  Digits n1 = st.modulus(s);
  h.queue(0, st.load(n0, "load"));
  h.queue(1, st.load(n1, "load"));
  h.run_all();
  uint64_t now = h.cycles() + 2;
  for (int k = 0; k < steps; ++k) {
    Op p0 = st.product(n0, st.below(n0), st.below(n0), "step");
    Op p1 = st.product(n1, st.below(n1), st.below(n1), "step");
    if (k == 0) {
      p0.not_before = now;
      p1.not_before = now + offset;
    }
    h.queue(0, p0);
    h.queue(1, p1);
  }
  h.run_all();
  double period = 0.0;
  for (int c = 0; c < 2; ++c) {
    const auto& done = h.finished[c];
    uint64_t last = done.back().done_cycle;
    uint64_t first = done[done.size() - steps].done_cycle;
    period = std::max(period, static_cast<double>(last - first) / (steps - 1));
  }
  h.refuse = refuse;
  h.stall = stall;
  return period;
}

double block_period(const std::vector<uint64_t>& entries) {
  if (entries.size() < 2) return 0.0;
  return static_cast<double>(entries.back() - entries.front()) /
         static_cast<double>(entries.size() - 1);
}

int run_narrow(Harness& h, Stimulus& st, long* products) {
  std::vector<Digits> moduli;
  if (kBlock == 2) {
    // Every odd three-digit modulus with a nonzero top digit
    for (uint64_t n = 0x101; n <= 0xfff; n += 2) {
      Digits d = {n & 0xf, (n >> 4) & 0xf, (n >> 8) & 0xf};
      moduli.push_back(d);
    }
    std::printf("exhaustive: %zu three-digit moduli, both contexts\n", moduli.size());
    std::size_t half = moduli.size() / 2;
    std::vector<Digits> first(moduli.begin(), moduli.begin() + half);
    std::vector<Digits> second(moduli.begin() + half, moduli.end());
    run_pairs(h, st, first, 2, products);
    // Wipe with products on both contexts, then go on
    queue_all(h, 0, st.modulus_set(st.modulus(4), 2));
    queue_all(h, 1, st.modulus_set(st.modulus(3), 2));
    for (int i = 0; i < 150; ++i) h.step();
    h.wipe();
    std::printf("wipe in mid-product: idle after %llu cycles\n",
                static_cast<unsigned long long>(h.wipe_cycles));
    run_pairs(h, st, second, 2, products);
    // Sizes above context 1's limit on context 0 alone
    for (int s = 5; s <= kMaxDigits && h.errors == 0; s += 3) {
      for (int i = 0; i < 20; ++i) queue_all(h, 0, st.modulus_set(st.modulus(s), 1));
      h.run_all();
      *products += 20 * 5;
    }
  } else {
    for (int s = 3; s <= 8 && h.errors == 0; ++s) {
      moduli.clear();
      for (int i = 0; i < 160; ++i) moduli.push_back(st.modulus(s));
      run_pairs(h, st, moduli, 2, products);
      if (s == 5) {
        queue_all(h, 0, st.modulus_set(st.modulus(8), 2));
        queue_all(h, 1, st.modulus_set(st.modulus(6), 2));
        for (int i = 0; i < 200; ++i) h.step();
        h.wipe();
        std::printf("wipe in mid-product: idle after %llu cycles\n",
                    static_cast<unsigned long long>(h.wipe_cycles));
      }
    }
    std::printf("random: 160 moduli at each s from 3 to 8, both contexts\n");
    for (int s = 9; s <= kMaxDigits && h.errors == 0; s += 4) {
      for (int i = 0; i < 20; ++i) queue_all(h, 0, st.modulus_set(st.modulus(s), 1));
      h.run_all();
      *products += 20 * 5;
    }
  }
  return h.errors;
}

int run_wide(Harness& h, Stimulus& st, long* products, int rounds) {
  const int shared[] = {3, 4, 5, 6, 8, 9, 16};
  const int single[] = {17, 32, 33, 61, 62, 63, 64};
  for (int round = 0; round < rounds && h.errors == 0; ++round) {
    // Both contexts at once, start cycles offset by the load order
    for (int s : shared) {
      Digits n0 = st.modulus(s);
      Digits n1 = st.modulus(s);
      if (round == 0) std::fill(n1.begin(), n1.end(), kDigitMask);
      queue_all(h, 0, st.modulus_set(n0, 2));
      queue_all(h, 1, st.modulus_set(n1, 2));
      if (!h.run_all()) return h.errors;
      *products += 2 * 6;
    }
    // Mixed sizes on the two contexts
    for (int i = 0; i < 4; ++i) {
      int s0 = shared[st.rng()() % 7];
      int s1 = shared[st.rng()() % 7];
      queue_all(h, 0, st.modulus_set(st.modulus(s0), 3));
      queue_all(h, 1, st.modulus_set(st.modulus(s1), 1));
      if (!h.run_all()) return h.errors;
      *products += 7 + 5;
    }
    for (int s : single) {
      Digits n = st.modulus(s);
      if (round == 0 && s >= 61) std::fill(n.begin(), n.end(), kDigitMask);
      queue_all(h, 0, st.modulus_set(n, 1));
      if (!h.run_all()) return h.errors;
      *products += 5;
    }
  }
  // Wipe during products on both contexts, then during an s = 64 product
  queue_all(h, 0, st.modulus_set(st.modulus(16), 2));
  queue_all(h, 1, st.modulus_set(st.modulus(13), 2));
  for (int i = 0; i < 400; ++i) h.step();
  h.wipe();
  std::printf("wipe in mid-product, two contexts: idle after %llu cycles\n",
              static_cast<unsigned long long>(h.wipe_cycles));
  queue_all(h, 0, st.modulus_set(st.modulus(64), 2));
  for (int i = 0; i < 900; ++i) h.step();
  h.wipe();
  std::printf("wipe in mid-product, s=64: idle after %llu cycles\n",
              static_cast<unsigned long long>(h.wipe_cycles));
  queue_all(h, 0, st.modulus_set(st.modulus(7), 1));
  queue_all(h, 1, st.modulus_set(st.modulus(12), 1));
  h.run_all();
  *products += 10;
  queue_all(h, 0, st.modulus_set(st.modulus(33), 1));
  h.run_all();
  *products += 5;
  return h.errors;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  uint64_t seed = 1;
  if (seed_arg && *seed_arg) seed = std::strtoull(seed_arg + 6, nullptr, 0);
  const char* rounds_arg = Verilated::commandArgsPlusMatch("rounds=");
  int rounds = 1;
  if (rounds_arg && *rounds_arg) rounds = std::atoi(rounds_arg + 8);
  char name[64];
  std::snprintf(name, sizeof name, "test-pri_mont_half %d-bit K=%d", kDigitW, kBlock);
  std::printf("seed %llu, %d-bit digits, blocks of %d, up to %d digits\n",
              static_cast<unsigned long long>(seed), kDigitW, kBlock, kMaxDigits);

  Harness h(seed);
  Stimulus st(seed * 7919 + 1);
  long products = 0;

  // Figures first, with no refusal and no stall
  if (kDigitW == 64) {
    for (int s : {4, 8, 16, 32}) {
      Measure one = measure(h, st, s, false, 0);
      Measure again = measure(h, st, s, false, 0);
      std::printf("s=%d one context: N' %llu cycles, product %llu cycles, start to last select %llu\n",
                  s, static_cast<unsigned long long>(one.load),
                  static_cast<unsigned long long>(one.first),
                  static_cast<unsigned long long>(one.first - 1));
      if (one.first != again.first) {
        h.error("product cycles vary with operand values at s=%s%s", std::to_string(s));
      }
      if (h.low_entries[0].size() > 1) {
        std::printf("s=%d quotient loop (block period, one context): %.1f cycles\n", s,
                    block_period(h.low_entries[0]));
      }
      // Context 1 takes s of 16 or less
      if (s > kContextOneMax) continue;
      Measure two = measure(h, st, s, true, 1);
      Measure two_again = measure(h, st, s, true, 1);
      std::printf("s=%d two contexts, starts one cycle apart: %llu and %llu cycles, both done in "
                  "%llu\n",
                  s, static_cast<unsigned long long>(two.first),
                  static_cast<unsigned long long>(two.second),
                  static_cast<unsigned long long>(two.both));
      if (h.low_entries[0].size() > 1) {
        std::printf("s=%d quotient loop (block period, two contexts): %.1f cycles\n", s,
                    block_period(h.low_entries[0]));
      }
      if (two.first != two_again.first || two.second != two_again.second) {
        h.error("two-context cycles vary with operand values at s=%s%s", std::to_string(s));
      }
    }
    double step = measure_steps(h, st, 16, 16, 75);
    std::printf("s=16 chained steps on both contexts, context 1 started 75 cycles later: %.1f "
                "cycles a step\n",
                step);
    Measure wide = measure(h, st, 64, false, 0);
    std::printf("s=64 one context: N' %llu cycles, product %llu cycles\n",
                static_cast<unsigned long long>(wide.load),
                static_cast<unsigned long long>(wide.first));
  }

  h.refuse = 0.2;
  h.stall = 0.3;
  if (kDigitW == 64) {
    run_wide(h, st, &products, rounds);
  } else {
    run_narrow(h, st, &products);
  }

  std::printf("%ld products in %llu cycles\n", products,
              static_cast<unsigned long long>(h.cycles()));
  if (h.errors) {
    std::printf("FAIL %s: %d errors\n", name, h.errors);
    return 1;
  }
  std::printf("PASS %s\n", name);
  return 0;
}
