// =============================================================================
// tb_mont.cpp : pri_mont unit test against OpenSSL BIGNUM
// =============================================================================

#include <openssl/bn.h>

#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_mont.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr int kBanks = 4;
constexpr int kSlots = 4;
constexpr int kMemWords = 2048;
constexpr int kAddrBits = 11;
constexpr int kMinWords = 3;
constexpr int kMaxWords = 64;
constexpr int kNarrowWords = 16;  // largest s on context 1
constexpr int kReadLatency = 2;
constexpr uint64_t kAcceptWatchdog = 4000;
constexpr uint64_t kDoneWatchdog = 20000;
constexpr uint64_t kWipeCycles = 32;
constexpr uint64_t kFaultWindow = 4;  // fault_o may follow the accepting edge by this much
constexpr uint64_t kIdleDelay = 8;
constexpr int kSlotOwner = 0x4b;
constexpr int kMaxReports = 30;

// Operand-memory layout, one block of regions per slot
constexpr int kSlotSpan = 384;
constexpr int kRegionWords = 64;
enum Region { kRegionN = 0, kRegionA = 1, kRegionB = 2, kRegionC = 3, kRegionDest = 4, kRegionSpare = 5 };

enum Op { kModLoad = 0, kMul = 1, kPair = 2, kClear = 3 };
enum Owner { kOwnMexp = 0, kOwnEcc = 1 };

using Words = std::vector<uint64_t>;

int half_of(int slot) { return slot >> 1; }
int context_of(int slot) { return slot & 1; }

// =============================================================================
// Reference arithmetic
// =============================================================================

struct BnFree {
  void operator()(BIGNUM* bn) const { BN_free(bn); }
};
using Bn = std::unique_ptr<BIGNUM, BnFree>;

BN_CTX* g_ctx = nullptr;

Bn to_bn(const Words& words) {
  std::vector<unsigned char> bytes(words.size() * 8);
  for (size_t i = 0; i < words.size(); ++i) {
    for (int j = 0; j < 8; ++j) bytes[8 * i + j] = static_cast<unsigned char>(words[i] >> (8 * j));
  }
  return Bn(BN_lebin2bn(bytes.data(), static_cast<int>(bytes.size()), nullptr));
}

Words from_bn(const BIGNUM* bn, int words) {
  std::vector<unsigned char> bytes(words * 8);
  BN_bn2lebinpad(bn, bytes.data(), static_cast<int>(bytes.size()));
  Words out(words, 0);
  for (int i = 0; i < words; ++i) {
    for (int j = 0; j < 8; ++j) out[i] |= static_cast<uint64_t>(bytes[8 * i + j]) << (8 * j);
  }
  return out;
}

// A * B * 2^(-64s) mod N
Words mont_ref(const Words& a, const Words& b, const Words& n) {
  int s = static_cast<int>(n.size());
  Bn bn_a = to_bn(a), bn_b = to_bn(b), bn_n = to_bn(n);
  Bn r(BN_new()), r_inv(BN_new()), product(BN_new());
  BN_set_bit(r.get(), 64 * s);
  BN_mod(r.get(), r.get(), bn_n.get(), g_ctx);
  if (!BN_mod_inverse(r_inv.get(), r.get(), bn_n.get(), g_ctx)) {
    std::printf("FAIL reference: R has no inverse modulo N\n");
    std::exit(1);
  }
  BN_mul(product.get(), bn_a.get(), bn_b.get(), g_ctx);
  BN_mod_mul(product.get(), product.get(), r_inv.get(), bn_n.get(), g_ctx);
  return from_bn(product.get(), s);
}

// The product precondition A * B < R * N
bool product_fits(const Words& a, const Words& b, const Words& n) {
  Bn bn_a = to_bn(a), bn_b = to_bn(b), bn_n = to_bn(n);
  Bn left(BN_new()), right(BN_new());
  BN_mul(left.get(), bn_a.get(), bn_b.get(), g_ctx);
  BN_lshift(right.get(), bn_n.get(), 64 * static_cast<int>(n.size()));
  return BN_cmp(left.get(), right.get()) < 0;
}

bool below(const Words& x, const Words& n) {
  Bn bn_x = to_bn(x), bn_n = to_bn(n);
  return BN_cmp(bn_x.get(), bn_n.get()) < 0;
}

// Digit-serial CIOS in plain integers, used only to cross-check the reference
Words mont_cios(const Words& a, const Words& b, const Words& n) {
  using u128 = unsigned __int128;
  int s = static_cast<int>(n.size());
  uint64_t inverse = 1;
  for (int i = 0; i < 6; ++i) inverse *= 2 - n[0] * inverse;
  uint64_t n_prime = 0 - inverse;
  Words t(s + 2, 0);
  for (int i = 0; i < s; ++i) {
    u128 carry = 0;
    for (int j = 0; j < s; ++j) {
      u128 sum = static_cast<u128>(a[j]) * b[i] + t[j] + carry;
      t[j] = static_cast<uint64_t>(sum);
      carry = sum >> 64;
    }
    u128 top = static_cast<u128>(t[s]) + carry;
    t[s] = static_cast<uint64_t>(top);
    t[s + 1] = static_cast<uint64_t>(top >> 64);

    uint64_t m = t[0] * n_prime;
    carry = (static_cast<u128>(m) * n[0] + t[0]) >> 64;
    for (int j = 1; j < s; ++j) {
      u128 sum = static_cast<u128>(m) * n[j] + t[j] + carry;
      t[j - 1] = static_cast<uint64_t>(sum);
      carry = sum >> 64;
    }
    top = static_cast<u128>(t[s]) + carry;
    t[s - 1] = static_cast<uint64_t>(top);
    t[s] = t[s + 1] + static_cast<uint64_t>(top >> 64);
  }

  Words difference(s);
  uint64_t borrow = 0;
  for (int j = 0; j < s; ++j) {
    u128 sub = static_cast<u128>(t[j]) - n[j] - borrow;
    difference[j] = static_cast<uint64_t>(sub);
    borrow = static_cast<uint64_t>(sub >> 64) & 1;
  }
  if (t[s] != 0 || borrow == 0) return difference;
  return Words(t.begin(), t.begin() + s);
}

std::string hex(const Words& x) {
  std::string out;
  char text[20];
  for (size_t i = x.size(); i-- > 0;) {
    std::snprintf(text, sizeof text, "%016llx", static_cast<unsigned long long>(x[i]));
    out += text;
  }
  return out;
}

// =============================================================================
// Operands
// =============================================================================

enum class Style { kRandom, kOnesWords, kAllOnes, kSparse, kSmallTop };

Words make_modulus(std::mt19937_64& rng, int s, Style style) {
  Words n(s);
  for (auto& w : n) w = rng();
  switch (style) {
    case Style::kRandom:
      break;
    case Style::kOnesWords:
      for (auto& w : n) {
        if (rng() % 3 == 0) w = ~0ull;
      }
      break;
    case Style::kAllOnes:
      std::fill(n.begin(), n.end(), ~0ull);
      break;
    case Style::kSparse:
      std::fill(n.begin(), n.end(), 0);
      n[s - 1] = 1;
      break;
    case Style::kSmallTop:
      n[s - 1] = 1 + rng() % 7;
      break;
  }
  while (n[s - 1] == 0) n[s - 1] = rng();
  n[0] |= 1;
  return n;
}

Style random_style(std::mt19937_64& rng) {
  switch (rng() % 10) {
    case 0:
      return Style::kAllOnes;
    case 1:
      return Style::kSparse;
    case 2:
    case 3:
      return Style::kOnesWords;
    case 4:
      return Style::kSmallTop;
    default:
      return Style::kRandom;
  }
}

Words random_below(std::mt19937_64& rng, const Words& n) {
  Words x(n.size());
  for (auto& w : x) w = rng();
  Bn bn_x = to_bn(x), bn_n = to_bn(n);
  BN_mod(bn_x.get(), bn_x.get(), bn_n.get(), g_ctx);
  return from_bn(bn_x.get(), static_cast<int>(n.size()));
}

Words minus_one(const Words& n) {
  Words x = n;
  x[0] -= 1;  // N is odd
  return x;
}

Words small_value(int s, uint64_t value) {
  Words x(s, 0);
  x[0] = value;
  return x;
}

// Zero, N-1 and one appear more often than chance would give
Words pick_operand(std::mt19937_64& rng, const Words& n) {
  switch (rng() % 10) {
    case 0:
      return Words(n.size(), 0);
    case 1:
    case 2:
      return minus_one(n);
    case 3:
      return small_value(static_cast<int>(n.size()), 1);
    default:
      return random_below(rng, n);
  }
}

// =============================================================================
// Operand-memory model
// =============================================================================

class OperandMemory {
 public:
  struct Data {
    bool valid = false;
    uint64_t value = 0;
  };

  OperandMemory() : words(kMemWords, 0), golden(kMemWords, 0) {}

  void set_refusal(double rate, uint64_t seed) {
    rate_ = rate;
    refusal_rng_.seed(seed);
  }
  double refusal() const { return rate_; }
  bool refuse() {
    if (rate_ <= 0.0) return false;
    return std::uniform_real_distribution<double>(0.0, 1.0)(refusal_rng_) < rate_;
  }

  static bool bank_ok(int bank, int addr) { return (addr & (kBanks - 1)) == bank; }

  const Data& due(int bank) const { return pipe_[0][bank]; }

  void grant_read(int bank, int addr) { pipe_[kReadLatency][bank] = {true, words[addr]}; }
  void grant_write(int addr, uint64_t value) { words[addr] = value; }

  void advance() {
    for (int stage = 0; stage < kReadLatency; ++stage) {
      for (int b = 0; b < kBanks; ++b) pipe_[stage][b] = pipe_[stage + 1][b];
    }
    for (int b = 0; b < kBanks; ++b) pipe_[kReadLatency][b] = {};
  }

  // Content as the array sees it, and as the testbench expects it
  Words words;
  Words golden;

 private:
  Data pipe_[kReadLatency + 1][kBanks];
  double rate_ = 0.0;
  std::mt19937_64 refusal_rng_;
};

// =============================================================================
// Commands and expectations
// =============================================================================

struct Command {
  int op = kMul;
  int owner = kOwnMexp;
  int slot = 0;
  int mod_id = 0;
  bool both_halves = false;
  int words = 4;
  bool forward[3] = {false, false, false};
  int half[3] = {0, 0, 0};
  int src[3] = {0, 0, 0};
  int dest[2] = {0, 0};
};

const char* op_name(int op) {
  static const char* const names[] = {"MOD_LOAD", "MUL", "PAIR", "CLEAR"};
  return names[op & 3];
}

std::string describe(const Command& cmd) {
  char text[200];
  std::snprintf(text, sizeof text, "%s slot %d s=%d mod_id %d owner %d%s", op_name(cmd.op),
                cmd.slot, cmd.words, cmd.mod_id, cmd.owner, cmd.both_halves ? " both" : "");
  std::string out = text;
  int sources = cmd.op == kPair ? 3 : (cmd.op == kMul ? 2 : (cmd.op == kModLoad ? 1 : 0));
  for (int i = 0; i < sources; ++i) {
    std::snprintf(text, sizeof text, " %c=%s%03x", "abc"[i], cmd.forward[i] ? (cmd.half[i] ? "h1:" : "h0:") : "",
                  cmd.src[i]);
    out += text;
  }
  if (cmd.op == kMul || cmd.op == kPair) {
    std::snprintf(text, sizeof text, " dest=%03x", cmd.dest[0]);
    out += text;
  }
  if (cmd.op == kPair) {
    std::snprintf(text, sizeof text, ",%03x", cmd.dest[1]);
    out += text;
  }
  return out;
}

struct SlotModel {
  bool loaded = false;
  int mod_id = 0;
  int words = 0;
  Words modulus;
};

// Last result written back on a half, with its tag
struct Buffer {
  bool valid = false;
  int tag = -1;
  Words value;
};

// One slot's share of an accepted command
struct Task {
  bool active = false;
  bool product = false;
  int dest = 0;
  Words expected;
  Words modulus;
  std::vector<char> written;
  uint64_t accepted = 0;
  std::string what;
};

struct Prepared {
  Command cmd;
  bool fault = false;
  std::string reason;
  std::vector<int> slots;
  std::array<Task, kSlots> tasks;
};

struct Event {
  uint64_t cycle;
  int kind;  // 0 accept, 1 done, 2 fault
  int value;
};

// =============================================================================
// Harness
// =============================================================================

class Harness {
 public:
  explicit Harness(uint64_t seed) : rng_(seed) {
    dut_ = std::make_unique<Vtb_mont>();
    dut_->owner_map_i = 0;
    dut_->gnt_i = 0;
    dut_->rsp_valid_i = 0;
    dut_->halt_i = 0;
    dut_->cmd_valid_i = 0;
    memory_.set_refusal(0.0, seed);

    // Reset falls after a first evaluation so that it is seen as an edge
    dut_->rst_ni = 1;
    dut_->clk_i = 0;
    dut_->eval();
    dut_->rst_ni = 0;
    for (int i = 0; i < 5; ++i) step();
    dut_->rst_ni = 1;
    for (int i = 0; i < 3; ++i) step();
  }

  ~Harness() { dut_->final(); }

  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  int products() const { return products_; }
  const SlotModel& slot(int k) const { return slot_[k]; }
  const Buffer& buffer(int half) const { return buffer_[half]; }
  int owner(int slot) const { return (owner_map_ >> slot) & 1; }
  uint64_t last_done(int slot) const { return done_cycle_[slot]; }
  std::vector<Event>& trace() { return trace_; }
  void set_refusal(double rate, uint64_t seed) { memory_.set_refusal(rate, seed); }
  void set_refusal(double rate) { memory_.set_refusal(rate, rng_()); }
  void set_log(bool log) { log_ = log; }

  void begin_group(const std::string& name) {
    group_ = name;
    group_errors_ = 0;
    reports_ = 0;
  }

  bool end_group() {
    drain();
    compare_memory();
    if (group_errors_ == 0) {
      std::printf("PASS %s\n", group_.c_str());
    } else {
      std::printf("FAIL %s: %d mismatches\n", group_.c_str(), group_errors_);
    }
    std::fflush(stdout);
    return group_errors_ == 0;
  }

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    ++errors_;
    ++group_errors_;
    if (++reports_ > kMaxReports) return;
    va_list args;
    va_start(args, fmt);
    std::printf("FAIL %s cycle %llu: ", group_.c_str(), static_cast<unsigned long long>(cycle_));
    std::vprintf(fmt, args);
    std::printf("\n");
    va_end(args);
  }

  [[noreturn]] void fatal(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, fmt);
    std::printf("FAIL %s cycle %llu: ", group_.c_str(), static_cast<unsigned long long>(cycle_));
    std::vprintf(fmt, args);
    std::printf("\n");
    va_end(args);
    std::fflush(stdout);
    dut_->final();
    std::exit(1);
  }

  // ===========================================================================
  // Memory, owner map and halt
  // ===========================================================================

  void put(int addr, const Words& w) {
    for (size_t i = 0; i < w.size(); ++i) {
      int a = (addr + static_cast<int>(i)) % kMemWords;
      if (in_flight_window(a)) fatal("testbench: operand placed in a destination in flight");
      memory_.words[a] = w[i];
      memory_.golden[a] = w[i];
    }
  }

  Words peek(int addr, int words) const {
    Words w(words);
    for (int i = 0; i < words; ++i) w[i] = memory_.words[(addr + i) % kMemWords];
    return w;
  }

  uint64_t writes() const { return writes_; }

  // Change the owner map only while nothing runs. A new map unloads every
  // context (section 2).
  void set_owner_map(unsigned map) {
    if ((map & 0xf) != owner_map_) {
      for (auto& slot : slot_) slot.loaded = false;
    }
    owner_map_ = map & 0xf;
    dut_->owner_map_i = owner_map_;
  }

  void set_halt(bool halt) {
    if (halt && !halt_) {
      halt_ = true;
      halt_start_ = cycle_;
      halt_idle_ = false;
    } else if (!halt && halt_) {
      halt_ = false;
      for (int k = 0; k < kSlots; ++k) busy_free_from_[k] = cycle_ + 1;
    }
    dut_->halt_i = halt;
  }

  bool halt_reached_idle() const { return halt_idle_; }
  uint64_t halt_idle_cycle() const { return halt_idle_cycle_; }
  uint64_t halt_start() const { return halt_start_; }

  // ===========================================================================
  // Expected effect of a command at its acceptance, from the specification
  // ===========================================================================

  Prepared prepare(const Command& cmd) {
    Prepared p;
    p.cmd = cmd;
    auto drop = [&](const std::string& why) {
      if (!p.fault) {
        p.fault = true;
        p.reason = why;
      }
    };
    if (cmd.op == kClear) {
      if (cmd.owner != kOwnMexp) drop("CLEAR by OWN_ECC");
      return p;
    }
    int context = context_of(cmd.slot);
    bool two = cmd.op == kPair || (cmd.op == kModLoad && cmd.both_halves);
    if (two) {
      p.slots = {context, 2 + context};
    } else {
      p.slots = {cmd.slot};
    }
    int s = cmd.words;
    for (int k : p.slots) {
      if (owner(k) != cmd.owner) drop("owner differs from the map on slot " + std::to_string(k));
      if (s < kMinWords || s > kMaxWords || (context_of(k) == 1 && s > kNarrowWords)) {
        drop("s outside the slot table for slot " + std::to_string(k));
      }
    }

    // MOD_LOAD, and the context beside it that a wide modulus takes over
    if (cmd.op == kModLoad) {
      for (int k : p.slots) {
        int sibling = k ^ 1;
        bool unloads = context_of(k) == 0 ? s > kNarrowWords
                                          : slot_[sibling].loaded && slot_[sibling].words > kNarrowWords;
        if (!unloads) continue;
        if (sibling_busy(sibling)) drop("unloads busy slot " + std::to_string(sibling));
        if (owner(sibling) != cmd.owner) {
          drop("unloads slot " + std::to_string(sibling) + " of the other owner");
        }
      }
      if (p.fault) return p;
      check_aligned(cmd.src[0], s, "modulus");
      Words n = read_golden(cmd.src[0], s);
      if ((n[0] & 1) == 0) fatal("testbench: even modulus prepared");
      for (int k : p.slots) {
        Task& t = p.tasks[k];
        t.active = true;
        t.modulus = n;
        t.what = describe(cmd);
      }
      return p;
    }

    for (int k : p.slots) {
      const SlotModel& m = slot_[k];
      if (!m.loaded) {
        drop("slot " + std::to_string(k) + " holds no modulus");
      } else if (m.mod_id != cmd.mod_id) {
        drop("slot " + std::to_string(k) + " holds another mod_id");
      } else if (m.words != s) {
        drop("slot " + std::to_string(k) + " holds another s");
      }
    }
    if (p.fault) return p;

    Words a = source(cmd, 0, s), b = source(cmd, 1, s);
    for (size_t i = 0; i < p.slots.size(); ++i) {
      int k = p.slots[i];
      Words other = i == 0 ? b : source(cmd, 2, s);
      const Words& n = slot_[k].modulus;
      if (!product_fits(a, other, n)) fatal("testbench: product precondition broken");
      Task& t = p.tasks[k];
      t.active = true;
      t.product = true;
      t.dest = cmd.dest[i];
      t.modulus = n;
      t.expected = mont_ref(a, other, n);
      t.written.assign(s, 0);
      t.what = describe(cmd) + (cmd.op == kPair ? (i == 0 ? " half 0" : " half 1") : "");
      check_aligned(t.dest, s, "destination");
      for (const auto& q : pending_) {
        if (q.product && overlaps(t.dest, q.dest, s, static_cast<int>(q.expected.size()))) {
          fatal("testbench: destination overlaps one in flight");
        }
      }
    }
    if (p.slots.size() == 2 && overlaps(cmd.dest[0], cmd.dest[1], s, s)) {
      fatal("testbench: PAIR destinations overlap");
    }
    return p;
  }

  // ===========================================================================
  // Issue
  // ===========================================================================

  // Offer a command and clock until it is accepted; returns the accepting cycle
  uint64_t issue(const Command& cmd, bool expect_fault = false) {
    drive(cmd);
    offered_ = &cmd;
    uint64_t start = cycle_;
    while (true) {
      step();
      if (accepted_) break;
      if (cycle_ - start > kAcceptWatchdog) {
        fatal("%s not accepted within %llu cycles", describe(cmd).c_str(),
              static_cast<unsigned long long>(kAcceptWatchdog));
      }
    }
    offered_ = nullptr;
    dut_->cmd_valid_i = 0;
    if (last_.fault != expect_fault) {
      fatal("testbench: %s meant to %s but predicted to %s (%s)", describe(cmd).c_str(),
            expect_fault ? "fault" : "run", last_.fault ? "fault" : "run", last_.reason.c_str());
    }
    return accept_cycle_;
  }

  // Offer a command for a number of cycles in which it must not be accepted
  void offer_refused(const Command& cmd, int cycles) {
    drive(cmd);
    offered_ = &cmd;
    for (int i = 0; i < cycles && !accepted_; ++i) step();
    if (accepted_) error("%s accepted while it must wait", describe(cmd).c_str());
    offered_ = nullptr;
    dut_->cmd_valid_i = 0;
    step();
  }

  // Free, and past the cycle after its last done pulse
  bool slot_free(int k) const {
    return !pending_[k].active && !((dut_->slot_busy_o >> k) & 1) && !wipe_running() &&
           cycle_ > done_cycle_[k] + 1;
  }

  bool wipe_running() const { return clear_pending_ || halt_; }

  bool slot_pending(int k) const { return pending_[k].active; }

  bool half_quiet(int half) const {
    return !pending_[2 * half].active && !pending_[2 * half + 1].active;
  }

  bool in_flight_window(int addr) const {
    for (const auto& t : pending_) {
      if (!t.product) continue;
      if ((addr - t.dest + kMemWords) % kMemWords < static_cast<int>(t.expected.size())) return true;
    }
    return false;
  }

  void wait_free(const std::vector<int>& slots) {
    uint64_t start = cycle_;
    auto all_free = [&] {
      for (int k : slots) {
        if (!slot_free(k)) return false;
      }
      return true;
    };
    while (!all_free()) {
      step();
      if (cycle_ - start > kDoneWatchdog) fatal("slots never became free");
    }
  }

  // Wait until everything accepted is done, then for idle_o
  void drain() {
    uint64_t start = cycle_;
    while (any_pending() || clear_pending_ || !faults_expected_.empty()) {
      step();
      if (cycle_ - start > kDoneWatchdog + kAcceptWatchdog) fatal("drain did not finish");
    }
    if (halt_) return;
    uint64_t settle = cycle_;
    while (!dut_->idle_o && cycle_ - settle < kIdleDelay) step();
    if (!dut_->idle_o) error("idle_o low with nothing in flight");
    for (int k = 0; k < kSlots; ++k) {
      while (cycle_ <= done_cycle_[k] + 1) step();
    }
  }

  bool any_pending() const {
    for (const auto& t : pending_) {
      if (t.active) return true;
    }
    return false;
  }

  // Everything outside the destinations in flight must be as expected
  void compare_memory() {
    int reported = 0;
    for (int a = 0; a < kMemWords; ++a) {
      if (memory_.words[a] == memory_.golden[a] || in_flight_window(a)) continue;
      if (reported++ < 4) {
        error("operand memory word %03x changed: %016llx, expected %016llx", a,
              static_cast<unsigned long long>(memory_.words[a]),
              static_cast<unsigned long long>(memory_.golden[a]));
      }
      memory_.golden[a] = memory_.words[a];
    }
  }

  void step(int cycles) {
    for (int i = 0; i < cycles; ++i) step();
  }

  // ===========================================================================
  // One clock
  // ===========================================================================

  void step() {
    dut_->clk_i = 0;

    // Read data due in this cycle, and noise on the banks without
    unsigned rvalid = 0;
    for (int b = 0; b < kBanks; ++b) {
      const auto& data = memory_.due(b);
      uint64_t value = data.valid ? data.value : noise_();
      if (data.valid) rvalid |= 1u << b;
      dut_->rsp_rdata_i[2 * b] = static_cast<uint32_t>(value);
      dut_->rsp_rdata_i[2 * b + 1] = static_cast<uint32_t>(value >> 32);
    }
    dut_->rsp_valid_i = rvalid;
    dut_->gnt_i = 0;
    dut_->eval();

    // Grants in the request cycle
    unsigned req_valid = dut_->req_valid_o, req_write = dut_->req_write_o;
    uint64_t req_addr = dut_->req_addr_o;
    unsigned gnt = 0;
    for (int b = 0; b < kBanks; ++b) {
      if (!((req_valid >> b) & 1)) continue;
      int addr = static_cast<int>((req_addr >> (kAddrBits * b)) & (kMemWords - 1));
      if (!OperandMemory::bank_ok(b, addr)) error("bank %d requested address %03x", b, addr);
      if (memory_.refuse()) continue;
      gnt |= 1u << b;
    }
    dut_->gnt_i = gnt;
    dut_->eval();
    if (dut_->req_valid_o != req_valid || dut_->req_addr_o != req_addr ||
        dut_->req_write_o != req_write) {
      error("operand-memory request changed with the grant in the same cycle");
    }

    // Writes land at the grant
    for (int b = 0; b < kBanks; ++b) {
      if (!((gnt >> b) & 1)) continue;
      int addr = static_cast<int>((req_addr >> (kAddrBits * b)) & (kMemWords - 1));
      if ((req_write >> b) & 1) {
        uint64_t value = static_cast<uint64_t>(dut_->req_wdata_o[2 * b]) |
                         (static_cast<uint64_t>(dut_->req_wdata_o[2 * b + 1]) << 32);
        if (dut_->rst_ni) check_write(addr, value);
        memory_.grant_write(addr, value);
        ++writes_;
      } else {
        memory_.grant_read(b, addr);
      }
    }

    if (dut_->rst_ni) {
      if (dut_->state_value_o != static_cast<uint32_t>(~dut_->state_value_n_o)) {
        error("state copy mismatch %08x %08x", dut_->state_value_o, dut_->state_value_n_o);
      }
      observe();
    }

    dut_->clk_i = 1;
    dut_->eval();
    memory_.advance();
    ++cycle_;
  }

 private:
  // ===========================================================================
  // Checks of one cycle
  // ===========================================================================

  void observe() {
    unsigned done = dut_->done_o;
    unsigned busy = dut_->slot_busy_o;
    bool idle = dut_->idle_o;

    // Done pulses
    if (done) {
      if (halt_) {
        error("done_o %x during halt", done);
      } else if (clear_pending_) {
        if (done != 0xf) {
          error("done_o %x during the CLEAR wipe, expected all four at its end", done);
        } else {
          clear_pending_ = false;
          for (int k = 0; k < kSlots; ++k) busy_free_from_[k] = cycle_ + 2;
          trace_.push_back({cycle_, 1, 0xf});
        }
      } else {
        for (int k = 0; k < kSlots; ++k) {
          if ((done >> k) & 1) finish(k);
        }
      }
    }
    if (clear_pending_ && cycle_ > clear_accept_ + kWipeCycles + 1) {
      error("CLEAR accepted at cycle %llu, no done on all four slots within %llu cycles",
            static_cast<unsigned long long>(clear_accept_),
            static_cast<unsigned long long>(kWipeCycles));
      clear_pending_ = false;
    }

    // Acceptance
    accepted_ = dut_->cmd_valid_i && dut_->cmd_ready_o;
    if (accepted_) {
      accept_cycle_ = cycle_;
      if (halt_) error("command accepted during halt");
      if (offered_ == nullptr) fatal("testbench: acceptance without an offer");
      last_ = prepare(*offered_);
      accept(last_);
    }

    // Faults
    if (dut_->fault_valid_o) {
      if (faults_expected_.empty()) {
        error("fault_o status %02x with no command to drop", dut_->fault_status_o);
      } else {
        if (dut_->fault_status_o != kSlotOwner) {
          error("fault_o status %02x, expected ST_SLOT_OWNER", dut_->fault_status_o);
        }
        trace_.push_back({cycle_, 2, 0});
        faults_expected_.pop_front();
      }
    }
    while (!faults_expected_.empty() && cycle_ > faults_expected_.front().first + kFaultWindow) {
      error("no fault_o for dropped %s", faults_expected_.front().second.c_str());
      faults_expected_.pop_front();
    }

    // Watchdog
    for (int k = 0; k < kSlots; ++k) {
      const Task& t = pending_[k];
      if (t.active && cycle_ - t.accepted > kDoneWatchdog) {
        fatal("watchdog: %s on slot %d accepted at cycle %llu not done within %llu cycles",
              t.what.c_str(), k, static_cast<unsigned long long>(t.accepted),
              static_cast<unsigned long long>(kDoneWatchdog));
      }
    }

    // Halt
    if (halt_) {
      if (cycle_ == halt_start_) {
        drop_all();
        clear_pending_ = false;  // a halt cancels the done pulses of a CLEAR
      }
      if (idle) {
        if (!halt_idle_) halt_idle_cycle_ = cycle_;
        halt_idle_ = true;
      } else if (halt_idle_) {
        error("idle_o fell while halt_i is held");
        halt_idle_ = false;
      } else if (cycle_ == halt_start_ + kWipeCycles + 1) {
        error("idle_o not high within %llu cycles of halt_i",
              static_cast<unsigned long long>(kWipeCycles));
      }
    }

    // Busy and idle
    if (!halt_ && !clear_pending_) {
      bool running = false;
      for (int k = 0; k < kSlots; ++k) {
        bool bit = (busy >> k) & 1;
        const Task& t = pending_[k];
        if (t.active && t.accepted < cycle_) {
          running = true;
          if (!bit && !busy_reported_[k]) {
            error("slot_busy_o[%d] low while %s runs", k, t.what.c_str());
            busy_reported_[k] = true;
          }
        } else if (!t.active && cycle_ >= busy_free_from_[k] && bit && !busy_reported_[k]) {
          error("slot_busy_o[%d] high with nothing accepted on the slot", k);
          busy_reported_[k] = true;
        }
      }
      if (running && idle) error("idle_o high while a command runs");
    }
  }

  bool sibling_busy(int k) {
    if (pending_[k].active) return true;
    if (done_cycle_[k] != 0 && done_cycle_[k] + 1 >= cycle_) {
      fatal("testbench: load beside slot %d in the cycle after its done pulse", k);
    }
    return false;
  }

  void accept(const Prepared& p) {
    const Command& cmd = p.cmd;
    trace_.push_back({cycle_, 0, cmd.op * 16 + cmd.slot});
    if (log_) {
      std::printf("cycle %llu accept %s%s\n", static_cast<unsigned long long>(cycle_),
                  describe(cmd).c_str(), p.fault ? (" (fault: " + p.reason + ")").c_str() : "");
    }
    if (p.fault) {
      faults_expected_.push_back({cycle_, describe(cmd) + " (" + p.reason + ")"});
      for (int k : p.slots) busy_free_from_[k] = std::max(busy_free_from_[k], cycle_ + kFaultWindow + 1);
      return;
    }
    if (cmd.op == kClear) {
      drop_all();
      clear_pending_ = true;
      clear_accept_ = cycle_;
      return;
    }
    for (int k : p.slots) {
      if (pending_[k].active) {
        error("%s accepted while slot %d still runs %s", describe(cmd).c_str(), k,
              pending_[k].what.c_str());
      } else if (done_cycle_[k] == cycle_ && cycle_ != 0) {
        error("%s accepted in the cycle of the done pulse of slot %d", describe(cmd).c_str(), k);
      }
      pending_[k] = p.tasks[k];
      pending_[k].accepted = cycle_;
      busy_reported_[k] = false;
    }
    if (cmd.op == kModLoad) {
      for (int k : p.slots) load_slot(k, cmd.mod_id, cmd.words, p.tasks[k].modulus);
    }
  }

  void load_slot(int k, int mod_id, int s, const Words& n) {
    int base = 2 * half_of(k);
    if (context_of(k) == 0 && s > kNarrowWords) slot_[base + 1] = {};
    if (context_of(k) == 1 && slot_[base].loaded && slot_[base].words > kNarrowWords) {
      slot_[base] = {};
    }
    slot_[k] = {true, mod_id, s, n};
  }

  void finish(int k) {
    trace_.push_back({cycle_, 1, 1 << k});
    if (log_) std::printf("cycle %llu done slot %d\n", static_cast<unsigned long long>(cycle_), k);
    Task& t = pending_[k];
    done_cycle_[k] = cycle_;
    busy_free_from_[k] = cycle_ + 2;
    if (!t.active) {
      error("done_o[%d] with no command accepted on the slot", k);
      return;
    }
    if (t.accepted == cycle_) error("done_o[%d] in the cycle of acceptance", k);
    if (t.product) {
      int s = static_cast<int>(t.expected.size());
      int missing = static_cast<int>(std::count(t.written.begin(), t.written.end(), 0));
      Words got = peek(t.dest, s);
      if (missing) error("%s: done_o with %d result words not written", t.what.c_str(), missing);
      if (got != t.expected || !below(got, t.modulus)) {
        error("%s accepted at cycle %llu\n  N   %s\n  exp %s\n  got %s", t.what.c_str(),
              static_cast<unsigned long long>(t.accepted), hex(t.modulus).c_str(),
              hex(t.expected).c_str(), hex(got).c_str());
      }
      for (int i = 0; i < s; ++i) memory_.golden[(t.dest + i) % kMemWords] = t.expected[i];
      Buffer& buffer = buffer_[half_of(k)];
      buffer.valid = true;
      buffer.value = t.expected;
      buffer.tag = t.dest;
      ++products_;
    }
    t = Task{};
  }

  // CLEAR or halt: nothing in flight may write or finish
  void drop_all() {
    for (auto& t : pending_) t = Task{};
    for (auto& m : slot_) m = SlotModel{};
    for (auto& b : buffer_) b.valid = false;
  }

  void check_write(int addr, uint64_t value) {
    for (auto& t : pending_) {
      if (!t.product) continue;
      int s = static_cast<int>(t.expected.size());
      int index = (addr - t.dest + kMemWords) % kMemWords;
      if (index >= s) continue;
      if (value != t.expected[index]) {
        error("%s wrote word %d at %03x: %016llx, expected %016llx", t.what.c_str(), index, addr,
              static_cast<unsigned long long>(value),
              static_cast<unsigned long long>(t.expected[index]));
      }
      t.written[index] = 1;
      memory_.golden[addr] = t.expected[index];
      return;
    }
    error("write of %016llx to %03x outside every destination in flight",
          static_cast<unsigned long long>(value), addr);
  }

  static bool overlaps(int a, int b, int size_a, int size_b) { return a < b + size_b && b < a + size_a; }

  void check_aligned(int addr, int s, const char* what) {
    if (addr & 3) fatal("testbench: %s address %03x not aligned", what, addr);
    if (addr + s > kMemWords) fatal("testbench: %s at %03x runs past the memory", what, addr);
  }

  Words read_golden(int addr, int s) const {
    Words w(s);
    for (int i = 0; i < s; ++i) w[i] = memory_.golden[(addr + i) % kMemWords];
    return w;
  }

  // A forwarded source comes from the buffer only when its tag matches. Beside
  // a running product on that half the copy may also come from memory, so the
  // memory copy must then hold the same words and stay out of every
  // destination in flight.
  Words source(const Command& cmd, int index, int s) {
    int addr = cmd.src[index];
    check_aligned(addr, s, "source");
    Words memory = read_golden(addr, s);
    if (!cmd.forward[index]) return memory;
    int half = cmd.half[index] & 1;
    const Buffer& buffer = buffer_[half];
    if (!buffer.valid || buffer.tag != addr) return memory;
    if (static_cast<int>(buffer.value.size()) != s) fatal("testbench: forwarded s differs");
    if (!half_quiet(half)) {
      if (memory != buffer.value) fatal("testbench: forwarded beside a write-back, memory differs");
      for (int i = 0; i < s; ++i) {
        if (in_flight_window(addr + i)) fatal("testbench: forwarded source in a destination");
      }
    }
    return buffer.value;
  }

  void drive(const Command& cmd) {
    dut_->cmd_valid_i = 1;
    dut_->cmd_op_i = cmd.op;
    dut_->cmd_owner_i = cmd.owner;
    dut_->cmd_slot_i = cmd.slot;
    dut_->cmd_mod_id_i = cmd.mod_id;
    dut_->cmd_both_halves_i = cmd.both_halves;
    dut_->cmd_words_i = cmd.words & 0x7f;
    unsigned forward = 0, half = 0;
    uint64_t src = 0;
    for (int i = 0; i < 3; ++i) {
      forward |= (cmd.forward[i] ? 1u : 0u) << i;
      half |= static_cast<unsigned>(cmd.half[i] & 1) << i;
      src |= static_cast<uint64_t>(cmd.src[i] & (kMemWords - 1)) << (kAddrBits * i);
    }
    dut_->cmd_forward_i = forward;
    dut_->cmd_half_i = half;
    dut_->cmd_src_i = src;
    dut_->cmd_dest_i = (cmd.dest[0] & (kMemWords - 1)) |
                       ((cmd.dest[1] & (kMemWords - 1)) << kAddrBits);
  }

  std::unique_ptr<Vtb_mont> dut_;
  std::mt19937_64 rng_;
  std::mt19937_64 noise_{0x5eed};
  OperandMemory memory_;
  std::array<SlotModel, kSlots> slot_;
  std::array<Buffer, 2> buffer_;
  std::array<Task, kSlots> pending_;
  std::array<uint64_t, kSlots> done_cycle_{};
  std::array<uint64_t, kSlots> busy_free_from_{};
  std::array<bool, kSlots> busy_reported_{};
  std::deque<std::pair<uint64_t, std::string>> faults_expected_;
  std::vector<Event> trace_;
  const Command* offered_ = nullptr;
  Prepared last_;
  unsigned owner_map_ = 0;
  bool accepted_ = false;
  bool log_ = false;
  uint64_t accept_cycle_ = 0;
  bool clear_pending_ = false;
  uint64_t clear_accept_ = 0;
  bool halt_ = false;
  uint64_t halt_start_ = 0;
  bool halt_idle_ = false;
  uint64_t halt_idle_cycle_ = 0;
  uint64_t cycle_ = 0;
  uint64_t writes_ = 0;
  int products_ = 0;
  int errors_ = 0;
  int group_errors_ = 0;
  int reports_ = 0;
  std::string group_ = "reset";
};

// =============================================================================
// Stimulus
// =============================================================================

int region(int slot, Region r) { return slot * kSlotSpan + r * kRegionWords; }

class Stimulus {
 public:
  explicit Stimulus(Harness& h) : h_(h), rng_(h.rng()) {}

  std::mt19937_64& rng() { return rng_; }

  // Fixed places and slot fields keep a command pattern identical between runs
  void set_fixed(bool fixed) { fixed_ = fixed; }

  // A command offered while its slot still reads operands keeps its own in
  // the spare region, two halves of 32 words
  void set_waiting(bool waiting) { waiting_ = waiting; }

  // An aligned place for s words inside a region
  int place(int slot, Region r, int s) {
    if (waiting_ && (r == kRegionA || r == kRegionB)) {
      if (s > kRegionWords / 2) std::abort();
      return region(slot, kRegionSpare) + (r == kRegionB ? kRegionWords / 2 : 0);
    }
    if (fixed_) return region(slot, r);
    int room = (kRegionWords - s) / 4;
    return region(slot, r) + 4 * static_cast<int>(rng_() % (room + 1));
  }

  // MOD_LOAD of a given modulus; returns the accepting cycle
  uint64_t load(int slot, int mod_id, const Words& n, bool both = false) {
    Command cmd = load_command(slot, mod_id, n, both);
    h_.wait_free(with_siblings(cmd));
    return h_.issue(cmd);
  }

  // Named slots, and the contexts beside them that the load takes over
  std::vector<int> with_siblings(const Command& cmd) const {
    std::vector<int> slots = named(cmd);
    for (int k : named(cmd)) {
      const SlotModel& sibling = h_.slot(k ^ 1);
      bool unloads = context_of(k) == 0 ? cmd.words > kNarrowWords
                                        : sibling.loaded && sibling.words > kNarrowWords;
      if (unloads) slots.push_back(k ^ 1);
    }
    return slots;
  }

  Command load_command(int slot, int mod_id, const Words& n, bool both = false) {
    int addr = place(slot, kRegionN, static_cast<int>(n.size()));
    h_.put(addr, n);
    Command cmd;
    cmd.op = kModLoad;
    cmd.owner = h_.owner(slot);
    cmd.slot = slot;
    cmd.mod_id = mod_id;
    cmd.both_halves = both;
    cmd.words = static_cast<int>(n.size());
    cmd.src[0] = addr;
    return cmd;
  }

  // Operand from memory, or forwarded from a half's buffer. With overwrite
  // the memory copy is replaced by noise so that only the buffer holds it.
  void operand(Command& cmd, int index, int home, Region r, const Words& value, int forward_half,
               bool overwrite = true) {
    int s = cmd.words;
    if (forward_half < 0) {
      int addr = place(home, r, s);
      h_.put(addr, value);
      cmd.src[index] = addr;
      return;
    }
    const Buffer& buffer = h_.buffer(forward_half);
    int addr = buffer.tag >= 0 ? buffer.tag : place(home, kRegionC, s);
    cmd.forward[index] = true;
    cmd.half[index] = forward_half;
    cmd.src[index] = addr;
    if (!buffer.valid) {
      h_.put(addr, value);
    } else if (overwrite) {
      Words noise(s);
      for (auto& w : noise) w = rng_();
      h_.put(addr, noise);
    }
  }

  Command mul_command(int slot, const Words& a, const Words& b, int forward_a = -1,
                      int forward_b = -1, bool overwrite = true) {
    const SlotModel& m = h_.slot(slot);
    Command cmd;
    cmd.op = kMul;
    cmd.owner = h_.owner(slot);
    cmd.slot = slot;
    cmd.mod_id = m.mod_id;
    cmd.words = m.words;
    operand(cmd, 0, slot, kRegionA, a, forward_a, overwrite);
    operand(cmd, 1, slot, kRegionB, b, forward_b, overwrite);
    cmd.dest[0] = place(slot, kRegionDest, m.words);
    return cmd;
  }

  // A MUL with given fields, operands zero, for commands meant to fault
  Command bare_mul(int slot, int mod_id, int s) {
    Command cmd;
    cmd.op = kMul;
    cmd.owner = h_.owner(slot);
    cmd.slot = slot;
    cmd.mod_id = mod_id;
    cmd.words = s;
    int size = std::clamp(s, kMinWords, kMaxWords);
    operand(cmd, 0, slot, kRegionA, Words(size, 0), -1);
    operand(cmd, 1, slot, kRegionB, Words(size, 0), -1);
    cmd.dest[0] = place(slot, kRegionDest, size);
    return cmd;
  }

  Command pair_command(int context, const Words& a, const Words& b, const Words& c,
                       int forward_a = -1, int forward_b = -1, int forward_c = -1) {
    const SlotModel& m = h_.slot(context);
    Command cmd;
    cmd.op = kPair;
    cmd.owner = h_.owner(context);
    cmd.slot = context | (fixed_ ? 0 : static_cast<int>(rng_() % 2) << 1);
    cmd.mod_id = m.mod_id;
    cmd.words = m.words;
    operand(cmd, 0, context, kRegionA, a, forward_a);
    operand(cmd, 1, context, kRegionB, b, forward_b);
    operand(cmd, 2, context, kRegionC, c, forward_c);
    cmd.dest[0] = place(context, kRegionDest, m.words);
    cmd.dest[1] = place(2 + context, kRegionDest, m.words);
    return cmd;
  }

  uint64_t mul(int slot, const Words& a, const Words& b, int forward_a = -1, int forward_b = -1) {
    h_.wait_free({slot});
    return h_.issue(mul_command(slot, a, b, forward_a, forward_b));
  }

  uint64_t mul_random(int slot) {
    const Words& n = h_.slot(slot).modulus;
    return mul(slot, pick_operand(rng_, n), pick_operand(rng_, n));
  }

  uint64_t pair(int context, const Words& a, const Words& b, const Words& c) {
    h_.wait_free({context, 2 + context});
    return h_.issue(pair_command(context, a, b, c));
  }

  // Operands below both halves' moduli
  const Words& pair_modulus(int context) const {
    const Words& n0 = h_.slot(context).modulus;
    const Words& n1 = h_.slot(2 + context).modulus;
    return below(n0, n1) ? n0 : n1;
  }

  uint64_t pair_random(int context) {
    const Words& low = pair_modulus(context);
    return pair(context, pick_operand(rng_, low), pick_operand(rng_, low), pick_operand(rng_, low));
  }

  static std::vector<int> named(const Command& cmd) {
    if (cmd.op == kClear) return {};
    if (cmd.op == kPair || (cmd.op == kModLoad && cmd.both_halves)) {
      return {context_of(cmd.slot), 2 + context_of(cmd.slot)};
    }
    return {cmd.slot};
  }

  void clear() {
    Command cmd;
    cmd.op = kClear;
    h_.drain();
    h_.issue(cmd);
    h_.drain();
  }

 private:
  Harness& h_;
  std::mt19937_64& rng_;
  bool fixed_ = false;
  bool waiting_ = false;
};

// =============================================================================
// Groups
// =============================================================================

// Reference and memory model against independent checks
void group_reference(Harness& h) {
  h.begin_group("reference");
  auto& rng = h.rng();
  for (int round = 0; round < 400; ++round) {
    int s = kMinWords + round % (kMaxWords - kMinWords + 1);
    Words n = make_modulus(rng, s, random_style(rng));
    Words a = pick_operand(rng, n), b = pick_operand(rng, n);
    Words want = mont_cios(a, b, n);
    Words got = mont_ref(a, b, n);
    if (got != want || !below(got, n)) {
      h.error("reference s=%d differs from digit-serial CIOS\n  N %s", s, hex(n).c_str());
    }
  }

  // A round trip through R^2 mod N gives the operand back
  Words n = make_modulus(rng, 5, Style::kRandom);
  Words a = random_below(rng, n);
  Words back = mont_ref(mont_ref(a, small_value(5, 1), n), small_value(5, 1), n);
  Bn r2(BN_new()), bn_n = to_bn(n);
  BN_set_bit(r2.get(), 2 * 64 * 5);
  BN_mod(r2.get(), r2.get(), bn_n.get(), g_ctx);
  Words restored = mont_ref(mont_ref(back, from_bn(r2.get(), 5), n), from_bn(r2.get(), 5), n);
  if (restored != a) h.error("reference does not invert with R^2");

  // Memory model: latency, write at the grant, refusal rate, bank rule
  OperandMemory memory;
  memory.words[0x105] = 0x1234;
  memory.grant_read(1, 0x105);
  memory.grant_write(0x105, 0x5678);
  if (memory.words[0x105] != 0x5678) h.error("memory model: write did not land at the grant");
  for (int cycle = 0; cycle <= 3; ++cycle) {
    bool due = memory.due(1).valid;
    if (due != (cycle == kReadLatency) || (due && memory.due(1).value != 0x1234)) {
      h.error("memory model: read data not due exactly %d cycles after the grant", kReadLatency);
    }
    memory.advance();
  }
  memory.set_refusal(0.25, 7);
  int refused = 0;
  for (int i = 0; i < 20000; ++i) refused += memory.refuse();
  if (refused < 4600 || refused > 5400) h.error("memory model: refusal rate %d in 20000", refused);
  if (OperandMemory::bank_ok(2, 0x101) || !OperandMemory::bank_ok(1, 0x101)) {
    h.error("memory model: bank rule");
  }
  h.end_group();
}

// Every s on every slot that takes it, PAIR beside MUL
void group_sizes(Harness& h, int products) {
  h.begin_group("sizes");
  Stimulus st(h);
  auto& rng = st.rng();
  h.set_refusal(0.1);
  for (int s = kMinWords; s <= kMaxWords; ++s) {
    bool edge = s == 3 || s == 16 || s == 17 || s == 32 || s == 33 || s == 64;
    int rounds = edge ? products + 2 : products;
    Words one = small_value(s, 1);
    if (s <= kNarrowWords) {
      Words n0 = make_modulus(rng, s, random_style(rng));
      Words n1 = make_modulus(rng, s, random_style(rng));
      st.load(0, 1, n0, true);
      st.load(1, 2, n1, true);
      for (int k = 0; k < kSlots; ++k) st.mul(k, one, one);
      for (int i = 0; i < rounds; ++i) {
        for (int k = 0; k < kSlots; ++k) st.mul_random(k);
        st.pair_random(0);
        st.mul_random(1);
        st.mul_random(3);
        st.pair_random(1);
        st.mul_random(0);
        st.mul_random(2);
      }

      // Own moduli on each half, same mod_id and s
      st.load(2, 1, make_modulus(rng, s, random_style(rng)));
      st.pair_random(0);
      st.mul_random(1);
      st.mul_random(3);
    } else {
      Words n0 = make_modulus(rng, s, random_style(rng));
      Words n2 = make_modulus(rng, s, random_style(rng));
      st.load(0, 3, n0);
      st.load(2, 0, n2);
      st.mul(0, one, one);
      st.mul(2, one, one);
      for (int i = 0; i < rounds; ++i) {
        st.mul_random(0);
        st.mul_random(2);
      }
      st.load(0, 1, n2, true);
      for (int i = 0; i < rounds; ++i) st.pair_random(0);
    }
    h.drain();
  }
  h.set_refusal(0.0);
  h.end_group();
}

// All-ones moduli
void group_all_ones(Harness& h) {
  h.begin_group("all-ones");
  Stimulus st(h);
  auto& rng = st.rng();
  h.set_refusal(0.1);
  for (int s : {3, 5, 6, 9, 16, 17, 33, 61, 62, 63, 64}) {
    Words n = make_modulus(rng, s, Style::kAllOnes);
    Words top = minus_one(n), zero(s, 0), one = small_value(s, 1);
    std::vector<std::pair<Words, Words>> cases = {
        {top, top}, {top, zero}, {zero, zero}, {one, top}, {top, one}, {one, one}};
    for (int i = 0; i < 4; ++i) cases.push_back({random_below(rng, n), top});
    bool narrow = s <= kNarrowWords;
    std::vector<int> slots = narrow ? std::vector<int>{0, 1, 2, 3} : std::vector<int>{0, 2};
    st.load(0, 2, n, true);
    if (narrow) st.load(1, 3, n, true);
    for (size_t i = 0; i < cases.size(); ++i) {
      for (int k : slots) {
        const auto& c = cases[(i + k) % cases.size()];
        st.mul(k, c.first, c.second);
      }
    }
    st.pair(0, top, top, zero);
    if (narrow) st.pair(1, top, one, top);
    h.drain();
  }
  h.set_refusal(0.0);
  h.end_group();
}

// Forwarding from both halves' buffers
void group_forward(Harness& h) {
  h.begin_group("forward");
  Stimulus st(h);
  auto& rng = st.rng();
  h.set_refusal(0.1);
  std::vector<int> sizes = {3, 4, 16, 17, 32, 33, 64};
  for (int i = 0; i < 6; ++i) sizes.push_back(kMinWords + static_cast<int>(rng() % 62));
  for (int s : sizes) {
    Words n = make_modulus(rng, s, random_style(rng));
    st.load(0, 1, n, true);
    for (int half = 0; half < 2; ++half) {
      int slot = 2 * half, other = 2 * (1 - half);

      // Result on this half, then each operand forwarded in turn
      st.mul(slot, random_below(rng, n), random_below(rng, n));
      h.drain();
      st.mul(slot, Words(), random_below(rng, n), half, -1);
      h.drain();
      st.mul(slot, random_below(rng, n), Words(), -1, half);
      h.drain();

      // Into the other half, then a product on this half right behind it
      st.mul(other, Words(), pick_operand(rng, n), half, -1);
      st.mul_random(slot);
      h.drain();

      // A tag that does not match reads operand memory
      Words stored = random_below(rng, n);
      Command cmd = st.mul_command(slot, Words(), random_below(rng, n), half, -1);
      cmd.src[0] = st.place(slot, kRegionC, s);
      h.put(cmd.src[0], stored);
      h.wait_free({slot});
      h.issue(cmd);
      h.drain();
    }

    // Both halves' results of a PAIR, into a PAIR and into a MUL
    st.pair(0, random_below(rng, n), random_below(rng, n), random_below(rng, n));
    h.drain();
    h.wait_free({0, 2});
    h.issue(st.pair_command(0, Words(), Words(), random_below(rng, n), 0, 1, -1));
    h.drain();
    h.wait_free({2});
    h.issue(st.mul_command(2, Words(), Words(), 1, 0));
    h.drain();

    // Context 1 producing for both contexts
    if (s <= kNarrowWords) {
      st.load(1, 2, n, true);
      st.mul_random(3);
      h.drain();
      st.mul(1, random_below(rng, n), Words(), -1, 1);
      st.mul(0, Words(), random_below(rng, n), 1, -1);
      h.drain();
    }
  }

  // Copies from a buffer while the other context writes back into it, at
  // offsets swept across that write-back
  for (int half = 0; half < 2; ++half) {
    Words n = make_modulus(rng, 16, Style::kRandom);
    st.load(0, 1, n, true);
    st.load(1, 2, n, true);
    h.drain();
    uint64_t accepted = st.mul_random(2 * half + 1);
    h.drain();
    int length = static_cast<int>(h.last_done(2 * half + 1) - accepted);
    for (int offset = length - 16; offset <= length + 4; offset += 2) {
      st.mul_random(2 * half);
      h.drain();
      st.mul_random(2 * half + 1);
      h.step(std::max(0, offset));
      int target = offset % 4 < 2 ? 2 * (1 - half) : 2 * half;
      h.wait_free({target});
      h.issue(st.mul_command(target, Words(), random_below(rng, n), half, -1, false));
      h.drain();
    }
  }
  h.set_refusal(0.0);
  h.end_group();
}

// Random back-to-back commands on all four slots
class RandomIssuer {
 public:
  explicit RandomIssuer(Harness& h) : h_(h), st_(h), rng_(h.rng()) {}

  void run(int commands) {
    int issued = 0;
    uint64_t waiting_since = h_.cycle();
    while (issued < commands) {
      Command cmd;
      if (!choose(cmd)) {
        h_.step();
        if (h_.cycle() - waiting_since > kDoneWatchdog) h_.fatal("random issuer found no free slot");
        continue;
      }
      if (cmd.op == kModLoad && st_.with_siblings(cmd).size() > Stimulus::named(cmd).size()) {
        ++takeovers_;
      }
      forwarded_ += cmd.forward[0] + cmd.forward[1] + cmd.forward[2];
      ++kinds_[kind_];
      h_.issue(cmd);
      ++issued;
      waiting_since = h_.cycle();
      if (rng_() % 150 == 0) {
        h_.drain();
        h_.set_owner_map(static_cast<unsigned>(rng_()));
      }
    }
    h_.drain();
    std::printf("random: %d MOD_LOAD (%d on both halves, %d taking over a context), %d MUL, "
                "%d PAIR, %d forwarded operands, %d commands offered to a busy slot\n",
                kinds_[0] + kinds_[3], kinds_[3], takeovers_, kinds_[1] + kinds_[4], kinds_[2],
                forwarded_, kinds_[4]);
  }

 private:
  bool choose(Command& cmd) {
    std::vector<std::pair<int, int>> options;  // kind, slot or context
    for (int k = 0; k < kSlots; ++k) {
      if (!h_.slot_free(k)) {
        // Now and then a command for a busy slot, which must wait for it
        if (since_waiting_ > 40 && h_.slot_pending(k) && h_.slot(k).loaded &&
            h_.slot(k).words <= kRegionWords / 2 && !spare_in_use_[k] && rng_() % 8 == 0) {
          options.push_back({4, k});
        }
        continue;
      }

      if (fresh_[k]) {
        reload_[k] = rng_() % 8 == 0;
        fresh_[k] = false;
      }
      bool wants_load = !h_.slot(k).loaded || reload_[k];

      // Half of the time a context waits for its partner on the other half,
      // so that PAIRs and loads of both halves come up
      if ((pair_ready(context_of(k)) || wants_load) && !h_.slot_free(k ^ 2) &&
          h_.owner(k) == h_.owner(k ^ 2)) {
        if (hold_until_[k] == 0) hold_until_[k] = h_.cycle() + (rng_() % 2 ? kDoneWatchdog / 4 : 1);
        if (h_.cycle() < hold_until_[k]) continue;
      }
      if (wants_load) {
        if (load_limit(k) < kMinWords) continue;
        bool both = h_.slot_free(k ^ 2) && h_.owner(k) == h_.owner(k ^ 2) &&
                    load_limit(k ^ 2) >= kMinWords && rng_() % 4 != 0;
        options.push_back({both ? 3 : 0, k});
      } else {
        options.push_back({1, k});
      }
    }
    for (int c = 0; c < 2; ++c) {
      if (pair_ready(c) && h_.slot_free(c) && h_.slot_free(2 + c)) {
        options.push_back({2, c});
        options.push_back({2, c});
      }
    }
    if (options.empty()) return false;
    auto [kind, index] = options[rng_() % options.size()];
    kind_ = kind;
    if (kind == 2 || kind == 3) {
      int c = context_of(index);
      spare_in_use_[c] = spare_in_use_[c + 2] = false;
      hold_until_[c] = hold_until_[c + 2] = 0;
      fresh_[c] = fresh_[c + 2] = true;
    } else {
      spare_in_use_[index] = kind == 4;
      hold_until_[index] = 0;
      fresh_[index] = true;
    }
    since_waiting_ = kind == 4 ? 0 : since_waiting_ + 1;
    switch (kind) {
      case 0:
        cmd = load(index, false);
        break;
      case 1:
        cmd = mul(index, true);
        break;
      case 2:
        cmd = pair(index);
        break;
      case 3:
        cmd = load(index, true);
        break;
      default:
        st_.set_waiting(true);
        cmd = mul(index, false);
        st_.set_waiting(false);
        break;
    }
    return true;
  }

  bool pair_ready(int c) const {
    const SlotModel& m0 = h_.slot(c);
    const SlotModel& m1 = h_.slot(2 + c);
    return m0.loaded && m1.loaded && m0.words == m1.words && m0.mod_id == m1.mod_id &&
           h_.owner(c) == h_.owner(2 + c);
  }

  // Largest s a MOD_LOAD on slot k may take. A load that unloads the other
  // context of the half is chosen only while that context is free and has the
  // same owner.
  int load_limit(int k) const {
    int sibling = k ^ 1;
    bool may_unload = h_.slot_free(sibling) && h_.owner(sibling) == h_.owner(k);
    if (context_of(k) == 1) {
      const SlotModel& m = h_.slot(sibling);
      if (m.loaded && m.words > kNarrowWords && !may_unload) return 0;
      return kNarrowWords;
    }
    return may_unload ? kMaxWords : kNarrowWords;
  }

  int pick_size(int limit) {
    static const int edges[] = {3, 5, 6, 9, 16, 17, 32, 33, 64};
    if (rng_() % 3 == 0) {
      int s = edges[rng_() % 9];
      if (s <= limit) return s;
    }
    return kMinWords + static_cast<int>(rng_() % (limit - kMinWords + 1));
  }

  Command load(int k, bool both) {
    int limit = load_limit(k);
    if (both) limit = std::min(limit, load_limit(k ^ 2));
    int s = pick_size(limit);
    Words n = make_modulus(rng_, s, random_style(rng_));
    Command cmd = st_.load_command(k, static_cast<int>(rng_() % 4), n, both);
    if (both) cmd.slot = context_of(k) | (static_cast<int>(rng_() % 2) << 1);
    return cmd;
  }

  // A half whose buffer holds a result of s words. A quiet half gets its
  // memory copy overwritten; beside a running product the copy is kept.
  int forward_half(int s, bool& overwrite) {
    if (rng_() % 3 != 0) return -1;
    int half = static_cast<int>(rng_() % 2);
    const Buffer& b = h_.buffer(half);
    if (!b.valid || static_cast<int>(b.value.size()) != s) return -1;
    overwrite = h_.half_quiet(half);
    if (!overwrite) {
      if (h_.peek(b.tag, s) != b.value) return -1;
      for (int i = 0; i < s; ++i) {
        if (h_.in_flight_window(b.tag + i)) return -1;
      }
    }
    return half;
  }

  Command mul(int k, bool allow_forward) {
    const SlotModel& m = h_.slot(k);
    bool overwrite_a = true, overwrite_b = true;
    int fa = allow_forward ? forward_half(m.words, overwrite_a) : -1;
    int fb = allow_forward ? forward_half(m.words, overwrite_b) : -1;
    if (fa >= 0 && fb >= 0 && overwrite_a != overwrite_b) fb = -1;
    Words a = fa >= 0 ? h_.buffer(fa).value : pick_operand(rng_, m.modulus);
    Words b = fb >= 0 ? h_.buffer(fb).value : pick_operand(rng_, m.modulus);
    if (fb >= 0 && !product_fits(a, b, m.modulus)) {
      fb = -1;
      b = pick_operand(rng_, m.modulus);
    }
    if (fa >= 0 && !product_fits(a, b, m.modulus)) {
      fa = -1;
      a = pick_operand(rng_, m.modulus);
    }
    return st_.mul_command(k, a, b, fa, fb, overwrite_a && overwrite_b);
  }

  Command pair(int c) {
    const Words& low = st_.pair_modulus(c);
    int s = h_.slot(c).words;
    bool overwrite = true;
    int fa = forward_half(s, overwrite);
    if (!overwrite) fa = -1;
    Words a = fa >= 0 ? h_.buffer(fa).value : pick_operand(rng_, low);
    Words b = pick_operand(rng_, low), cc = pick_operand(rng_, low);
    if (fa >= 0 && (!product_fits(a, b, h_.slot(c).modulus) ||
                    !product_fits(a, cc, h_.slot(2 + c).modulus))) {
      fa = -1;
      a = pick_operand(rng_, low);
    }
    return st_.pair_command(c, a, b, cc, fa, -1, -1);
  }

  Harness& h_;
  Stimulus st_;
  std::mt19937_64& rng_;
  std::array<bool, kSlots> spare_in_use_{};
  std::array<uint64_t, kSlots> hold_until_{};
  std::array<bool, kSlots> fresh_{true, true, true, true};
  std::array<bool, kSlots> reload_{};
  std::array<int, 5> kinds_{};
  int since_waiting_ = 0;
  int kind_ = 0;
  int takeovers_ = 0;
  int forwarded_ = 0;
};

void group_random(Harness& h, int commands, double refusal) {
  h.begin_group("random");
  h.set_refusal(refusal);
  Stimulus(h).clear();
  h.set_owner_map(static_cast<unsigned>(h.rng()()));
  RandomIssuer issuer(h);
  issuer.run(commands);
  h.set_owner_map(0);
  h.set_refusal(0.0);
  h.end_group();
}

// Same command pattern with other values must take the same cycles
struct PatternStep {
  int op;
  int slot;
  int words;
  bool both;
};

std::vector<Event> run_pattern(Harness& h, const std::vector<PatternStep>& pattern, int flavour,
                               double refusal) {
  Stimulus st(h);
  st.set_fixed(true);
  auto& rng = st.rng();
  st.clear();
  h.step(4);
  h.set_refusal(refusal, 99);
  h.trace().clear();
  uint64_t base = h.cycle();
  for (const auto& p : pattern) {
    if (p.op == kModLoad) {
      Words n = make_modulus(rng, p.words, flavour == 2 ? Style::kAllOnes : random_style(rng));
      Command cmd = st.load_command(p.slot, 1, n, p.both);
      h.wait_free(Stimulus::named(cmd));
      h.issue(cmd);
      continue;
    }
    int slot = p.slot;
    const Words& low = p.op == kPair ? st.pair_modulus(slot) : h.slot(slot).modulus;
    auto value = [&](int i) {
      if (flavour == 2) return i % 2 ? minus_one(low) : Words(low.size(), 0);
      return random_below(rng, low);
    };
    if (p.op == kMul) {
      h.wait_free({slot});
      h.issue(st.mul_command(slot, value(1), value(2)));
    } else {
      h.wait_free({slot, 2 + slot});
      h.issue(st.pair_command(slot, value(1), value(1), value(2)));
    }
  }
  h.drain();
  std::vector<Event> events = h.trace();
  for (auto& e : events) e.cycle -= base;
  h.set_refusal(0.0);
  return events;
}

void group_constant_time(Harness& h) {
  h.begin_group("constant-time");
  std::vector<PatternStep> narrow = {
      {kModLoad, 0, 16, true}, {kModLoad, 1, 9, false}, {kModLoad, 3, 16, false},
      {kPair, 0, 16, false},   {kMul, 1, 9, false},     {kMul, 3, 16, false},
      {kMul, 1, 9, false},     {kPair, 0, 16, false},   {kMul, 3, 16, false},
      {kMul, 0, 16, false},    {kMul, 2, 16, false},    {kMul, 1, 9, false}};
  std::vector<PatternStep> wide = {
      {kModLoad, 0, 64, false}, {kModLoad, 2, 33, false}, {kMul, 0, 64, false},
      {kMul, 2, 33, false},     {kMul, 2, 33, false},     {kModLoad, 2, 64, false},
      {kMul, 2, 64, false},     {kModLoad, 0, 40, true},  {kPair, 0, 40, false}};
  int index = 0;
  for (const auto* pattern : {&narrow, &wide}) {
    for (double refusal : {0.0, 0.15}) {
      std::vector<Event> first = run_pattern(h, *pattern, 0, refusal);
      for (int flavour : {1, 2}) {
        std::vector<Event> other = run_pattern(h, *pattern, flavour, refusal);
        size_t i = 0;
        while (i < first.size() && i < other.size() && first[i].cycle == other[i].cycle &&
               first[i].kind == other[i].kind && first[i].value == other[i].value) {
          ++i;
        }
        if (i != first.size() || i != other.size()) {
          h.error("pattern %d refusal %.2f values %d: event %zu at cycle %lld, first run %lld",
                  index, refusal, flavour, i,
                  i < other.size() ? static_cast<long long>(other[i].cycle) : -1LL,
                  i < first.size() ? static_cast<long long>(first[i].cycle) : -1LL);
        }
      }
    }
    ++index;
  }
  h.end_group();
}

// Figures of the budgets
void report(const char* item, uint64_t value, int budget) {
  std::printf("MEASURE %s: %llu cycles (budget %d%s)\n", item, static_cast<unsigned long long>(value),
              budget, static_cast<int64_t>(value) > budget ? ", over budget" : "");
}

void group_measure(Harness& h) {
  h.begin_group("measure");
  Stimulus st(h);
  auto& rng = st.rng();
  h.set_refusal(0.0);

  // L_m at s = 4 with one operand forwarded
  st.clear();
  Words n4 = make_modulus(rng, 4, Style::kRandom);
  st.load(0, 0, n4);
  st.mul(0, random_below(rng, n4), random_below(rng, n4));
  h.drain();
  uint64_t accepted = st.mul(0, Words(), random_below(rng, n4), 0, -1);
  h.drain();
  report("L_m s=4 one operand forwarded", h.last_done(0) - accepted, 32);

  // One block more
  std::array<uint64_t, kMaxWords + 1> alone{};
  for (int s : {4, 8, 16, 32, 64}) {
    st.load(0, 0, make_modulus(rng, s, Style::kRandom));
    h.drain();
    accepted = st.mul_random(0);
    h.drain();
    alone[s] = h.last_done(0) - accepted;
  }
  report("extra cycles per block, product s=8 minus s=4", alone[8] - alone[4], 21);
  for (int s : {4, 16, 32, 64}) {
    std::printf("MEASURE product s=%d alone: %llu cycles\n", s,
                static_cast<unsigned long long>(alone[s]));
  }

  // PAIR at s = 16 on context 0 and context 1, back to back
  st.clear();
  st.load(0, 1, make_modulus(rng, 16, Style::kRandom), true);
  st.load(1, 2, make_modulus(rng, 16, Style::kRandom), true);
  h.drain();
  uint64_t first = st.pair_random(0);
  st.pair_random(1);
  h.drain();
  uint64_t last = 0;
  for (int k = 0; k < kSlots; ++k) last = std::max(last, h.last_done(k));
  report("PAIR s=16 on context 0 and on context 1, both done", last - first, 150);
  for (int k = 0; k < kSlots; ++k) {
    std::printf("MEASURE PAIR s=16 slot %d done %llu cycles after the first acceptance\n", k,
                static_cast<unsigned long long>(h.last_done(k) - first));
  }

  // Ladder steps: each context takes its next PAIR once its slots are free
  const int steps = 16;
  first = st.pair_random(0);
  st.pair_random(1);
  for (int i = 1; i < steps; ++i) {
    st.pair_random(0);
    st.pair_random(1);
  }
  h.drain();
  last = 0;
  for (int k = 0; k < kSlots; ++k) last = std::max(last, h.last_done(k));
  std::printf("MEASURE PAIR s=16 ladder of %d steps on both contexts: %.1f cycles a step\n", steps,
              static_cast<double>(last - first) / steps);

  // MOD_LOAD without contention
  for (int s : {4, 64}) {
    st.clear();
    accepted = st.load(0, 0, make_modulus(rng, s, Style::kRandom));
    h.drain();
    std::string item = "MOD_LOAD s=" + std::to_string(s);
    report(item.c_str(), h.last_done(0) - accepted, 100);
  }

  // Four s = 16 products in flight
  st.clear();
  st.load(0, 1, make_modulus(rng, 16, Style::kRandom), true);
  st.load(1, 2, make_modulus(rng, 16, Style::kRandom), true);
  h.drain();
  std::vector<uint64_t> accepts;
  for (int k : {0, 2, 1, 3}) accepts.push_back(st.mul_random(k));
  h.drain();
  last = 0;
  for (int k = 0; k < kSlots; ++k) last = std::max(last, h.last_done(k));
  uint64_t elapsed = last - accepts.front();
  uint64_t spread = accepts.back() - accepts.front();
  int s = 16, blocks = s / 4;
  int need = 4 * blocks * (s / 2 + 2 + s / 2);
  std::printf("MEASURE four s=16 MULs accepted within %llu cycles (specification 40%s)\n",
              static_cast<unsigned long long>(spread), spread > 40 ? ", over" : "");
  std::printf("MEASURE lane issue share, four s=16 products: %.3f (%d issue cycles needed in "
              "%llu cycles on two halves, computed from the products' needs)\n",
              static_cast<double>(need) / (2.0 * static_cast<double>(elapsed)), need,
              static_cast<unsigned long long>(elapsed));
  h.end_group();
}

// =============================================================================
// Groups of the fault run
// =============================================================================

// A product on a slot while faults are tried elsewhere
void background(Stimulus& st, Harness& h, int slot, int s) {
  if (!h.slot(slot).loaded || h.slot(slot).words != s) {
    st.load(slot, 3, make_modulus(st.rng(), s, Style::kRandom));
  }
  st.mul_random(slot);
}

void expect_fault(Harness& h, const Command& cmd) {
  h.wait_free(Stimulus::named(cmd));
  h.issue(cmd, true);
  h.step(static_cast<int>(kFaultWindow) + 2);
}

void group_faults(Harness& h) {
  h.begin_group("faults");
  Stimulus st(h);
  auto& rng = st.rng();
  h.set_refusal(0.1);
  Words n8 = make_modulus(rng, 8, Style::kRandom);
  Words n20 = make_modulus(rng, 20, Style::kRandom);

  // Unloaded slots, while half 1 runs
  st.clear();
  background(st, h, 2, 64);
  expect_fault(h, st.bare_mul(1, 0, 8));
  expect_fault(h, st.bare_mul(0, 0, 8));

  // CLEAR by the point sequencer
  Command clear;
  clear.op = kClear;
  clear.owner = kOwnEcc;
  expect_fault(h, clear);
  h.drain();

  // Wrong owner: MUL, MOD_LOAD, PAIR, MOD_LOAD on both halves
  st.clear();
  h.set_owner_map(0b0101);
  st.load(0, 1, n8, true);
  h.drain();
  st.load(1, 2, n8);
  background(st, h, 3, 16);
  Command cmd = st.mul_command(0, random_below(rng, n8), random_below(rng, n8));
  cmd.owner = kOwnMexp;
  expect_fault(h, cmd);
  cmd.owner = kOwnEcc;
  h.issue(cmd);
  Command load = st.load_command(1, 3, make_modulus(rng, 8, Style::kRandom));
  load.owner = kOwnEcc;
  expect_fault(h, load);
  st.mul_random(1);  // still the modulus loaded before
  h.drain();
  h.set_owner_map(0b0001);
  background(st, h, 1, 8);
  Command pair = st.pair_command(0, random_below(rng, n8), random_below(rng, n8), random_below(rng, n8));
  pair.owner = kOwnEcc;
  expect_fault(h, pair);
  pair.owner = kOwnMexp;
  expect_fault(h, pair);
  load = st.load_command(0, 2, make_modulus(rng, 8, Style::kRandom), true);
  load.owner = kOwnEcc;
  expect_fault(h, load);
  h.drain();
  h.set_owner_map(0);

  // Wrong mod_id and wrong s, while the other context and half run
  st.clear();
  st.load(0, 1, n8, true);
  st.load(1, 2, n8, true);
  background(st, h, 1, 8);
  background(st, h, 2, 8);
  cmd = st.mul_command(0, random_below(rng, n8), random_below(rng, n8));
  cmd.mod_id = 2;
  expect_fault(h, cmd);
  cmd.mod_id = 1;
  cmd.words = 12;
  expect_fault(h, cmd);
  cmd.words = 8;
  h.issue(cmd);

  // Sizes that do not fit the slot
  background(st, h, 2, 8);
  const std::vector<std::pair<int, int>> misfits = {{1, 17}, {1, 64}, {3, 20}, {0, 2},
                                                    {0, 0},  {0, 65}, {3, 127}};
  for (auto [slot, s] : misfits) {
    load = st.load_command(slot, 1, make_modulus(rng, std::clamp(s, kMinWords, kMaxWords), Style::kRandom));
    load.words = s;
    expect_fault(h, load);
  }
  st.mul_random(0);  // both contexts keep their moduli after the dropped loads
  st.mul_random(1);
  expect_fault(h, st.bare_mul(3, 2, 20));
  h.drain();

  // PAIR with one half unloaded, or holding another mod_id or s
  st.clear();
  st.load(0, 1, n8);
  background(st, h, 3, 16);
  expect_fault(h, st.pair_command(0, Words(8, 0), Words(8, 0), Words(8, 0)));
  st.load(2, 2, n8);
  expect_fault(h, st.pair_command(0, Words(8, 0), Words(8, 0), Words(8, 0)));
  st.load(2, 1, make_modulus(rng, 9, Style::kRandom));
  expect_fault(h, st.pair_command(0, Words(8, 0), Words(8, 0), Words(8, 0)));
  st.load(2, 1, n8);
  st.pair_random(0);
  h.drain();

  // A wide load beside a running context, or beside one of the other owner
  for (int s : {17, 32, 64}) {
    st.clear();
    st.load(1, 2, n8);
    background(st, h, 3, 16);
    st.mul_random(1);
    expect_fault(h, st.load_command(0, 1, make_modulus(rng, s, Style::kRandom)));
    h.drain();
    st.mul_random(1);  // context 1 was not unloaded
  }
  st.clear();
  st.load(0, 1, make_modulus(rng, 40, Style::kRandom));
  background(st, h, 2, 8);
  st.mul_random(0);
  expect_fault(h, st.load_command(1, 2, n8));
  h.drain();
  st.mul_random(0);
  st.clear();
  h.set_owner_map(0b1000);
  background(st, h, 0, 8);
  expect_fault(h, st.load_command(2, 1, n20));
  h.drain();
  h.set_owner_map(0b0010);
  st.load(1, 2, n8);
  h.drain();
  expect_fault(h, st.load_command(0, 1, n20));
  h.drain();
  st.mul_random(1);  // context 1 was not unloaded
  h.drain();
  h.set_owner_map(0b0000);

  // A new map unloads every context: a wide modulus of the previous job's
  // owner does not stop the next owner from loading context 1
  st.load(0, 1, n20);
  st.mul_random(0);
  h.drain();
  h.set_owner_map(0b1110);
  st.load(1, 2, n8);
  st.mul_random(1);
  h.drain();
  expect_fault(h, st.bare_mul(0, 1, 20));
  h.drain();
  h.set_owner_map(0b0000);

  // Context taken over by a wider load
  h.drain();
  st.load(3, 2, n8);
  background(st, h, 3, 8);
  st.load(0, 1, n20);
  expect_fault(h, st.bare_mul(1, 2, 8));
  st.mul_random(0);
  h.drain();
  st.load(1, 2, n8);
  expect_fault(h, st.bare_mul(0, 1, 20));
  st.mul_random(1);
  h.set_refusal(0.0);
  h.end_group();
}

// CLEAR and halt in operand reads, mid-product, write-back, MOD_LOAD and a wipe
void group_wipe(Harness& h) {
  Stimulus st(h);
  auto& rng = st.rng();
  for (const char* how : {"clear", "halt"}) {
    for (const char* when : {"read", "product", "write-back", "load", "clear"}) {
      if (std::strcmp(how, "clear") == 0 && std::strcmp(when, "clear") == 0) continue;
      h.begin_group(std::string("wipe ") + how + " in " + when);
      h.set_refusal(0.1);
      st.clear();
      st.load(0, 1, make_modulus(rng, 16, Style::kRandom), true);
      st.load(1, 2, make_modulus(rng, 12, Style::kRandom));
      st.mul_random(0);
      h.drain();
      std::string trigger = when;
      if (trigger == "load") {
        st.mul_random(0);
        st.mul_random(1);
        st.mul_random(2);
        h.step(static_cast<int>(rng() % 40));
        h.wait_free({3});
        h.issue(st.load_command(3, 0, make_modulus(rng, 16, Style::kRandom)));
        h.step(static_cast<int>(1 + rng() % 4));
        if (!h.slot_pending(3)) h.error("testbench: MOD_LOAD done before the wipe was placed");
      } else {
        st.load(2, 3, make_modulus(rng, 48, Style::kRandom));
        for (int k : {2, 0, 1}) st.mul_random(k);
        if (trigger == "read") {
          h.step(static_cast<int>(rng() % 3));
        } else if (trigger == "product" || trigger == "clear") {
          h.step(static_cast<int>(20 + rng() % 200));
        } else {
          uint64_t writes = h.writes(), start = h.cycle();
          while (h.writes() == writes && h.cycle() - start < kDoneWatchdog) h.step();
        }
      }
      std::array<SlotModel, kSlots> before;
      for (int k = 0; k < kSlots; ++k) before[k] = h.slot(k);
      Buffer buffer0 = h.buffer(0);

      if (std::strcmp(how, "clear") == 0) {
        Command clear;
        clear.op = kClear;
        uint64_t offered = h.cycle();
        h.issue(clear);
        if (h.cycle() - offered != 1) h.error("CLEAR not accepted in the cycle it was offered");
        h.drain();
      } else {
        if (trigger == "clear") {
          Command clear;
          clear.op = kClear;
          h.issue(clear);
          h.step(static_cast<int>(1 + rng() % 3));
        }
        h.set_halt(true);
        h.step(static_cast<int>(kWipeCycles) + 4);
        h.offer_refused(st.bare_mul(0, 1, 16), 8);
        h.step(static_cast<int>(rng() % 20));
        if (!h.halt_reached_idle()) {
          h.error("halt never reached idle_o");
        } else {
          std::printf("MEASURE halt_i to idle_o, %s: %llu cycles (limit %llu)\n", when,
                      static_cast<unsigned long long>(h.halt_idle_cycle() - h.halt_start()),
                      static_cast<unsigned long long>(kWipeCycles));
        }
        h.set_halt(false);
        h.step(2);
      }

      // Every slot unloaded
      for (int k = 0; k < kSlots; ++k) {
        int s = before[k].loaded ? before[k].words : 16;
        expect_fault(h, st.bare_mul(k, before[k].mod_id, s));
      }

      // The buffer is no longer valid, so a forwarded source with its old tag
      // reads operand memory
      Words n = make_modulus(rng, 16, Style::kRandom);
      st.load(0, 1, n, true);
      if (buffer0.tag >= 0) {
        Words stored = random_below(rng, n);
        Command cmd = st.mul_command(0, Words(), random_below(rng, n), -1, -1);
        cmd.forward[0] = true;
        cmd.half[0] = 0;
        cmd.src[0] = buffer0.tag;
        h.put(buffer0.tag, stored);
        h.issue(cmd);
      }
      h.drain();

      // A new job
      st.load(1, 2, make_modulus(rng, 16, Style::kRandom), true);
      st.pair_random(0);
      st.mul_random(1);
      st.mul_random(3);
      st.mul_random(0);
      h.set_refusal(0.0);
      h.end_group();
    }
  }
}

// =============================================================================
// Main
// =============================================================================

const char* plusarg(int argc, char** argv, const char* name) {
  size_t length = std::strlen(name);
  for (int i = 1; i < argc; ++i) {
    if (argv[i][0] == '+' && std::strncmp(argv[i] + 1, name, length) == 0) {
      const char* rest = argv[i] + 1 + length;
      if (*rest == '=') return rest + 1;
      if (*rest == '\0') return "";
    }
  }
  return nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* seed_arg = plusarg(argc, argv, "seed");
  const char* groups_arg = plusarg(argc, argv, "groups");
  const char* commands_arg = plusarg(argc, argv, "commands");
  const char* products_arg = plusarg(argc, argv, "products");
  uint64_t seed = seed_arg ? std::strtoull(seed_arg, nullptr, 0) : 1;
  int commands = commands_arg ? std::atoi(commands_arg) : 300;
  int products = products_arg ? std::atoi(products_arg) : 1;
  bool faults_allowed = plusarg(argc, argv, "pri_mont_expect_fault") != nullptr;
  std::string groups = groups_arg ? groups_arg : "reference,sizes,all-ones,forward,random,constant-time,measure";
  std::printf("seed %llu, groups %s\n", static_cast<unsigned long long>(seed), groups.c_str());

  std::set<std::string> wanted;
  for (size_t start = 0; start <= groups.size();) {
    size_t end = groups.find(',', start);
    if (end == std::string::npos) end = groups.size();
    wanted.insert(groups.substr(start, end - start));
    start = end + 1;
  }
  if ((wanted.count("faults") || wanted.count("wipe")) && !faults_allowed) {
    std::printf("FAIL faults: the fault groups need +pri_mont_expect_fault\n");
    return 1;
  }

  g_ctx = BN_CTX_new();
  int failed = 0;
  {
    Harness h(seed);
    h.set_log(plusarg(argc, argv, "log") != nullptr);
    if (wanted.count("reference")) group_reference(h);
    if (wanted.count("sizes")) group_sizes(h, products);
    if (wanted.count("all-ones")) group_all_ones(h);
    if (wanted.count("forward")) group_forward(h);
    if (wanted.count("random")) group_random(h, commands, 0.2);
    if (wanted.count("constant-time")) group_constant_time(h);
    if (wanted.count("measure")) group_measure(h);
    if (wanted.count("faults")) group_faults(h);
    if (wanted.count("wipe")) group_wipe(h);
    std::printf("%d products checked in %llu cycles, %d mismatches\n", h.products(),
                static_cast<unsigned long long>(h.cycle()), h.errors());
    failed = h.errors();
  }
  BN_CTX_free(g_ctx);
  return failed ? 1 : 0;
}
