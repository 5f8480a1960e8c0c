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
#include <functional>
#include <map>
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
constexpr int kOpmemParity = 0x42;
constexpr int kMaxReports = 30;

// Operand-memory layout, one block of regions per slot
constexpr int kSlotSpan = 384;
constexpr int kRegionWords = 64;
enum Region { kRegionN = 0, kRegionA = 1, kRegionB = 2, kRegionC = 3, kRegionDest = 4, kRegionSpare = 5 };

enum Op { kModLoad = 0, kMul = 1, kPair = 2, kClear = 3 };

// Producers of chained results: the four slots and the ALU
constexpr int kAlu = 4;
constexpr int kProducers = 5;
constexpr int kSeqCount = 16;
constexpr int kAluWords = 16;  // largest chained ALU result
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

// Name of a result in a store: issuing owner, producer and sequence number
struct Tag {
  int owner = kOwnMexp;
  int producer = 0;
  int seq = 0;
  bool operator==(const Tag& other) const {
    return owner == other.owner && producer == other.producer && seq == other.seq;
  }
};

// A chained source names two candidate producers and picks one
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
  bool chained[3] = {false, false, false};
  Tag candidate[3][2];
  int pick[3] = {0, 0, 0};
  int seq = -1;  // the harness picks a free one
};

int encode(const Tag& tag) { return (tag.owner & 1) << 7 | (tag.producer & 7) << 4 | (tag.seq & 0xf); }

Tag picked(const Command& cmd, int index) { return cmd.candidate[index][cmd.pick[index] & 1]; }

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
    if (cmd.chained[i] && cmd.op != kModLoad) {
      const Tag& t0 = cmd.candidate[i][0];
      const Tag& t1 = cmd.candidate[i][1];
      std::snprintf(text, sizeof text, " %c=chain(%d:%d.%d|%d:%d.%d pick %d)", "abc"[i], t0.owner,
                    t0.producer, t0.seq, t1.owner, t1.producer, t1.seq, cmd.pick[i]);
    } else {
      std::snprintf(text, sizeof text, " %c=%s%03x", "abc"[i],
                    cmd.forward[i] ? (cmd.half[i] ? "h1:" : "h0:") : "", cmd.src[i]);
    }
    out += text;
  }
  if (cmd.op == kMul || cmd.op == kPair) {
    std::snprintf(text, sizeof text, " seq %d", cmd.seq);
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
  int slot = -1;
  int tag = -1;
  Words value;
};

// Last result selected by a producer, with its tag
struct Stored {
  bool valid = false;
  Tag tag;
  Words value;
};

// The ALU's side of the chain as the array sees it: four stored entries with
// their words, and the tags of its running and waiting commands
struct AluRead {
  uint64_t cycle;
  int port;
  int slot;
  int row;
  bool at_last;  // asked until the slot's last select, checked in the cycle after
};

struct AluModel {
  std::array<Stored, 4> stored;
  bool running = false;
  Tag running_tag;
  Words running_value;
  uint64_t select_at = 0;
  bool waiting = false;
  Tag waiting_tag;
  Words waiting_value;
  std::array<int, 4> bad_parity{-1, -1, -1, -1};  // word of an entry given the wrong parity
  std::deque<AluRead> reads;
  int rows_read = 0;
  int rows_served = 0;
};

int alu_entry(const Tag& tag) { return (tag.owner & 1) << 1 | (tag.seq & 1); }

uint64_t wide_word(const uint32_t* data, int index) {
  return static_cast<uint64_t>(data[2 * index]) | static_cast<uint64_t>(data[2 * index + 1]) << 32;
}

// One slot's share of an accepted command
struct Task {
  bool active = false;
  bool product = false;
  int dest = 0;
  Words expected;
  Words modulus;
  std::vector<char> written;
  std::vector<std::pair<int, int>> reads;  // operand-memory sources, address and words
  std::set<int> unread;                    // words of its memory sources not yet granted
  Tag result;
  std::vector<Tag> copies;        // candidates of its chained sources
  std::vector<uint64_t> waits_for;  // tasks whose results its candidates name
  uint64_t id = 0;
  bool chained_pair = false;
  bool optional = false;  // may write back in full or not at all
  bool expect_drop = false;  // dropped while it waits, by a deliberate fault
  bool shadow = false;       // the place a MOD_LOAD takes on the context it unloads
  bool has_chain = false;    // names a chained source, so it always takes a place
  int slot = 0;
  bool started = false;
  uint64_t start_cycle = 0;
  bool selected = false;
  uint64_t select_cycle = 0;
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

struct ExpectedFault {
  uint64_t deadline;
  std::string what;
  int drop_slot;  // slot whose waiting command the fault drops
  int status;
};

struct Event {
  uint64_t cycle;
  int kind;  // 0 accept, 1 done, 2 fault, 3 last select
  int value;
};

// A command of the real pri_malu, in the testbench joined to it
enum AluOp { kAluLoadMod = 0, kAluAdd = 1, kAluSub = 2, kAluAddSub = 3, kAluSubSub = 4, kAluHalve = 6,
             kAluSelect = 7, kAluCopy = 10 };

int alu_sources(int op) {
  switch (op) {
    case kAluAddSub:
    case kAluSubSub:
      return 3;
    case kAluAdd:
    case kAluSub:
    case kAluSelect:
      return 2;
    default:
      return 1;
  }
}

struct AluCommand {
  int op = kAluAdd;
  int owner = kOwnEcc;
  int context = 0;
  int words = 4;
  int seq = 0;
  bool chained[3] = {false, false, false};
  Tag candidate[3][2];
  int pick[3] = {0, 0, 0};
  int src[3] = {0, 0, 0};
  int dest = 0;
  bool select = false;
};

struct AluTask {
  AluCommand cmd;
  Tag tag;
  bool result = false;
  Words expected;
  Words modulus;
  std::vector<char> written;
  std::vector<std::pair<int, int>> reads;
  bool selected = false;
  uint64_t select_cycle = 0;
  uint64_t accepted = 0;
  bool drop = false;
  std::vector<Tag> copies;  // candidates of its chained sources
  std::string what;
};

std::string describe_alu(const AluCommand& cmd) {
  static const char* const names[] = {"LOAD_MOD", "ADD", "SUB", "ADD_SUB", "SUB_SUB", "CMP",
                                      "HALVE",    "SELECT", "ZERO", "IMM", "COPY"};
  char text[160];
  std::snprintf(text, sizeof text, "ALU %s s=%d ctx %d owner %d seq %d", names[cmd.op % 11], cmd.words,
                cmd.context, cmd.owner, cmd.seq);
  std::string out = text;
  for (int i = 0; i < alu_sources(cmd.op); ++i) {
    if (cmd.chained[i]) {
      const Tag& t0 = cmd.candidate[i][0];
      const Tag& t1 = cmd.candidate[i][1];
      std::snprintf(text, sizeof text, " %c=chain(%d:%d.%d|%d:%d.%d pick %d)", "abc"[i], t0.owner, t0.producer,
                    t0.seq, t1.owner, t1.producer, t1.seq, cmd.pick[i]);
    } else {
      std::snprintf(text, sizeof text, " %c=%03x", "abc"[i], cmd.src[i]);
    }
    out += text;
  }
  if (cmd.op != kAluLoadMod) {
    std::snprintf(text, sizeof text, " dest=%03x", cmd.dest);
    out += text;
  }
  return out;
}

// The modular forms of pri_malu
Words alu_result(int op, const Words& a, const Words& b, const Words& c, const Words& n, bool select) {
  Bn ba = to_bn(a), bb = to_bn(b), bc = to_bn(c), bn = to_bn(n), r(BN_new());
  switch (op) {
    case kAluAdd:
      BN_mod_add(r.get(), ba.get(), bb.get(), bn.get(), g_ctx);
      break;
    case kAluSub:
      BN_mod_sub(r.get(), ba.get(), bb.get(), bn.get(), g_ctx);
      break;
    case kAluAddSub:
      BN_add(r.get(), ba.get(), bb.get());
      BN_sub(r.get(), r.get(), bc.get());
      BN_nnmod(r.get(), r.get(), bn.get(), g_ctx);
      break;
    case kAluSubSub:
      BN_sub(r.get(), ba.get(), bb.get());
      BN_sub(r.get(), r.get(), bc.get());
      BN_nnmod(r.get(), r.get(), bn.get(), g_ctx);
      break;
    case kAluHalve: {
      Bn two(BN_new()), inverse(BN_new());
      BN_set_word(two.get(), 2);
      BN_mod_inverse(inverse.get(), two.get(), bn.get(), g_ctx);
      BN_mod_mul(r.get(), ba.get(), inverse.get(), bn.get(), g_ctx);
      break;
    }
    case kAluSelect:
      BN_copy(r.get(), select ? bb.get() : ba.get());
      break;
    default:
      BN_copy(r.get(), ba.get());
      break;
  }
  return from_bn(r.get(), static_cast<int>(n.size()));
}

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
#ifdef TB_MONT_ALU
    dut_->alu_cmd_valid_i = 0;
    dut_->alu_job_start_i = 0;
    dut_->alu_gnt_i = 0;
    dut_->alu_rsp_valid_i = 0;
#endif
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
  int waited() const { return waited_; }  // commands accepted behind a product on their slot
  const SlotModel& slot(int k) const { return slot_[k]; }
  const Buffer& buffer(int half) const { return buffer_[half]; }
  int owner(int slot) const { return (owner_map_ >> slot) & 1; }
  uint64_t last_done(int slot) const { return done_cycle_[slot]; }
  std::vector<Event>& trace() { return trace_; }
  void set_refusal(double rate, uint64_t seed) { memory_.set_refusal(rate, seed); }
  void set_refusal(double rate) { memory_.set_refusal(rate, rng_()); }
  double refusal() const { return memory_.refusal(); }
  void set_log(bool log) { log_ = log; }
  bool log() const { return log_; }

  // Banks requested and their direction, one entry a cycle
  void record_requests(bool on) {
    recording_ = on;
    if (on) requests_.clear();
  }
  const std::vector<uint8_t>& requests() const { return requests_; }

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
      for (auto& stored : store_) stored = Stored{};
    }
    owner_map_ = map & 0xf;
    dut_->owner_map_i = owner_map_;
  }

  bool stored_shown(int k) const { return (dut_->stored_valid_o >> k) & 1; }
  unsigned place_busy() const { return dut_->place_busy_o; }
  int waiting_tag(int k) const {
    return (dut_->waiting_valid_o >> k) & 1 ? static_cast<int>((dut_->waiting_tag_o >> (8 * k)) & 0xff) : -1;
  }

  void set_halt(bool halt) {
    if (halt && !halt_) {
      halt_ = true;
      halt_start_ = cycle_;
      halt_idle_ = false;
    } else if (!halt && halt_) {
      halt_ = false;
      stale_reads_.clear();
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
      if (cmd.chained[0]) drop("MOD_LOAD with a chained modulus");
      if (p.fault) return p;
      check_aligned(cmd.src[0], s, "modulus");
      Words n = read_golden(cmd.src[0], s);
      if ((n[0] & 1) == 0) fatal("testbench: even modulus prepared");
      for (int k : p.slots) {
        Task& t = p.tasks[k];
        t.active = true;
        t.slot = k;
        t.modulus = n;
        t.reads = {{cmd.src[0], s}};
        for (int i = 0; i < s; ++i) t.unread.insert(cmd.src[0] + i);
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

    // Both candidates of a chained source must be held or coming, and the
    // picked one gives the operand
    Words value[3];
    std::vector<uint64_t> waits;
    int sources = cmd.op == kPair ? 3 : 2;
    for (int i = 0; i < sources; ++i) {
      if (!cmd.chained[i]) {
        value[i] = source(cmd, i, s);
        continue;
      }
      if (cmd.forward[i]) drop(std::string("source ") + "abc"[i] + " both chained and forwarded");
      for (int c = 0; c < 2; ++c) {
        std::string why = classify(cmd.candidate[i][c], cmd.owner, s, waits);
        if (!why.empty()) drop(std::string("source ") + "abc"[i] + " candidate " + std::to_string(c) + ": " + why);
      }
      if (!p.fault && !lookup(picked(cmd, i), s, value[i])) fatal("testbench: picked candidate not found");
    }
    if (p.fault) return p;

    const Words& a = value[0];
    for (size_t i = 0; i < p.slots.size(); ++i) {
      int k = p.slots[i];
      const Words& other = value[i == 0 ? 1 : 2];
      const Words& n = slot_[k].modulus;
      if (!product_fits(a, other, n)) fatal("testbench: product precondition broken");
      Task& t = p.tasks[k];
      t.active = true;
      t.slot = k;
      t.product = true;
      t.dest = cmd.dest[i];
      t.modulus = n;
      t.expected = mont_ref(a, other, n);
      t.written.assign(s, 0);
      for (int j : {0, i == 0 ? 1 : 2}) {
        if (cmd.chained[j]) {
          t.copies.push_back(cmd.candidate[j][0]);
          t.copies.push_back(cmd.candidate[j][1]);
        } else {
          t.reads.push_back({cmd.src[j], s});
          // A forwarded source may come from the buffer and read nothing
          if (!cmd.forward[j]) {
            for (int w = 0; w < s; ++w) t.unread.insert(cmd.src[j] + w);
          }
        }
      }
      t.result = {cmd.owner, k, cmd.seq};
      t.waits_for = waits;
      t.chained_pair = cmd.op == kPair;
      t.what = describe(cmd) + (cmd.op == kPair ? (i == 0 ? " half 0" : " half 1") : "");
      check_aligned(t.dest, s, "destination");
      for (const auto& queue : queue_) {
        for (const auto& q : queue) {
          if (q.product && overlaps(t.dest, q.dest, s, static_cast<int>(q.expected.size()))) {
            fatal("testbench: destination overlaps one in flight");
          }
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
  uint64_t issue(const Command& given, bool expect_fault = false) {
    Command cmd = given;
    if ((cmd.op == kMul || cmd.op == kPair) && cmd.seq < 0) cmd.seq = fresh_seq(cmd.owner, named_slots(cmd));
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

  // A command waiting on the slot is dropped, with a fault, within the given
  // cycles
  void expect_waiting_fault(int slot, uint64_t within) {
    Task* w = unstarted(slot);
    if (w == nullptr) fatal("testbench: no command waits on slot %d", slot);
    w->expect_drop = true;
    faults_expected_.push_back({cycle_ + within, w->what + " (waits for a result that cannot come)", slot,
                                kSlotOwner});
  }

  // The last two expected faults are found in one cycle and give one pulse
  // A first fault already seen leaves nothing to merge, and the group that
  // asked reports the extra pulse from the trace.
  void merge_expected_faults() {
    if (faults_expected_.size() < 2) return;
    ExpectedFault second = faults_expected_.back();
    faults_expected_.pop_back();
    faults_expected_.back().what += " and " + second.what;
    faults_expected_.back().deadline = std::max(faults_expected_.back().deadline, second.deadline);
  }

  // A fault that does not drop a command, such as bad parity in a store copy
  void expect_fault_status(int status, uint64_t within, const std::string& what) {
    faults_expected_.push_back({cycle_ + within, what, -1, status});
  }

  static std::vector<int> named_slots(const Command& cmd) {
    if (cmd.op == kClear) return {};
    if (cmd.op == kPair || (cmd.op == kModLoad && cmd.both_halves)) {
      return {context_of(cmd.slot), 2 + context_of(cmd.slot)};
    }
    return {cmd.slot};
  }

  // The owner's next sequence number that no result stored, running or
  // waiting on the command's slots carries
  int fresh_seq(int owner, const std::vector<int>& slots) {
    int& counter = seq_counter_[owner & 1];
    for (int tries = 0; tries < kSeqCount; ++tries) {
      counter = (counter + 1) % kSeqCount;
      if (!seq_live(counter, slots)) return counter;
    }
    fatal("testbench: every sequence number is live");
  }

  bool seq_live(int seq, const std::vector<int>& slots) const {
    for (int k : slots) {
      if (seen_tag_[k] >= 0 && (seen_tag_[k] & 0xf) == seq) return true;
      if (store_[k].valid && store_[k].tag.seq == seq) return true;
      for (const auto& t : queue_[k]) {
        if (t.product && t.result.seq == seq) return true;
      }
    }
    return false;
  }

  // Offer a command for a number of cycles in which it must not be accepted
  void offer_refused(const Command& cmd, int cycles) {
    drive(cmd);
    offered_ = &cmd;
    accepted_ = false;  // still set by the command accepted just before
    for (int i = 0; i < cycles && !accepted_; ++i) step();
    if (accepted_) error("%s accepted while it must wait", describe(cmd).c_str());
    offered_ = nullptr;
    dut_->cmd_valid_i = 0;
    step();
  }

  // Free, and past the cycle after its last done pulse
  bool slot_free(int k) const {
    return queue_[k].empty() && !((dut_->slot_busy_o >> k) & 1) && !wipe_running() &&
           cycle_ > done_cycle_[k] + 1;
  }

  bool wipe_running() const { return clear_pending_ || halt_; }

  bool slot_pending(int k) const { return !queue_[k].empty(); }
  size_t queued(int k) const { return queue_[k].size(); }

  // A slot takes a chained command into its place once the command before
  // it there has been launched
  bool place_free(int k) const { return unstarted(k) == nullptr && !wipe_running() && store_safe(k); }

  // An aligned place of s words outside the moduli, every source and
  // destination in flight and the places already handed out for the next
  // command
  int free_place(int s) {
    int span = (s + kBanks - 1) / kBanks * kBanks;
    for (int tries = 0; tries < kMemWords / kBanks; ++tries) {
      int addr = place_cursor_;
      place_cursor_ = (place_cursor_ + span) % kMemWords;
      if (addr + span > kMemWords) continue;
      if (addr % kSlotSpan < kRegionWords) continue;
      if (addr / kSlotSpan != (addr + span - 1) / kSlotSpan &&
          (addr + span - 1) % kSlotSpan < kRegionWords) {
        continue;
      }
      bool clash = false;
      for (auto [base, words] : held_) clash = clash || overlaps(addr, base, span, words);
      for (const auto& t : draining_) clash = clash || overlaps(addr, t.dest, span, static_cast<int>(t.expected.size()));
      for (const auto& t : alu_pending_) {
        if (t.result) clash = clash || overlaps(addr, t.cmd.dest, span, t.cmd.words);
        for (auto [base, words] : t.reads) clash = clash || overlaps(addr, base, span, words);
      }
      for (const auto& queue : queue_) {
        for (const auto& t : queue) {
          if (t.product) clash = clash || overlaps(addr, t.dest, span, static_cast<int>(t.expected.size()));
          for (auto [base, words] : t.reads) clash = clash || overlaps(addr, base, span, words);
        }
      }
      if (clash) continue;
      held_.push_back({addr, span});
      return addr;
    }
    fatal("testbench: no free place of %d words", s);
  }
  void release_places() { held_.clear(); }

  bool half_quiet(int half) const {
    return queue_[2 * half].empty() && queue_[2 * half + 1].empty();
  }

  bool in_flight_window(int addr) const {
    for (const auto& t : alu_pending_) {
      if (t.result && addr >= t.cmd.dest && addr < t.cmd.dest + t.cmd.words) return true;
    }
    for (const auto& t : draining_) {
      if ((addr - t.dest + kMemWords) % kMemWords < static_cast<int>(t.expected.size())) return true;
    }
    for (const auto& queue : queue_) {
      for (const auto& t : queue) {
        if (!t.product) continue;
        if ((addr - t.dest + kMemWords) % kMemWords < static_cast<int>(t.expected.size())) return true;
      }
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
    while (any_pending() || clear_pending_ || !faults_expected_.empty() || !alu_pending_.empty() ||
           !alu_faults_.empty()) {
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
    for (const auto& queue : queue_) {
      if (!queue.empty()) return true;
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
#ifdef TB_MONT_ALU
    bool alu_select = false;
    drive_alu_response();
    dut_->eval();
#else
    bool alu_select = drive_alu();
    dut_->eval();
    if (serve_alu_rows(alu_select)) dut_->eval();
    check_alu_rows();
#endif

    // Grants in the request cycle
    unsigned req_valid = dut_->req_valid_o, req_write = dut_->req_write_o;
    uint64_t req_addr = dut_->req_addr_o;
    unsigned gnt = 0;
    for (int b = 0; b < kBanks; ++b) {
      if (!((req_valid >> b) & 1)) continue;
      int addr = static_cast<int>((req_addr >> (kAddrBits * b)) & (kMemWords - 1));
      if (!OperandMemory::bank_ok(b, addr)) error("bank %d requested address %03x", b, addr);
      if (!((req_write >> b) & 1) && dut_->rst_ni && !readable(addr)) {
        error("read of %03x outside every source of a command in flight", addr);
      }
      if (memory_.refuse()) continue;
      gnt |= 1u << b;
    }
    dut_->gnt_i = gnt;
#ifdef TB_MONT_ALU
    // The ALU takes the banks the array leaves, as under operand memory's
    // fixed priority
    unsigned alu_gnt = grant_alu(req_valid);
    dut_->alu_gnt_i = alu_gnt;
#endif
    dut_->eval();
    if (recording_) requests_.push_back(static_cast<uint8_t>((req_valid & 0xf) | (req_write & 0xf) << 4));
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
        if (dut_->rst_ni) {
          check_write(addr, value);
          if (((dut_->req_wparity_o >> b) & 1) != static_cast<unsigned>(__builtin_parityll(value))) {
            error("write of %016llx to %03x carries parity %u", static_cast<unsigned long long>(value), addr,
                  (dut_->req_wparity_o >> b) & 1);
          }
        }
        memory_.grant_write(addr, value);
        ++writes_;
      } else {
        memory_.grant_read(b, addr);
        for (auto& queue : queue_) {
          for (auto& t : queue) t.unread.erase(addr);
        }
      }
    }

#ifdef TB_MONT_ALU
    serve_alu_memory(alu_gnt);
#endif

    if (dut_->rst_ni) {
      if (dut_->state_value_o != static_cast<uint32_t>(~dut_->state_value_n_o)) {
        error("state copy mismatch %08x %08x", dut_->state_value_o, dut_->state_value_n_o);
      }
      observe();
    }

    dut_->clk_i = 1;
    dut_->eval();
    if (Verilated::gotError()) fatal("assertion failed in the design");
    memory_.advance();
#ifdef TB_MONT_ALU
    advance_alu_memory();
#endif
    if (alu_select) {
      alu_.stored[alu_entry(alu_.running_tag)] = {true, alu_.running_tag, alu_.running_value};
      alu_.running = false;
    }
    if (alu_store_next_.valid) {
      alu_.stored[alu_entry(alu_store_next_.tag)] = alu_store_next_;
      alu_store_next_.valid = false;
    }
    ++cycle_;
  }

  // ===========================================================================
  // The ALU side of the chain
  // ===========================================================================

  // The ALU's result in flight: announced as running now, selected after the
  // given cycles
  void alu_run(const Tag& tag, const Words& value, int cycles) {
    if (alu_.running) fatal("testbench: the ALU model already runs a command");
    alu_.running = true;
    alu_.running_tag = tag;
    alu_.running_value = value;
    alu_.select_at = cycle_ + cycles;
  }

  bool alu_busy() const { return alu_.running; }

  void alu_bad_parity(int entry, int word) { alu_.bad_parity[entry] = word; }

  // Rows of a slot's store read through an ALU port, one a cycle from the
  // next cycle on
  void alu_read(int port, int slot, int rows) {
    for (int row = 0; row < rows; ++row) alu_.reads.push_back({cycle_ + 1 + row, port, slot, row, false});
  }

  // A row asked every cycle until the slot selects the last row of its
  // running product, and checked in the cycle after, the first in which the
  // store holds it
  void alu_read_at_last(int port, int slot, int row) { alu_.reads.push_back({cycle_ + 1, port, slot, row, true}); }

  int alu_rows_checked() const { return alu_.rows_read; }
  int alu_rows_served() const { return alu_.rows_served; }
  void expect_alu_rows(bool on) { alu_rows_expected_ = on; }

  // ===========================================================================
  // The real ALU joined to the array
  // ===========================================================================

  // The owner's next ALU sequence number: one counter per owner, advanced by
  // one with every ALU command and apart from its array counter
  int alu_peek_seq(int owner) const { return alu_seq_[owner & 1]; }
  size_t alu_pending_count() const {
    size_t n = 0;
    for (const auto& t : alu_pending_) n += !t.selected;
    return n;
  }
  int alu_next_seq(int owner) {
    int seq = alu_seq_[owner & 1];
    alu_seq_[owner & 1] = (seq + 1) % kSeqCount;
    return seq;
  }
  const Words& alu_modulus(int context) const { return alu_modulus_[context]; }
  std::vector<std::pair<uint64_t, Tag>>& alu_lasts() { return alu_lasts_; }
  int alu_checked() const { return alu_checked_; }
  bool alu_holds(const Tag& tag) const {
    const Stored& entry = alu_.stored[alu_entry(tag)];
    return entry.valid && entry.tag == tag;
  }
  bool alu_idle() const { return alu_pending_.empty(); }

  // The start of a job empties the ALU's entries as a CLEAR does
  void alu_job_start() {
#ifdef TB_MONT_ALU
    if (!alu_pending_.empty()) fatal("testbench: a job starts with an ALU command held");
    dut_->alu_job_start_i = 1;
    step();
    dut_->alu_job_start_i = 0;
    for (auto& entry : alu_.stored) entry = Stored{};
    alu_seq_ = {0, 0};
#endif
  }

  // An ALU command that has not selected its result still copies from the
  // array slot or names an ALU result of the entry
  bool alu_reads_slot(int slot) const {
    for (const auto& t : alu_pending_) {
      if (t.selected) continue;
      for (const Tag& tag : t.copies) {
        if (tag.producer == slot) return true;
      }
    }
    return false;
  }
  // A command not yet launched (array) or selected (ALU) names an ALU
  // result in the entry that a new ALU result of this seq takes
  bool alu_entry_named(int owner, int seq) const {
    int entry = (owner & 1) << 1 | (seq & 1);
    for (const auto& t : alu_pending_) {
      if (t.selected) continue;
      for (const Tag& tag : t.copies) {
        if (tag.producer == kAlu && alu_entry(tag) == entry) return true;
      }
    }
    for (const auto& queue : queue_) {
      for (const auto& t : queue) {
        if (t.started) continue;
        for (const Tag& tag : t.copies) {
          if (tag.producer == kAlu && alu_entry(tag) == entry) return true;
        }
      }
    }
    return false;
  }

  // Offer an ALU command and clock until it is accepted; returns the
  // accepting cycle
  uint64_t alu_issue(const AluCommand& cmd, bool expect_drop = false) {
#ifdef TB_MONT_ALU
    AluTask t = alu_prepare(cmd);
    if (t.drop != expect_drop) {
      fatal("testbench: %s meant to %s but predicted to %s", t.what.c_str(), expect_drop ? "drop" : "run",
            t.drop ? "drop" : "run");
    }
    alu_drive(cmd);
    dut_->alu_cmd_valid_i = 1;
    alu_offered_ = &t;
    alu_accepted_ = false;
    uint64_t start = cycle_;
    while (!alu_accepted_) {
      step();
      if (cycle_ - start > kAcceptWatchdog) fatal("%s not accepted", t.what.c_str());
    }
    alu_offered_ = nullptr;
    dut_->alu_cmd_valid_i = 0;
    return alu_accept_cycle_;
#else
    (void)expect_drop;
    fatal("testbench: %s offered in a build without pri_malu", describe_alu(cmd).c_str());
#endif
  }

 private:
#ifdef TB_MONT_ALU
  AluTask alu_prepare(const AluCommand& cmd) {
    AluTask t;
    t.cmd = cmd;
    t.tag = {cmd.owner, kAlu, cmd.seq};
    t.what = describe_alu(cmd);
    int s = cmd.words;
    Words value[3];
    for (int i = 0; i < alu_sources(cmd.op); ++i) {
      if (!cmd.chained[i]) {
        check_aligned(cmd.src[i], s, "ALU source");
        value[i] = read_golden(cmd.src[i], s);
        t.reads.push_back({cmd.src[i], s});
        continue;
      }
      for (int c = 0; c < 2; ++c) {
        t.copies.push_back(cmd.candidate[i][c]);
        std::vector<uint64_t> waits;
        std::string why = classify(cmd.candidate[i][c], cmd.owner, s, waits);
        if (!why.empty() && !t.drop) {
          t.drop = true;
          t.what += std::string(" (source ") + "abc"[i] + ": " + why + ")";
        }
      }
      if (!t.drop && !lookup(cmd.candidate[i][cmd.pick[i] & 1], s, value[i])) {
        fatal("testbench: picked ALU candidate not found");
      }
    }
    if (t.drop) return t;
    if (cmd.op == kAluLoadMod) {
      t.modulus = value[0];
      return t;
    }
    const Words& n = alu_modulus_[cmd.context];
    if (static_cast<int>(n.size()) != s) fatal("testbench: ALU command s differs from its context's modulus");
    for (int i = 0; i < alu_sources(cmd.op); ++i) {
      if (!below(value[i], n)) fatal("testbench: ALU operand %c not below N", "abc"[i]);
    }
    Words zero(s, 0);
    t.result = true;
    t.modulus = n;
    t.expected = alu_result(cmd.op, value[0], alu_sources(cmd.op) > 1 ? value[1] : zero,
                            alu_sources(cmd.op) > 2 ? value[2] : zero, n, cmd.select);
    t.written.assign(s, 0);
    check_aligned(cmd.dest, s, "ALU destination");
    return t;
  }

  void alu_drive(const AluCommand& cmd) {
    dut_->alu_cmd_op_i = cmd.op;
    dut_->alu_cmd_owner_i = cmd.owner;
    dut_->alu_cmd_context_i = cmd.context;
    dut_->alu_cmd_words_i = cmd.words & 0x7f;
    dut_->alu_cmd_seq_i = cmd.seq & 0xf;
    unsigned chain = 0, pick = 0;
    uint64_t candidates = 0, src = 0;
    for (int i = 0; i < 3; ++i) {
      chain |= (cmd.chained[i] ? 1u : 0u) << i;
      pick |= static_cast<unsigned>(cmd.pick[i] & 1) << i;
      for (int c = 0; c < 2; ++c) {
        candidates |= static_cast<uint64_t>(encode(cmd.candidate[i][c])) << (16 * i + 8 * c);
      }
      src |= static_cast<uint64_t>(cmd.chained[i] ? 0 : cmd.src[i] & (kMemWords - 1)) << (kAddrBits * i);
    }
    dut_->alu_cmd_chain_i = chain;
    dut_->alu_cmd_pick_i = pick;
    dut_->alu_cmd_candidate_i = candidates;
    dut_->alu_cmd_src_i = src;
    dut_->alu_cmd_dest_i = cmd.dest & (kMemWords - 1);
    dut_->alu_cmd_select_i = cmd.select;
    dut_->alu_cmd_imm_index_i = 0;
    dut_->alu_cmd_imm_value_i = 0;
  }

  void drive_alu_response() {
    unsigned rvalid = 0;
    for (int b = 0; b < kBanks; ++b) {
      const auto& data = alu_pipe_[0][b];
      uint64_t value = data.valid ? data.value : noise_();
      if (data.valid) rvalid |= 1u << b;
      dut_->alu_rsp_rdata_i[2 * b] = static_cast<uint32_t>(value);
      dut_->alu_rsp_rdata_i[2 * b + 1] = static_cast<uint32_t>(value >> 32);
    }
    dut_->alu_rsp_valid_i = rvalid;
  }

  unsigned grant_alu(unsigned array_valid) {
    unsigned valid = dut_->alu_req_valid_o, gnt = 0;
    for (int b = 0; b < kBanks; ++b) {
      if (!((valid >> b) & 1) || ((array_valid >> b) & 1) || !dut_->rst_ni) continue;
      if (memory_.refuse()) continue;
      gnt |= 1u << b;
    }
    return gnt;
  }

  void serve_alu_memory(unsigned gnt) {
    unsigned valid = dut_->alu_req_valid_o, write = dut_->alu_req_write_o;
    uint64_t addrs = dut_->alu_req_addr_o;
    for (int b = 0; b < kBanks; ++b) {
      if (!((valid >> b) & 1)) continue;
      int addr = static_cast<int>((addrs >> (kAddrBits * b)) & (kMemWords - 1));
      if (!OperandMemory::bank_ok(b, addr)) error("ALU: bank %d requested address %03x", b, addr);
      if (!((gnt >> b) & 1)) continue;
      if ((write >> b) & 1) {
        uint64_t value = static_cast<uint64_t>(dut_->alu_req_wdata_o[2 * b]) |
                         (static_cast<uint64_t>(dut_->alu_req_wdata_o[2 * b + 1]) << 32);
        if (dut_->rst_ni) check_alu_write(addr, value, (dut_->alu_req_wparity_o >> b) & 1);
        memory_.grant_write(addr, value);
        ++writes_;
      } else {
        if (dut_->rst_ni && !alu_readable(addr)) error("ALU read of %03x outside every source in flight", addr);
        alu_pipe_[kReadLatency][b] = {true, memory_.words[addr]};
      }
    }
  }

  void advance_alu_memory() {
    for (int stage = 0; stage < kReadLatency; ++stage) {
      for (int b = 0; b < kBanks; ++b) alu_pipe_[stage][b] = alu_pipe_[stage + 1][b];
    }
    for (int b = 0; b < kBanks; ++b) alu_pipe_[kReadLatency][b] = {};
  }

  bool alu_readable(int addr) const {
    // A command from memory alone starts in its acceptance cycle
    std::vector<const AluTask*> tasks;
    if (alu_offered_ != nullptr && dut_->alu_cmd_valid_i && dut_->alu_cmd_ready_o) tasks.push_back(alu_offered_);
    for (const auto& t : alu_pending_) tasks.push_back(&t);
    for (const AluTask* t : tasks) {
      for (auto [base, words] : t->reads) {
        if (addr >= base && addr < base + (words + kBanks - 1) / kBanks * kBanks) return true;
      }
    }
    return false;
  }

  void check_alu_write(int addr, uint64_t value, unsigned parity) {
    if (parity != static_cast<unsigned>(__builtin_parityll(value))) {
      error("ALU write of %016llx to %03x carries parity %u", static_cast<unsigned long long>(value), addr, parity);
    }
    for (auto& t : alu_pending_) {
      if (!t.result) continue;
      int index = addr - t.cmd.dest;
      if (index < 0 || index >= t.cmd.words) continue;
      if (value != t.expected[index]) {
        error("%s wrote word %d at %03x: %016llx, expected %016llx", t.what.c_str(), index, addr,
              static_cast<unsigned long long>(value), static_cast<unsigned long long>(t.expected[index]));
      }
      t.written[index] = 1;
      memory_.golden[addr] = t.expected[index];
      return;
    }
    error("ALU write of %016llx to %03x outside every ALU destination in flight",
          static_cast<unsigned long long>(value), addr);
  }

  void observe_alu() {
    if (!dut_->alu_state_ok_o) error("ALU state copy mismatch");

    // Acceptance
    alu_accepted_ = dut_->alu_cmd_valid_i && dut_->alu_cmd_ready_o;
    if (alu_accepted_) {
      if (alu_offered_ == nullptr) fatal("testbench: ALU acceptance without an offer");
      if (halt_) error("ALU command accepted during halt");
      alu_accept_cycle_ = cycle_;
      AluTask t = *alu_offered_;
      t.accepted = cycle_;
      if (log_) std::printf("cycle %llu accept %s\n", static_cast<unsigned long long>(cycle_), t.what.c_str());
      if (t.drop) {
        alu_faults_.push_back({cycle_ + kFaultWindow, t.what, -1, kSlotOwner});
      } else {
        if (t.cmd.op == kAluLoadMod) alu_modulus_[t.cmd.context] = t.modulus;
        alu_pending_.push_back(t);
      }
    }

    // Final rows in order, and stored from the next cycle
    if (dut_->alu_last_o) {
      Tag tag{(dut_->alu_last_tag_o >> 7) & 1, (dut_->alu_last_tag_o >> 4) & 7, dut_->alu_last_tag_o & 0xf};
      AluTask* next = nullptr;
      for (auto& t : alu_pending_) {
        if (t.result && !t.selected) {
          next = &t;
          break;
        }
      }
      if (next == nullptr) {
        error("ALU last with tag %d:%d.%d and no ALU result expected", tag.owner, tag.producer, tag.seq);
      } else if (!(next->tag == tag)) {
        error("ALU last with tag %d:%d.%d, expected that of %s", tag.owner, tag.producer, tag.seq,
              next->what.c_str());
      } else {
        next->selected = true;
        next->select_cycle = cycle_;
        alu_lasts_.push_back({cycle_, tag});
        if (next->cmd.words <= kAluWords) alu_store_next_ = {true, tag, next->expected};
      }
    }
    for (int e = 0; e < 4; ++e) {
      if (!((dut_->alu_stored_valid_o >> e) & 1)) continue;
      int bits = static_cast<int>((dut_->alu_stored_tag_o >> (8 * e)) & 0xff);
      const Stored& entry = alu_.stored[e];
      if (!entry.valid || encode(entry.tag) != bits || alu_entry(entry.tag) != e) {
        error("ALU stored[%d] shows %02x, the model holds %s", e, bits,
              entry.valid ? std::to_string(encode(entry.tag)).c_str() : "nothing");
      }
    }

    // Faults
    if (dut_->alu_fault_valid_o) {
      if (alu_faults_.empty()) {
        error("ALU fault_o status %02x with no ALU command to drop", dut_->alu_fault_status_o);
      } else {
        if (dut_->alu_fault_status_o != alu_faults_.front().status) {
          error("ALU fault_o status %02x, expected %02x for %s", dut_->alu_fault_status_o,
                alu_faults_.front().status, alu_faults_.front().what.c_str());
        }
        alu_faults_.pop_front();
      }
    }
    while (!alu_faults_.empty() && cycle_ > alu_faults_.front().deadline) {
      error("no ALU fault_o for %s", alu_faults_.front().what.c_str());
      alu_faults_.pop_front();
    }

    // Done pulses, in order
    if (dut_->alu_done_valid_o) {
      if (halt_) error("ALU done during halt");
      if (alu_pending_.empty()) {
        error("ALU done with no ALU command in flight");
      } else {
        AluTask t = alu_pending_.front();
        alu_pending_.pop_front();
        ++alu_checked_;
        // A command whose result is not stored empties the entry of its seq
        if (!t.result || t.cmd.words > kAluWords) alu_.stored[alu_entry(t.tag)] = Stored{};
        if (t.result) {
          int s = t.cmd.words;
          Words got = peek(t.cmd.dest, s);
          int missing = static_cast<int>(std::count(t.written.begin(), t.written.end(), 0));
          if (missing) error("%s: done with %d result words not written", t.what.c_str(), missing);
          if (got != t.expected || !below(got, t.modulus)) {
            error("%s accepted at cycle %llu\n  N   %s\n  exp %s\n  got %s", t.what.c_str(),
                  static_cast<unsigned long long>(t.accepted), hex(t.modulus).c_str(), hex(t.expected).c_str(),
                  hex(got).c_str());
          }
          for (int i = 0; i < s; ++i) memory_.golden[t.cmd.dest + i] = t.expected[i];
        }
      }
    }
    if (!alu_pending_.empty() && cycle_ - alu_pending_.front().accepted > kDoneWatchdog) {
      fatal("watchdog: %s accepted at cycle %llu not done", alu_pending_.front().what.c_str(),
            static_cast<unsigned long long>(alu_pending_.front().accepted));
    }
  }
#endif

 public:

 private:
#ifndef TB_MONT_ALU
  // Status of the ALU and its row requests into the array's stores
  bool drive_alu() {
    bool select = alu_.running && cycle_ >= alu_.select_at;
    dut_->malu_last_i = select;
    dut_->malu_last_tag_i = select ? encode(alu_.running_tag) : 0;
    unsigned valid = 0;
    uint32_t tags = 0;
    for (int e = 0; e < 4; ++e) {
      if (!alu_.stored[e].valid) continue;
      valid |= 1u << e;
      tags |= static_cast<uint32_t>(encode(alu_.stored[e].tag)) << (8 * e);
    }
    dut_->malu_stored_valid_i = valid;
    dut_->malu_stored_tag_i = tags;
    dut_->malu_running_valid_i = alu_.running;
    dut_->malu_running_tag_i = alu_.running ? encode(alu_.running_tag) : 0;
    dut_->malu_waiting_valid_i = 0;
    dut_->malu_waiting_tag_i = 0;

    unsigned read_valid = 0, read_store = 0, read_row = 0;
    for (const auto& read : alu_.reads) {
      if (read.cycle != cycle_) continue;
      read_valid |= 1u << read.port;
      read_store |= static_cast<unsigned>(read.slot) << (2 * read.port);
      read_row |= static_cast<unsigned>(read.row) << (4 * read.port);
    }
    dut_->alu_read_valid_i = read_valid;
    dut_->alu_read_store_i = read_store;
    dut_->alu_read_row_i = read_row;
    return select;
  }

  // A row of the ALU's entries, answered in the cycle of the request, also
  // for the result whose last row is selected in this cycle
  bool serve_alu_rows(bool select) {
    if (!dut_->malu_read_valid_o) return false;
    int entry = static_cast<int>(dut_->malu_read_store_o & 3);
    int row = static_cast<int>(dut_->malu_read_row_o & 0xf);
    const Words* value = nullptr;
    if (alu_.stored[entry].valid) value = &alu_.stored[entry].value;
    if (select && alu_entry(alu_.running_tag) == entry) value = &alu_.running_value;
    if (value == nullptr) {
      error("malu_read_o asks row %d of ALU entry %d, which holds no result", row, entry);
      return false;
    }
    ++alu_.rows_served;
    unsigned parities = 0;
    for (int b = 0; b < kBanks; ++b) {
      int index = kBanks * row + b;
      uint64_t word = index < static_cast<int>(value->size()) ? (*value)[index] : 0;
      unsigned parity = static_cast<unsigned>(__builtin_parityll(word));
      if (alu_.bad_parity[entry] == index) parity ^= 1;
      parities |= parity << b;
      dut_->malu_row_data_i[2 * b] = static_cast<uint32_t>(word);
      dut_->malu_row_data_i[2 * b + 1] = static_cast<uint32_t>(word >> 32);
    }
    dut_->malu_row_parity_i = parities;
    return true;
  }

  // Rows of the array's stores on alu_row_o, in the cycle of the request
  void check_alu_rows() {
    unsigned last = dut_->last_o;
    alu_.reads.erase(std::remove_if(alu_.reads.begin(), alu_.reads.end(),
                                    [this](const AluRead& read) { return read.cycle < cycle_; }),
                     alu_.reads.end());
    std::vector<AluRead> again;
    for (const auto& read : alu_.reads) {
      if (read.cycle != cycle_) continue;
      if (read.at_last) {
        again.push_back({cycle_ + 1, read.port, read.slot, read.row, !((last >> read.slot) & 1)});
        continue;
      }
      const Words* value = store_[read.slot].valid ? &store_[read.slot].value : nullptr;
      if (value == nullptr) {
        error("testbench: ALU read of slot %d with no result there", read.slot);
        continue;
      }
      ++alu_.rows_read;
      for (int b = 0; b < kBanks; ++b) {
        int index = kBanks * read.row + b;
        if (index >= static_cast<int>(value->size())) continue;
        int lane = read.port * kBanks + b;
        uint64_t word = wide_word(dut_->alu_row_data_o.data(), lane);
        unsigned parity = (dut_->alu_row_parity_o >> lane) & 1;
        if (word != (*value)[index] || parity != static_cast<unsigned>(__builtin_parityll(word))) {
          error("alu_row_o[%d], slot %d row %d word %d: %016llx parity %u, expected %016llx", read.port,
                read.slot, read.row, index,
                static_cast<unsigned long long>(word), parity,
                static_cast<unsigned long long>((*value)[index]));
        }
      }
    }
    for (const auto& read : again) alu_.reads.push_back(read);
  }
#endif

 public:

 private:
  // ===========================================================================
  // Checks of one cycle
  // ===========================================================================

  void observe() {
    unsigned done = dut_->done_o;
    unsigned busy = dut_->slot_busy_o;
    bool idle = dut_->idle_o;
    observe_chain();
    check_read_pending();
#ifdef TB_MONT_ALU
    observe_alu();
#endif

    // Done pulses
    if (done) {
      if (halt_) {
        error("done_o %x during halt", done);
      } else if (clear_pending_) {
        unsigned draining = 0;
        for (const auto& t : draining_) draining |= 1u << t.slot;
        if (done != 0xf && (done & ~draining) != 0) {
          error("done_o %x during the CLEAR wipe, expected all four at its end", done);
        } else if (done == 0xf) {
          for (const auto& t : draining_) {
            int written = static_cast<int>(std::count(t.written.begin(), t.written.end(), 1));
            int s = static_cast<int>(t.written.size());
            if (written != s && !(t.optional && written == 0)) {
              error("%s selected before the CLEAR wrote %d of its %d words", t.what.c_str(), written, s);
            }
          }
          draining_.clear();
          stale_reads_.clear();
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
    bool clear_accepted = accepted_ && dut_->cmd_op_i == kClear && dut_->cmd_owner_i == kOwnMexp;
    if (dut_->clear_o != clear_accepted) {
      error("clear_o is %d in a cycle %s a CLEAR accepted", dut_->clear_o,
            clear_accepted ? "with" : "without");
    }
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
        if (dut_->fault_status_o != faults_expected_.front().status) {
          error("fault_o status %02x, expected %02x for %s", dut_->fault_status_o,
                faults_expected_.front().status, faults_expected_.front().what.c_str());
        }
        trace_.push_back({cycle_, 2, 0});
        ExpectedFault seen = faults_expected_.front();
        faults_expected_.pop_front();
        if (seen.drop_slot >= 0) drop_waiting(seen.drop_slot);
      }
    }
    while (!faults_expected_.empty() && cycle_ > faults_expected_.front().deadline) {
      error("no fault_o for dropped %s", faults_expected_.front().what.c_str());
      if (faults_expected_.front().drop_slot >= 0) drop_waiting(faults_expected_.front().drop_slot);
      faults_expected_.pop_front();
    }

    // Watchdog
    for (int k = 0; k < kSlots; ++k) {
      if (queue_[k].empty()) continue;
      const Task& t = queue_[k].front();
      if (cycle_ - t.accepted > kDoneWatchdog) {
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
        static const Task none;
        const Task& t = queue_[k].empty() ? none : queue_[k].front();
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

  // read_pending_o[k] is high while a command naming slot k waits in its
  // place, and while the launched command naming it has a memory row not
  // yet granted (section 3.2), so an issuer's scoreboard can rely on it
  void check_read_pending() {
    if (wipe_running()) return;
    unsigned pending = dut_->read_pending_o;
    for (int k = 0; k < kSlots; ++k) {
      if ((pending >> k) & 1) continue;
      for (const auto& t : queue_[k]) {
        if (t.expect_drop || t.accepted >= cycle_) continue;
        const char* why = nullptr;
        if (!t.started) {
          why = "waits in its place";
        } else if (t.start_cycle < cycle_ && !t.unread.empty()) {
          why = "has memory rows not yet granted";
        }
        if (why != nullptr && !pending_reported_[k]) {
          error("read_pending_o[%d] low while %s %s", k, t.what.c_str(), why);
          pending_reported_[k] = true;
        }
      }
    }
  }

  const Task* unstarted(int k) const {
    for (const auto& t : queue_[k]) {
      if (!t.started) return &t;
    }
    return nullptr;
  }

  Task* unstarted(int k) {
    for (auto& t : queue_[k]) {
      if (!t.started) return &t;
    }
    return nullptr;
  }

  // Starts, last selects and stored tags as chain_o and place_busy_o show them
  void observe_chain() {
    unsigned place = dut_->place_busy_o;
    unsigned last = dut_->last_o;
    unsigned stored_valid = dut_->stored_valid_o;
    uint32_t stored_tag = dut_->stored_tag_o;

    // A place that empties after holding a command: the command was launched
    // in the cycle before. A command without chained sources whose place
    // stays empty in the cycle after its acceptance was launched at once.
    if (!wipe_running()) {
      for (int k = 0; k < kSlots; ++k) {
        if (((place_before_ >> k) & 1) && !((place >> k) & 1)) {
          start_on(k, cycle_ - 1);
        } else if (!((place >> k) & 1)) {
          const Task* w = unstarted(k);
          if (w != nullptr && !w->has_chain && w->accepted + 1 == cycle_) start_on(k, cycle_ - 1);
        }
      }
    }
    for (int k = 0; k < kSlots; ++k) {
      if (((place >> k) & 1) && unstarted(k) == nullptr && !wipe_running() && !place_reported_[k] &&
          cycle_ > place_grace_[k]) {
        error("place_busy_o[%d] high with no command waiting on the slot", k);
        place_reported_[k] = true;
      }
    }
    place_before_ = place;

    // PAIR halves start together
    for (int c = 0; c < 2; ++c) {
      const Task* low = nullptr;
      const Task* high = nullptr;
      for (const auto& t : queue_[c]) {
        if (t.chained_pair && t.started && t.start_cycle + 1 == cycle_) low = &t;
      }
      for (const auto& t : queue_[2 + c]) {
        if (t.chained_pair && t.started && t.start_cycle + 1 == cycle_) high = &t;
      }
      if ((low != nullptr) != (high != nullptr) || (low && high && low->id != high->id)) {
        error("the halves of a PAIR on context %d did not start in one cycle", c);
      }
    }

    // Stored tags: only the last selected result of the slot, and that one
    // from the cycle after its last select. A CLEAR or halt empties every
    // store by the end of its wipe.
    for (int k = 0; k < kSlots; ++k) {
      bool valid = (stored_valid >> k) & 1;
      int tag = static_cast<int>((stored_tag >> (8 * k)) & 0xff);
      if (valid) seen_tag_[k] = tag;
      if (valid && tag != expect_stored_[k] && !stored_reported_[k] && !wipe_running()) {
        error("chain_o.stored[%d] shows tag %02x, the last result selected there is %02x", k, tag,
              expect_stored_[k] & 0xff);
        stored_reported_[k] = true;
      }
      if (last_select_[k] + 1 == cycle_ && cycle_ > 1 && !wipe_running() && expect_stored_[k] >= 0 &&
          (!valid || tag != expect_stored_[k])) {
        error("chain_o.stored[%d] not valid with tag %02x in the cycle after the last select", k,
              expect_stored_[k] & 0xff);
      }
    }

    // Last selects
    for (int k = 0; k < kSlots; ++k) {
      if (!((last >> k) & 1)) continue;
      Task* running = nullptr;
      for (auto& t : queue_[k]) {
        if (t.product && !t.selected) {
          running = &t;
          break;
        }
      }
      if (running == nullptr || !running->started) {
        error("last_o[%d] with no product running on the slot", k);
        continue;
      }
      running->selected = true;
      running->select_cycle = cycle_;
      trace_.push_back({cycle_, 3, 1 << k});
      select_of_[running->id * kSlots + k] = cycle_;
      store_[k] = {true, running->result, running->expected};
      expect_stored_[k] = encode(running->result);
      last_select_[k] = cycle_;
    }

    // No row is asked of the ALU's store unless a command names an ALU result
    if (dut_->malu_read_valid_o && !alu_rows_expected_) error("malu_read_o valid with no ALU source");
  }

  void drop_waiting(int k) {
    for (auto it = queue_[k].begin(); it != queue_[k].end(); ++it) {
      if (it->expect_drop) {
        queue_[k].erase(it);
        place_grace_[k] = cycle_ + kFaultWindow;
        return;
      }
    }
  }

  void start_on(int k, uint64_t t) {
    Task* w = unstarted(k);
    if (w == nullptr || w->expect_drop) return;
    if (w->shadow) {
      for (auto it = queue_[k].begin(); it != queue_[k].end(); ++it) {
        if (&*it == w) {
          queue_[k].erase(it);
          break;
        }
      }
      return;
    }
    w->started = true;
    w->start_cycle = t;
    if (t < w->accepted + (w->has_chain ? 1 : 0)) {
      error("%s launched in its acceptance cycle", w->what.c_str());
    }

    // The slot's previous product selects its last row in the launch cycle
    // or before, and no MOD_LOAD runs
    for (const auto& ahead : queue_[k]) {
      if (&ahead == w) break;
      if (ahead.product && (!ahead.selected || ahead.select_cycle > t)) {
        error("%s launched in cycle %llu before %s selected its last row", w->what.c_str(),
              static_cast<unsigned long long>(t), ahead.what.c_str());
      } else if (!ahead.product) {
        error("%s launched while %s runs", w->what.c_str(), ahead.what.c_str());
      }
    }

    // Every candidate held or selecting its last row, whichever is picked
    for (uint64_t key : w->waits_for) {
      auto it = select_of_.find(key);
      if (it == select_of_.end() || it->second > t) {
        error("%s launched in cycle %llu before a candidate's last select", w->what.c_str(),
              static_cast<unsigned long long>(t));
      }
    }
  }

  // A load is taken only while the context it unloads is idle, so from the
  // done pulse on the context no longer counts as busy
  bool sibling_busy(int k) const { return !queue_[k].empty(); }

  void accept(const Prepared& p) {
    const Command& cmd = p.cmd;
    trace_.push_back({cycle_, 0, cmd.op * 16 + cmd.slot});
    if (log_) {
      std::printf("cycle %llu accept %s%s\n", static_cast<unsigned long long>(cycle_),
                  describe(cmd).c_str(), p.fault ? (" (fault: " + p.reason + ")").c_str() : "");
    }
    if (p.fault) {
      faults_expected_.push_back({cycle_ + kFaultWindow, describe(cmd) + " (" + p.reason + ")", -1, kSlotOwner});
      for (int k : named_slots(cmd)) place_grace_[k] = cycle_ + kFaultWindow;
      for (int k : p.slots) busy_free_from_[k] = std::max(busy_free_from_[k], cycle_ + kFaultWindow + 1);
      return;
    }
    if (cmd.op == kClear) {
      // Results selected before the CLEAR still write back. One selected in
      // the cycle of the CLEAR may go either way.
      draining_.clear();
      for (auto& queue : queue_) {
        for (auto& t : queue) {
          if (t.product && t.selected) {
            t.optional = t.select_cycle == cycle_;
            draining_.push_back(t);
          }
        }
      }
      drop_all(false);
      clear_pending_ = true;
      clear_accept_ = cycle_;
      return;
    }
    uint64_t id = next_id_++;
    bool chained = cmd.chained[0] || cmd.chained[1] || cmd.chained[2];
    for (int k : p.slots) waited_ += chained && !queue_[k].empty();
    for (int k : p.slots) {
      if (!chained && !queue_[k].empty()) {
        error("%s, with no chained source, accepted while slot %d runs %s", describe(cmd).c_str(), k,
              queue_[k].front().what.c_str());
      } else if (const Task* w = unstarted(k)) {
        error("%s accepted while the waiting place of slot %d holds %s", describe(cmd).c_str(), k,
              w->what.c_str());
      } else if ((dut_->place_busy_o >> k) & 1) {
        error("%s accepted while place_busy_o[%d] is high", describe(cmd).c_str(), k);
      }
      queue_[k].push_back(p.tasks[k]);
      queue_[k].back().accepted = cycle_;
      queue_[k].back().id = id;
      queue_[k].back().has_chain = chained;
      busy_reported_[k] = false;
    }
    if (cmd.op == kModLoad) {
      for (int k : p.slots) {
        int sibling = k ^ 1;
        bool unloads = context_of(k) == 0 ? cmd.words > kNarrowWords
                                          : slot_[sibling].loaded && slot_[sibling].words > kNarrowWords;
        if (!unloads || std::count(p.slots.begin(), p.slots.end(), sibling)) continue;
        Task place;
        place.active = true;
        place.shadow = true;
        place.slot = sibling;
        place.id = id;
        place.accepted = cycle_;
        place.what = "place of " + describe(cmd);
        queue_[sibling].push_back(place);
      }
      for (int k : p.slots) load_slot(k, cmd.mod_id, cmd.words, p.tasks[k].modulus);
    }
  }

  // A MOD_LOAD empties the store of its slot and of the context it unloads
  void empty_slot(int k) {
    slot_[k] = {};
    store_[k] = Stored{};
    Buffer& buffer = buffer_[half_of(k)];
    if (buffer.slot == k) buffer.valid = false;
  }

  void load_slot(int k, int mod_id, int s, const Words& n) {
    int base = 2 * half_of(k);
    if (context_of(k) == 0 && s > kNarrowWords) empty_slot(base + 1);
    if (context_of(k) == 1 && slot_[base].loaded && slot_[base].words > kNarrowWords) empty_slot(base);
    empty_slot(k);
    slot_[k] = {true, mod_id, s, n};
  }

  void finish(int k) {
    trace_.push_back({cycle_, 1, 1 << k});
    if (log_) std::printf("cycle %llu done slot %d\n", static_cast<unsigned long long>(cycle_), k);
    done_cycle_[k] = cycle_;
    busy_free_from_[k] = cycle_ + 2;
    if (queue_[k].empty()) {
      error("done_o[%d] with no command accepted on the slot", k);
      return;
    }
    Task t = queue_[k].front();
    queue_[k].pop_front();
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
      if (!t.selected) error("%s: done_o with no last_o before it", t.what.c_str());
      Buffer& buffer = buffer_[half_of(k)];
      buffer.valid = true;
      buffer.value = t.expected;
      buffer.tag = t.dest;
      buffer.slot = k;
      ++products_;
    }
  }

  // CLEAR or halt: nothing in flight may write or finish, but for the
  // write-backs a CLEAR lets finish
  void drop_all(bool drain_too = true) {
    if (drain_too) draining_.clear();
    for (const auto& queue : queue_) {
      for (const auto& t : queue) stale_reads_.insert(stale_reads_.end(), t.reads.begin(), t.reads.end());
    }
    for (auto& queue : queue_) queue.clear();
    for (auto& m : slot_) m = SlotModel{};
    for (auto& b : buffer_) b.valid = false;
    for (auto& stored : store_) stored = Stored{};
    for (auto& tag : expect_stored_) tag = -1;
    alu_ = AluModel{};
    alu_store_next_.valid = false;
    // A halt drops every ALU command, a CLEAR the one waiting
    for (auto& t : alu_pending_) {
      if (!t.selected || drain_too) t.drop = true;
    }
    alu_pending_.erase(std::remove_if(alu_pending_.begin(), alu_pending_.end(),
                                      [](const AluTask& t) { return t.drop; }),
                       alu_pending_.end());
  }

  void check_write(int addr, uint64_t value) {
    for (auto& queue : queue_) {
      for (auto& t : queue) {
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
    }
    for (auto& t : draining_) {
      int s = static_cast<int>(t.expected.size());
      int index = (addr - t.dest + kMemWords) % kMemWords;
      if (index >= s) continue;
      if (value != t.expected[index]) {
        error("%s, selected before the CLEAR, wrote word %d at %03x: %016llx, expected %016llx",
              t.what.c_str(), index, addr, static_cast<unsigned long long>(value),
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

 public:
  // Held, coming or nothing (section 10.2). A coming candidate adds the task
  // that produces it.
  std::string classify(const Tag& tag, int owner, int s, std::vector<uint64_t>& waits) const {
    if (tag.owner != owner) return "candidate of another owner";
    if (tag.producer > kAlu) return "producer code above CP_ALU";
    if (tag.producer == kAlu) {
      if (s > kAluWords) return "ALU candidate above 16 words";
      int live = alu_names(tag);
      if (live > 1) return "names more than one live ALU result";
      return live ? "" : "names no ALU result";
    }
    if (this->owner(tag.producer) != owner) return "producer slot of another owner";

    // A tag must name exactly one live result of its producer
    const Stored& stored = store_[tag.producer];
    bool held = stored.valid && stored.tag == tag;
    const Task* coming = nullptr;
    int live = held ? 1 : 0;
    for (const auto& t : queue_[tag.producer]) {
      if (t.product && !t.selected && t.result == tag) {
        coming = coming ? coming : &t;
        ++live;
      }
    }
    if (live > 1) return "names more than one live result";
    if (held) return static_cast<int>(stored.value.size()) == s ? "" : "held result of another s";
    if (coming == nullptr) return "names no result";
    if (static_cast<int>(coming->expected.size()) != s) fatal_const("coming candidate of another s");
    waits.push_back(coming->id * kSlots + tag.producer);
    return "";
  }

  int alu_names(const Tag& tag) const {
    int live = 0;
    for (const auto& t : alu_pending_) live += t.result && !t.selected && t.tag == tag;
    // A result whose final row is selected in this cycle is stored at its end
    bool entering = alu_store_next_.valid && alu_store_next_.tag == tag;
    live += entering;
    for (const auto& entry : alu_.stored) live += entry.valid && entry.tag == tag && !entering;
    live += alu_.running && alu_.running_tag == tag;
    live += alu_.waiting && alu_.waiting_tag == tag;
    return live;
  }

  // The result a tag names: a product in flight on its slot, or the one in
  // the slot's store
  bool lookup(const Tag& tag, int s, Words& out) const {
    if (tag.producer < 0 || tag.producer >= kProducers) return false;
    if (tag.producer == kAlu) {
      for (const auto& entry : alu_.stored) {
        if (entry.valid && entry.tag == tag) out = entry.value;
      }
      if (alu_.running && alu_.running_tag == tag) out = alu_.running_value;
      if (alu_.waiting && alu_.waiting_tag == tag) out = alu_.waiting_value;
      for (const auto& t : alu_pending_) {
        if (t.result && !t.selected && t.tag == tag) out = t.expected;
      }
      if (alu_store_next_.valid && alu_store_next_.tag == tag) out = alu_store_next_.value;
      if (out.empty()) return false;
      if (static_cast<int>(out.size()) != s) fatal_const("chained ALU source of another s");
      return true;
    }
    if (tag.producer < kSlots) {
      for (const auto& t : queue_[tag.producer]) {
        if (t.product && t.result == tag) {
          if (static_cast<int>(t.expected.size()) != s) fatal_const("chained source of another s");
          out = t.expected;
          return true;
        }
      }
    }
    const Stored& stored = store_[tag.producer];
    if (!stored.valid || !(stored.tag == tag)) return false;
    if (static_cast<int>(stored.value.size()) != s) fatal_const("chained source of another s");
    out = stored.value;
    return true;
  }

  // A consumer stops naming its candidates once it is launched. Its rows
  // are then read within a few cycles, long before a product launched later
  // on the producer's slot selects its first row.
  bool surely_started(int slot, size_t position) const { return queue_[slot][position].started; }

  // A new result on the producer may be selected only after every consumer
  // on another slot that names one of its results has copied it
  // Relaxed, a new command may also follow a result still in flight, which
  // it cannot overwrite before that result is selected. Crossed chains of one
  // size rely on this.
  bool store_safe(int producer) const {
    for (int x = 0; x < kSlots; ++x) {
      if (x == producer) continue;
      for (size_t i = 0; i < queue_[x].size(); ++i) {
        for (const Tag& tag : queue_[x][i].copies) {
          if (tag.producer != producer || surely_started(x, i)) continue;
          if (relaxed_stores_ && in_flight(tag)) continue;
          return false;
        }
      }
    }
    return true;
  }

  bool in_flight(const Tag& tag) const {
    if (tag.producer >= kSlots) return false;
    for (const auto& t : queue_[tag.producer]) {
      if (t.product && t.result == tag) return true;
    }
    return false;
  }

  void set_relaxed_stores(bool relaxed) { relaxed_stores_ = relaxed; }

 private:

  [[noreturn]] void fatal_const(const char* what) const {
    std::printf("FAIL testbench: %s\n", what);
    std::fflush(stdout);
    std::exit(1);
  }

  // A read may fall on a source of a command in flight, rounded up to whole
  // groups of four words, or of a command dropped by a wipe still running
  bool readable(int addr) const {
    for (auto [base, words] : stale_reads_) {
      if ((addr - base + kMemWords) % kMemWords < words) return true;
    }
    for (const auto& queue : queue_) {
      for (const auto& t : queue) {
        for (auto [base, words] : t.reads) {
          int rounded = (words + kBanks - 1) / kBanks * kBanks;
          if ((addr - base + kMemWords) % kMemWords < rounded) return true;
        }
      }
    }
    return false;
  }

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
    if (!cmd.forward[index]) {
      for (int i = 0; i < s; ++i) {
        if (in_flight_window(addr + i)) fatal("testbench: memory source in a destination in flight");
      }
      return memory;
    }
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
    unsigned chain = 0, pick = 0;
    uint64_t candidates = 0;
    for (int i = 0; i < 3; ++i) {
      chain |= (cmd.chained[i] ? 1u : 0u) << i;
      pick |= static_cast<unsigned>(cmd.pick[i] & 1) << i;
      for (int c = 0; c < 2; ++c) {
        candidates |= static_cast<uint64_t>(encode(cmd.candidate[i][c])) << (16 * i + 8 * c);
      }
    }
    dut_->cmd_chain_i = chain;
    dut_->cmd_pick_i = pick;
    dut_->cmd_candidate_i = candidates;
    dut_->cmd_seq_i = cmd.seq < 0 ? 0 : cmd.seq & 0xf;
    dut_->cmd_dest_i = (cmd.dest[0] & (kMemWords - 1)) |
                       ((cmd.dest[1] & (kMemWords - 1)) << kAddrBits);
  }

  std::unique_ptr<Vtb_mont> dut_;
  std::mt19937_64 rng_;
  std::mt19937_64 noise_{0x5eed};
  OperandMemory memory_;
  std::array<SlotModel, kSlots> slot_;
  std::array<Buffer, 2> buffer_;
  std::array<std::deque<Task>, kSlots> queue_;
  std::array<Stored, kProducers> store_;
  AluModel alu_;
  std::deque<AluTask> alu_pending_;
  std::deque<ExpectedFault> alu_faults_;
  Stored alu_store_next_;
  std::array<Words, 2> alu_modulus_;
  std::array<int, 2> alu_seq_{};
  std::vector<std::pair<uint64_t, Tag>> alu_lasts_;
  const AluTask* alu_offered_ = nullptr;
  bool alu_accepted_ = false;
  uint64_t alu_accept_cycle_ = 0;
  OperandMemory::Data alu_pipe_[kReadLatency + 1][kBanks];
  int alu_checked_ = 0;
  std::array<int, kSlots> seen_tag_{-1, -1, -1, -1};       // last tag shown stored on each slot
  std::array<int, kSlots> expect_stored_{-1, -1, -1, -1};  // tag a store may show
  std::array<int, 2> seq_counter_{};
  unsigned place_before_ = 0;
  std::array<bool, kSlots> place_reported_{};
  std::array<uint64_t, kSlots> place_grace_{};  // a dropped command may hold its place until then
  std::array<bool, kSlots> stored_reported_{};
  std::array<bool, kSlots> pending_reported_{};
  std::array<uint64_t, kSlots> last_select_{};
  bool alu_rows_expected_ = false;
  uint64_t next_id_ = 1;
  std::map<uint64_t, uint64_t> select_of_;  // task id to the cycle of its last select
  std::vector<Task> draining_;              // selected before a CLEAR, still writing back
  std::vector<std::pair<int, int>> stale_reads_;  // sources of commands a wipe dropped
  std::vector<std::pair<int, int>> held_;
  bool relaxed_stores_ = false;
  int place_cursor_ = kRegionWords;
  std::array<uint64_t, kSlots> done_cycle_{};
  std::array<uint64_t, kSlots> busy_free_from_{};
  std::array<bool, kSlots> busy_reported_{};
  std::deque<ExpectedFault> faults_expected_;
  std::vector<Event> trace_;
  std::vector<uint8_t> requests_;
  bool recording_ = false;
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
  int waited_ = 0;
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
  Harness& harness() { return h_; }

  // Fixed places and slot fields keep a command pattern identical between runs
  void set_fixed(bool fixed) { fixed_ = fixed; }

  // A command offered while its slot runs waits behind it, so it keeps its
  // operands in the spare region, two halves of 32 words, and its
  // destination above the slots' regions
  void set_waiting(bool waiting) { waiting_ = waiting; }

  // An aligned place for s words inside a region
  int place(int slot, Region r, int s) {
    if (waiting_ && (r == kRegionA || r == kRegionB)) {
      if (s > kRegionWords / 2) std::abort();
      return region(slot, kRegionSpare) + (r == kRegionB ? kRegionWords / 2 : 0);
    }
    if (waiting_ && r == kRegionDest) return kSlots * kSlotSpan + slot * kRegionWords;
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
  std::printf("MEASURE product s=4, one operand forwarded by address, acceptance to done: %llu cycles\n",
              static_cast<unsigned long long>(h.last_done(0) - accepted));

  // One block more
  std::array<uint64_t, kMaxWords + 1> alone{};
  for (int s : {4, 8, 16, 32, 64}) {
    st.load(0, 0, make_modulus(rng, s, Style::kRandom));
    h.drain();
    accepted = st.mul_random(0);
    h.drain();
    alone[s] = h.last_done(0) - accepted;
  }
  std::printf("MEASURE extra cycles per block, product s=8 minus s=4, acceptance to done: %llu cycles\n",
              static_cast<unsigned long long>(alone[8] - alone[4]));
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
  std::printf("MEASURE PAIR s=16 on context 0 and on context 1, acceptance to both done: %llu cycles\n",
              static_cast<unsigned long long>(last - first));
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
// Chained issue
// =============================================================================

// An operand from memory, or chained from one of two candidate results
struct Operand {
  bool chained = false;
  Tag candidate[2];
  int pick = 0;
  Words value;
};

Operand in_memory(const Words& value) {
  Operand o;
  o.value = value;
  return o;
}

Operand chained(const Tag& tag) {
  Operand o;
  o.chained = true;
  o.candidate[0] = o.candidate[1] = tag;
  return o;
}

Operand chosen(const Tag& first, const Tag& second, int pick) {
  Operand o;
  o.chained = true;
  o.candidate[0] = first;
  o.candidate[1] = second;
  o.pick = pick & 1;
  return o;
}

class ChainStimulus {
 public:
  explicit ChainStimulus(Harness& h) : h_(h), st_(h), rng_(h.rng()) {}

  Stimulus& base() { return st_; }
  std::mt19937_64& rng() { return rng_; }

  bool ready(const std::vector<int>& slots) const {
    for (int k : slots) {
      if (!h_.place_free(k)) return false;
    }
    return true;
  }

  void wait_ready(const std::vector<int>& slots) {
    uint64_t start = h_.cycle();
    while (!ready(slots)) {
      h_.step();
      if (h_.cycle() - start > kDoneWatchdog) h_.fatal("no waiting place became free");
    }
  }

  void set_source(Command& cmd, int index, const Operand& o) {
    if (o.chained) {
      cmd.chained[index] = true;
      cmd.candidate[index][0] = o.candidate[0];
      cmd.candidate[index][1] = o.candidate[1];
      cmd.pick[index] = o.pick;
      cmd.src[index] = 0;
      return;
    }
    int addr = h_.free_place(cmd.words);
    h_.put(addr, o.value);
    cmd.src[index] = addr;
  }

  Command mul_command(int slot, const Operand& a, const Operand& b) {
    const SlotModel& m = h_.slot(slot);
    Command cmd;
    cmd.op = kMul;
    cmd.owner = h_.owner(slot);
    cmd.slot = slot;
    cmd.mod_id = m.mod_id;
    cmd.words = m.words;
    set_source(cmd, 0, a);
    set_source(cmd, 1, b);
    cmd.dest[0] = h_.free_place(m.words);
    cmd.seq = h_.fresh_seq(cmd.owner, {slot});
    return cmd;
  }

  // Half 0 takes a * b and half 1 takes a * c, both on one context
  Command pair_command(int context, const Operand& a, const Operand& b, const Operand& c) {
    const SlotModel& m = h_.slot(context);
    Command cmd;
    cmd.op = kPair;
    cmd.owner = h_.owner(context);
    cmd.slot = context;
    cmd.mod_id = m.mod_id;
    cmd.words = m.words;
    set_source(cmd, 0, a);
    set_source(cmd, 1, b);
    set_source(cmd, 2, c);
    cmd.dest[0] = h_.free_place(m.words);
    cmd.dest[1] = h_.free_place(m.words);
    cmd.seq = h_.fresh_seq(cmd.owner, {context, 2 + context});
    return cmd;
  }

  Tag tag_of(const Command& cmd, int slot) const { return {cmd.owner, slot, cmd.seq}; }

  // Issue as soon as the waiting places allow; returns the accepting cycle
  uint64_t issue(const Command& cmd, bool expect_fault = false) {
    uint64_t cycle = h_.issue(cmd, expect_fault);
    h_.release_places();
    return cycle;
  }

  // A command without a chained source is taken only by idle slots. Either
  // kind waits until no consumer still names a result it would overwrite.
  bool ready_for(const std::vector<int>& slots, bool chained) const {
    if (chained) return ready(slots);
    for (int k : slots) {
      if (!h_.slot_free(k) || !h_.store_safe(k)) return false;
    }
    return true;
  }

  void wait_for(const std::vector<int>& slots, bool chained) {
    uint64_t start = h_.cycle();
    while (!ready_for(slots, chained)) {
      h_.step();
      if (h_.cycle() - start > kDoneWatchdog) h_.fatal("no slot became ready");
    }
  }

  Tag mul(int slot, const Operand& a, const Operand& b) {
    wait_for({slot}, a.chained || b.chained);
    Command cmd = mul_command(slot, a, b);
    issue(cmd);
    return tag_of(cmd, slot);
  }

  std::pair<Tag, Tag> pair(int context, const Operand& a, const Operand& b, const Operand& c) {
    wait_for({context, 2 + context}, a.chained || b.chained || c.chained);
    Command cmd = pair_command(context, a, b, c);
    issue(cmd);
    return {tag_of(cmd, context), tag_of(cmd, 2 + context)};
  }

  Words value(const Tag& tag) {
    Words out;
    if (!h_.lookup(tag, h_.slot(tag.producer < kSlots ? tag.producer : 0).words, out)) {
      h_.fatal("testbench: tag %d:%d.%d names no result", tag.owner, tag.producer, tag.seq);
    }
    return out;
  }

 private:
  Harness& h_;
  Stimulus st_;
  std::mt19937_64& rng_;
};

// Chains that issue one command a step, as soon as their slots take it
struct ChainTask {
  std::vector<int> slots;
  int steps = 16;
  int issued = 0;
  int plain_steps = 1;  // leading steps without a chained source
  std::function<bool()> can_issue = [] { return true; };
  std::function<void(int)> issue_step;
};

void run_chains(Harness& h, ChainStimulus& cs, std::vector<ChainTask>& chains) {
  size_t next = 0;
  uint64_t waiting_since = h.cycle();
  while (true) {
    bool all_done = true, progressed = false;
    for (size_t n = 0; n < chains.size() && !progressed; ++n) {
      size_t index = (next + n) % chains.size();
      ChainTask& c = chains[index];
      if (c.issued >= c.steps) continue;
      all_done = false;
      if (!cs.ready_for(c.slots, c.issued >= c.plain_steps) || !c.can_issue()) continue;
      c.issue_step(c.issued++);
      next = (index + 1) % chains.size();
      progressed = true;
    }
    if (all_done) break;
    if (progressed) {
      waiting_since = h.cycle();
    } else {
      h.step();
      if (h.cycle() - waiting_since > kDoneWatchdog) h.fatal("chains made no progress");
    }
  }
  h.drain();
}

// Sixteen dependent products on one slot, each taking the previous result as
// A, as B or as both
ChainTask own_chain(ChainStimulus& cs, int slot, int steps, std::vector<Tag>& tags) {
  ChainTask c;
  c.slots = {slot};
  c.steps = steps;
  c.issue_step = [&cs, &tags, slot](int step) {
    const Words& n = cs.base().harness().slot(slot).modulus;
    Words fresh = pick_operand(cs.rng(), n);
    if (step == 0) {
      tags.push_back(cs.mul(slot, in_memory(random_below(cs.rng(), n)), in_memory(fresh)));
      return;
    }
    Tag previous = tags.back();
    switch (step % 3) {
      case 0:
        tags.push_back(cs.mul(slot, chained(previous), in_memory(fresh)));
        break;
      case 1:
        tags.push_back(cs.mul(slot, in_memory(fresh), chained(previous)));
        break;
      default:
        tags.push_back(cs.mul(slot, chained(previous), chained(previous)));
        break;
    }
  };
  return c;
}

// A context of its own modulus on every slot that takes s
std::vector<int> load_chain_slots(Stimulus& st, int s) {
  auto& rng = st.rng();
  std::vector<int> slots = s <= kNarrowWords ? std::vector<int>{0, 1, 2, 3} : std::vector<int>{0, 2};
  for (int k : slots) st.load(k, k, make_modulus(rng, s, random_style(rng)));
  return slots;
}

void group_chain_sizes(Harness& h, int rounds) {
  h.begin_group("chain-sizes");
  ChainStimulus cs(h);
  h.set_refusal(0.1);
  int waited = h.waited();

  // Sequence numbers wrap past the result an idle slot keeps: one product on
  // slot 1, fifteen chained on slot 0, then a product on slot 1 and one that
  // takes both slots' results
  for (int round = 0; round < 2; ++round) {
    cs.base().clear();
    auto& rng = cs.rng();
    Words n = make_modulus(rng, 6, random_style(rng));
    cs.base().load(0, 1, n);
    cs.base().load(1, 2, n);
    h.drain();
    Tag kept = cs.mul(1, in_memory(random_below(rng, n)), in_memory(random_below(rng, n)));
    Tag last = cs.mul(0, in_memory(random_below(rng, n)), in_memory(random_below(rng, n)));
    for (int i = 0; i < 14 + round; ++i) last = cs.mul(0, chained(last), chained(last));
    Tag next = cs.mul(1, chained(kept), in_memory(random_below(rng, n)));
    cs.mul(0, chosen(last, next, round), chained(last));
    h.drain();
  }

  for (int round = 0; round < rounds; ++round) {
    for (int s : {3, 4, 8, 9, 16, 17, 32, 64}) {
      cs.base().clear();
      std::vector<int> slots = load_chain_slots(cs.base(), s);
      h.drain();
      std::array<std::vector<Tag>, kSlots> tags;
      std::vector<ChainTask> chains;
      for (int k : slots) chains.push_back(own_chain(cs, k, 16, tags[k]));
      run_chains(h, cs, chains);
    }
  }
  std::printf("chain-sizes: %d commands accepted behind a product on their slot\n", h.waited() - waited);
  if (h.waited() == waited) h.error("no chained command waited behind a running product");
  h.set_refusal(0.0);
  h.end_group();
}

// Two chains that take each other's results
void crossed(Harness& h, ChainStimulus& cs, int x, int y, int steps) {
  std::vector<Tag> xs, ys;
  ChainTask cx, cy;
  cx.slots = {x};
  cy.slots = {y};
  cx.steps = cy.steps = steps;
  cx.can_issue = [&] { return ys.size() >= xs.size(); };
  cy.can_issue = [&] { return xs.size() >= ys.size(); };
  auto fresh = [&](int slot) { return pick_operand(cs.rng(), h.slot(slot).modulus); };
  cx.issue_step = [&](int step) {
    if (step == 0) {
      xs.push_back(cs.mul(x, in_memory(fresh(x)), in_memory(fresh(x))));
    } else if (step % 2) {
      xs.push_back(cs.mul(x, chained(ys[step - 1]), in_memory(fresh(x))));
    } else {
      xs.push_back(cs.mul(x, chained(xs[step - 1]), chained(ys[step - 1])));
    }
  };
  cy.issue_step = [&](int step) {
    if (step == 0) {
      ys.push_back(cs.mul(y, in_memory(fresh(y)), in_memory(fresh(y))));
    } else {
      ys.push_back(cs.mul(y, chained(xs[step - 1]), chained(ys[step - 1])));
    }
  };
  std::vector<ChainTask> chains = {cx, cy};
  run_chains(h, cs, chains);
}

void group_chain_cross(Harness& h) {
  h.begin_group("chain-cross");
  ChainStimulus cs(h);
  auto& rng = cs.rng();
  int waited = h.waited();
  h.set_refusal(0.1);
  h.set_relaxed_stores(true);
  for (int s : {4, 16}) {
    for (auto [x, y] : std::vector<std::pair<int, int>>{{0, 2}, {1, 3}, {0, 1}, {2, 3}, {0, 3}, {1, 2}}) {
      cs.base().clear();
      Words n = make_modulus(rng, s, random_style(rng));
      cs.base().load(x, 1, n);
      cs.base().load(y, 2, n);
      crossed(h, cs, x, y, 12);
    }
  }
  for (int s : {32, 64}) {
    cs.base().clear();
    Words n = make_modulus(rng, s, random_style(rng));
    cs.base().load(0, 1, n);
    cs.base().load(2, 2, n);
    crossed(h, cs, 0, 2, 8);
  }
  if (h.waited() == waited) h.error("no chained command waited behind a running product");
  h.set_relaxed_stores(false);
  h.set_refusal(0.0);
  h.end_group();
}

// Unchained products issued back to back on other slots
ChainTask background_muls(ChainStimulus& cs, int slot, int steps) {
  ChainTask c;
  c.slots = {slot};
  c.steps = steps;
  c.plain_steps = steps;
  c.issue_step = [&cs, slot](int) {
    const Words& n = cs.base().harness().slot(slot).modulus;
    cs.mul(slot, in_memory(pick_operand(cs.rng(), n)), in_memory(pick_operand(cs.rng(), n)));
  };
  return c;
}

ChainTask background_pairs(ChainStimulus& cs, int context, int steps) {
  ChainTask c;
  c.slots = {context, 2 + context};
  c.steps = steps;
  c.plain_steps = steps;
  c.issue_step = [&cs, context](int) {
    const Words& low = cs.base().pair_modulus(context);
    cs.pair(context, in_memory(pick_operand(cs.rng(), low)), in_memory(pick_operand(cs.rng(), low)),
            in_memory(pick_operand(cs.rng(), low)));
  };
  return c;
}

// Paired ladder on one context: R0 on half 0 and R1 on half 1. The bit picks
// the shared multiplicand among the two previous results, so step k gives
// R0 = R0^2, R1 = R0 R1 for a zero bit and R0 = R0 R1, R1 = R1^2 for a one.
struct Ladder {
  int context = 0;
  std::vector<int> bits;
  std::vector<std::pair<Tag, Tag>> steps;
};

ChainTask ladder_chain(ChainStimulus& cs, Ladder& ladder) {
  ChainTask c;
  int context = ladder.context;
  c.slots = {context, 2 + context};
  c.steps = static_cast<int>(ladder.bits.size());
  c.issue_step = [&cs, &ladder, context](int step) {
    int bit = ladder.bits[step];
    if (step == 0) {
      const Words& low = cs.base().pair_modulus(context);
      Words r0 = random_below(cs.rng(), low);
      Words r1 = random_below(cs.rng(), low);
      ladder.steps.push_back(cs.pair(context, in_memory(bit ? r1 : r0), in_memory(r0), in_memory(r1)));
      return;
    }
    auto [r0, r1] = ladder.steps.back();
    ladder.steps.push_back(cs.pair(context, chosen(r0, r1, bit), chained(r0), chained(r1)));
  };
  return c;
}

void group_chain_beside(Harness& h) {
  h.begin_group("chain-beside");
  ChainStimulus cs(h);
  Stimulus& st = cs.base();
  auto& rng = cs.rng();
  h.set_refusal(0.1);

  // Chains on context 1 of both halves beside PAIRs on context 0
  for (int s : {5, 16}) {
    st.clear();
    Words n = make_modulus(rng, s, random_style(rng));
    st.load(0, 1, make_modulus(rng, s, random_style(rng)), true);
    st.load(1, 2, n, true);
    h.drain();
    std::array<std::vector<Tag>, kSlots> tags;
    std::vector<ChainTask> chains = {own_chain(cs, 1, 16, tags[1]), own_chain(cs, 3, 16, tags[3]),
                                     background_pairs(cs, 0, 10)};
    run_chains(h, cs, chains);
  }

  // A chain on one slot beside MULs on the three others
  for (int s : {8, 13}) {
    for (int k : {0, 3}) {
      st.clear();
      std::vector<int> slots = load_chain_slots(st, s);
      h.drain();
      std::vector<Tag> tags;
      std::vector<ChainTask> chains = {own_chain(cs, k, 16, tags)};
      for (int other : slots) {
        if (other != k) chains.push_back(background_muls(cs, other, 8));
      }
      run_chains(h, cs, chains);
    }
  }

  // A chained ladder on context 0 beside a MUL chain on slot 1 and MULs on
  // slot 3, and the reverse, at a wide size on context 0 alone
  for (int context : {0, 1}) {
    st.clear();
    int s = 12;
    st.load(0, 1, make_modulus(rng, s, random_style(rng)), true);
    st.load(1, 2, make_modulus(rng, s, random_style(rng)), true);
    h.drain();
    Ladder ladder;
    ladder.context = context;
    for (int i = 0; i < 16; ++i) ladder.bits.push_back(static_cast<int>(rng() % 2));
    std::vector<Tag> tags;
    int other = 1 - context;
    std::vector<ChainTask> chains = {ladder_chain(cs, ladder), own_chain(cs, other, 16, tags),
                                     background_muls(cs, 2 + other, 8)};
    run_chains(h, cs, chains);
  }
  st.clear();
  st.load(0, 1, make_modulus(rng, 40, random_style(rng)), true);
  h.drain();
  Ladder ladder;
  for (int i = 0; i < 8; ++i) ladder.bits.push_back(static_cast<int>(rng() % 2));
  std::vector<ChainTask> chains = {ladder_chain(cs, ladder)};
  run_chains(h, cs, chains);
  h.set_refusal(0.0);
  h.end_group();
}

// Two dependent MUL chains on opposite halves at s = 4, as in a co-Z ladder
// bit: the bit picks each source among the two previous results, so the
// consumer takes either its own slot's result or the other half's
struct Swap {
  int first = 0;
  int second = 3;
  std::vector<int> bits;
  std::vector<std::pair<Tag, Tag>> steps;
};

ChainTask swap_chain(ChainStimulus& cs, Swap& swap) {
  ChainTask c;
  c.slots = {swap.first, swap.second};
  c.steps = static_cast<int>(swap.bits.size());
  c.issue_step = [&cs, &swap](int step) {
    int bit = swap.bits[step];
    if (step == 0) {
      const Words& n = cs.base().harness().slot(swap.first).modulus;
      Words x = random_below(cs.rng(), n), y = random_below(cs.rng(), n);
      Tag a = cs.mul(swap.first, in_memory(bit ? y : x), in_memory(x));
      Tag b = cs.mul(swap.second, in_memory(bit ? x : y), in_memory(y));
      swap.steps.push_back({a, b});
      return;
    }
    auto [x, y] = swap.steps.back();
    Tag a = cs.mul(swap.first, chosen(x, y, bit), chosen(y, x, bit));
    Tag b = cs.mul(swap.second, chosen(y, x, bit), chained(x));
    swap.steps.push_back({a, b});
  };
  return c;
}

struct LadderRun {
  std::vector<Event> events;
  std::vector<uint8_t> requests;
};

// One run of the ladder programs with given bits, recorded from the first
// command to the last done pulse
LadderRun run_ladders(Harness& h, const std::vector<int>& bits, double refusal, bool swap_too) {
  ChainStimulus cs(h);
  Stimulus& st = cs.base();
  auto& rng = cs.rng();
  st.clear();
  Words p = make_modulus(rng, 16, Style::kRandom), q = make_modulus(rng, 16, Style::kRandom);
  st.load(0, 1, p, true);
  st.load(1, 2, q, true);
  h.drain();
  h.step(4);
  h.set_refusal(refusal, 99);
  h.trace().clear();
  h.record_requests(true);
  uint64_t base = h.cycle();

  Ladder lp, lq;
  lp.context = 0;
  lq.context = 1;
  lp.bits = bits;
  lq.bits.assign(bits.rbegin(), bits.rend());
  std::vector<ChainTask> chains = {ladder_chain(cs, lp), ladder_chain(cs, lq)};
  run_chains(h, cs, chains);

  if (swap_too) {
    st.clear();
    Words n = make_modulus(rng, 4, Style::kRandom);
    st.load(0, 1, n);
    st.load(3, 2, n);
    h.drain();
    Swap swap;
    swap.bits = bits;
    std::vector<ChainTask> swaps = {swap_chain(cs, swap)};
    run_chains(h, cs, swaps);
  }

  LadderRun run;
  run.events = h.trace();
  for (auto& e : run.events) e.cycle -= base;
  run.requests = h.requests();
  h.record_requests(false);
  h.set_refusal(0.0);
  return run;
}

void compare_runs(Harness& h, const LadderRun& first, const LadderRun& other, const char* what) {
  bool reads = false, writes = false;
  for (uint8_t r : first.requests) {
    reads = reads || (r & ~(r >> 4) & 0xf);
    writes = writes || (r >> 4);
  }
  if (!reads || !writes) h.error("%s: the first run made no %s", what, reads ? "write" : "read");
  size_t i = 0;
  while (i < first.requests.size() && i < other.requests.size() && first.requests[i] == other.requests[i]) ++i;
  if (i != first.requests.size() || i != other.requests.size()) {
    h.error("%s: operand-memory requests differ from cycle %zu (banks and writes %02x, first run %02x; "
            "%zu and %zu cycles)",
            what, i, i < other.requests.size() ? other.requests[i] : 0,
            i < first.requests.size() ? first.requests[i] : 0, other.requests.size(),
            first.requests.size());
  }
  i = 0;
  while (i < first.events.size() && i < other.events.size() &&
         first.events[i].cycle == other.events[i].cycle && first.events[i].kind == other.events[i].kind &&
         first.events[i].value == other.events[i].value) {
    ++i;
  }
  if (i != first.events.size() || i != other.events.size()) {
    h.error("%s: event %zu at cycle %lld, first run %lld", what, i,
            i < other.events.size() ? static_cast<long long>(other.events[i].cycle) : -1LL,
            i < first.events.size() ? static_cast<long long>(first.events[i].cycle) : -1LL);
  }
}

void group_chain_ladder(Harness& h) {
  h.begin_group("chain-ladder");
  auto& rng = h.rng();
  const int steps = 16;
  std::vector<int> zeros(steps, 0), ones(steps, 1), alternate(steps), random(steps);
  for (int i = 0; i < steps; ++i) {
    alternate[i] = i % 2;
    random[i] = static_cast<int>(rng() % 2);
  }
  for (double refusal : {0.0, 0.15}) {
    LadderRun first = run_ladders(h, zeros, refusal, true);
    const std::vector<std::pair<const char*, const std::vector<int>*>> others = {
        {"bits all one", &ones}, {"bits alternating", &alternate}, {"bits random", &random}};
    for (const auto& [name, bits] : others) {
      std::string what = std::string(name) + (refusal > 0 ? ", refusal 0.15" : ", no refusal");
      compare_runs(h, first, run_ladders(h, *bits, refusal, true), what.c_str());
    }
  }
  h.end_group();
}

// Last selects of one slot since a cycle, as chain_o.last shows them
std::vector<uint64_t> last_cycles(Harness& h, int slot, uint64_t since) {
  std::vector<uint64_t> out;
  for (const auto& e : h.trace()) {
    if (e.kind == 3 && e.cycle >= since && ((e.value >> slot) & 1)) out.push_back(e.cycle);
  }
  return out;
}

// Mean distance between the last selects of a chain's results, from the
// first to the last
double chain_step(Harness& h, int slot, uint64_t since) {
  std::vector<uint64_t> done = last_cycles(h, slot, since);
  if (done.size() < 2) h.fatal("testbench: chain of fewer than two results measured");
  return static_cast<double>(done.back() - done.front()) / static_cast<double>(done.size() - 1);
}

void report_step(const char* item, double value, int budget) {
  std::printf("MEASURE %s: %.1f cycles (budget %d%s)\n", item, value, budget,
              value > budget ? ", over budget" : "");
}

// Products on one slot, each taking the previous result as A
double measure_chain(Harness& h, ChainStimulus& cs, int s, int products) {
  Stimulus& st = cs.base();
  st.clear();
  st.load(0, 0, make_modulus(cs.rng(), s, Style::kRandom));
  h.drain();
  h.trace().clear();
  uint64_t since = h.cycle();
  const Words& n = h.slot(0).modulus;
  Tag previous = cs.mul(0, in_memory(random_below(cs.rng(), n)), in_memory(random_below(cs.rng(), n)));
  for (int i = 1; i < products; ++i) {
    previous = cs.mul(0, chained(previous), in_memory(random_below(cs.rng(), n)));
  }
  h.drain();
  return chain_step(h, 0, since);
}

void group_chain_measure(Harness& h) {
  h.begin_group("chain-measure");
  ChainStimulus cs(h);
  Stimulus& st = cs.base();
  h.set_refusal(0.0);

  // L_m and the quotient loop from chains of 16
  std::map<int, double> step;
  for (int s : {4, 8, 16, 32}) step[s] = measure_chain(h, cs, s, 16);
  report_step("chained L_m s=4, last select to last select in a chain of 16", step[4], 40);
  for (int s : {8, 16, 32}) {
    double per_block = (step[s] - step[4]) / (s / 4 - 1);
    std::string item = "cycles a block s=" + std::to_string(s) + ", chained product less s=4 over " +
                       std::to_string(s / 4 - 1) + " blocks";
    report_step(item.c_str(), per_block, s <= 8 ? 21 : 24);
  }

  // Paired ladder at s = 16, the q ladder half a step behind p
  st.clear();
  st.load(0, 1, make_modulus(cs.rng(), 16, Style::kRandom), true);
  st.load(1, 2, make_modulus(cs.rng(), 16, Style::kRandom), true);
  h.drain();
  Ladder single;
  single.bits.assign(4, 0);
  std::vector<ChainTask> warm = {ladder_chain(cs, single)};
  h.trace().clear();
  uint64_t since = h.cycle();
  run_chains(h, cs, warm);
  int half_step = static_cast<int>(chain_step(h, 0, since) / 2);

  Ladder lp, lq;
  lp.context = 0;
  lq.context = 1;
  for (int i = 0; i < 16; ++i) {
    lp.bits.push_back(static_cast<int>(cs.rng()() % 2));
    lq.bits.push_back(static_cast<int>(cs.rng()() % 2));
  }
  h.trace().clear();
  since = h.cycle();
  uint64_t started = 0;
  ChainTask p = ladder_chain(cs, lp), q = ladder_chain(cs, lq);
  auto issue_p = p.issue_step;
  p.issue_step = [&, issue_p](int k) {
    issue_p(k);
    if (k == 0) started = h.cycle();
  };
  q.can_issue = [&] { return started != 0 && h.cycle() >= started + half_step; };
  std::vector<ChainTask> ladders = {p, q};
  run_chains(h, cs, ladders);
  double p_step = chain_step(h, 0, since), q_step = chain_step(h, 1, since);
  std::printf("MEASURE PAIR ladder s=16 on one context alone: %.1f cycles a step\n", 2.0 * half_step);
  report_step("PAIR step s=16, p and q ladders of 16 steps, q half a step behind", std::max(p_step, q_step),
              150);
  h.end_group();
}

// Random chained commands on every slot: each source from memory, from the
// latest result of any slot, or picked between the latest results of two
// slots, issued as soon as the places allow. One modulus for all slots keeps
// every result an operand of every slot.
void group_chain_random(Harness& h, int commands) {
  h.begin_group("chain-random");
  ChainStimulus cs(h);
  Stimulus& st = cs.base();
  auto& rng = cs.rng();
  h.set_refusal(0.15);
  int issued = 0, chained_sources = 0, picked_second = 0, pairs = 0;
  while (issued < commands) {
    static const int sizes[] = {3, 4, 5, 8, 9, 12, 16, 17, 24, 32, 33, 64};
    int s = sizes[rng() % 12];
    st.clear();
    Words n = make_modulus(rng, s, random_style(rng));
    std::vector<int> slots = s <= kNarrowWords ? std::vector<int>{0, 1, 2, 3} : std::vector<int>{0, 2};
    if (s <= kNarrowWords) {
      st.load(0, 1, n, true);
      st.load(1, 2, n, true);
    } else {
      st.load(0, 1, n, true);
    }
    h.drain();
    std::array<bool, kSlots> has{};
    std::array<Tag, kSlots> latest;
    auto source = [&](void) -> Operand {
      std::vector<int> live;
      for (int k : slots) {
        if (has[k]) live.push_back(k);
      }
      int choice = static_cast<int>(rng() % 4);
      if (live.empty() || choice == 0) return in_memory(pick_operand(rng, n));
      int first = live[rng() % live.size()];
      if (choice == 1) return chained(latest[first]);
      int second = live[rng() % live.size()];
      return chosen(latest[first], latest[second], static_cast<int>(rng() % 2));
    };
    auto count = [&](const Operand& o) {
      chained_sources += o.chained;
      picked_second += o.chained && o.pick;
    };
    int budget = std::min(commands - issued, 40 + static_cast<int>(rng() % 40));
    uint64_t waiting_since = h.cycle();
    for (int i = 0; i < budget;) {
      bool pair = rng() % 4 == 0;
      int k = slots[rng() % slots.size()];
      std::vector<int> named = pair ? std::vector<int>{k & 1, 2 + (k & 1)} : std::vector<int>{k};
      Operand a = source(), b = source(), c = source();
      bool chained_any = a.chained || b.chained || (pair && c.chained);
      if (!cs.ready_for(named, chained_any)) {
        h.step();
        if (h.cycle() - waiting_since > kDoneWatchdog) h.fatal("random chains made no progress");
        continue;
      }
      count(a);
      count(b);
      if (pair) count(c);
      if (pair) {
        auto [low, high] = cs.pair(k & 1, a, b, c);
        latest[k & 1] = low;
        latest[2 + (k & 1)] = high;
        has[k & 1] = has[2 + (k & 1)] = true;
        ++pairs;
      } else {
        latest[k] = cs.mul(k, a, b);
        has[k] = true;
      }
      ++i;
      waiting_since = h.cycle();
    }
    issued += budget;
    h.drain();
  }
  std::printf("chain-random: %d commands, %d PAIR, %d chained sources, %d picking the second candidate\n",
              issued, pairs, chained_sources, picked_second);
  h.set_refusal(0.0);
  h.end_group();
}

// Products at s = 9 to 64 beside products on the other context of their half
// and on the other half. Every context holds a modulus of its own and the
// refusal rate is drawn per job, so the A rows of a block issued ahead meet
// the M*N pass of the block before them at many offsets.
void group_column_random(Harness& h, int commands) {
  h.begin_group("column-random");
  ChainStimulus cs(h);
  Stimulus& st = cs.base();
  auto& rng = cs.rng();
  int issued = 0, beside = 0, beside_context = 0, chained_sources = 0;
  std::array<int, 2> wide{};
  while (issued < commands) {
    st.clear();
    h.set_refusal(0.05 * static_cast<double>(rng() % 7));
    if (h.log()) std::printf("cycle %llu job with %.0f %% of grants refused\n",
                             static_cast<unsigned long long>(h.cycle()), 100.0 * h.refusal());

    // Context 0 of each half at s of 9 or more, context 1 beside it when
    // the half allows one
    std::vector<int> slots;
    for (int half = 0; half < 2; ++half) {
      int base = 2 * half;
      bool narrow = rng() % 2 == 0;
      int s = narrow ? 9 + static_cast<int>(rng() % (kNarrowWords - 8))
                     : kNarrowWords + 1 + static_cast<int>(rng() % (kMaxWords - kNarrowWords));
      st.load(base, base, make_modulus(rng, s, random_style(rng)));
      slots.push_back(base);
      ++wide[narrow ? 0 : 1];
      if (narrow) {
        int other = kMinWords + static_cast<int>(rng() % (kNarrowWords - kMinWords + 1));
        st.load(base + 1, base + 1, make_modulus(rng, other, random_style(rng)));
        slots.push_back(base + 1);
      }
    }
    h.drain();

    std::array<bool, kSlots> has{};
    std::array<Tag, kSlots> latest;
    auto source = [&](int k) -> Operand {
      const Words& n = h.slot(k).modulus;
      if (!has[k] || rng() % 3 == 0) return in_memory(pick_operand(rng, n));
      return chained(latest[k]);
    };
    int budget = std::min(commands - issued, 16 + static_cast<int>(rng() % 16));
    uint64_t waiting_since = h.cycle();
    for (int i = 0; i < budget;) {
      size_t first = rng() % slots.size();
      int chosen_slot = -1;
      Operand a, b;
      for (size_t n = 0; n < slots.size() && chosen_slot < 0; ++n) {
        int k = slots[(first + n) % slots.size()];
        Operand ta = source(k), tb = source(k);
        if (!cs.ready_for({k}, ta.chained || tb.chained)) continue;
        chosen_slot = k;
        a = ta;
        b = tb;
      }
      if (chosen_slot < 0) {
        h.step();
        if (h.cycle() - waiting_since > kDoneWatchdog) h.fatal("column-random made no progress");
        continue;
      }
      int k = chosen_slot;
      bool others = false;
      for (int x : slots) others = others || (x != k && h.queued(x) != 0);
      beside += others;
      beside_context += h.queued(k ^ 1) != 0 && h.slot(k ^ 1).loaded;
      chained_sources += a.chained + b.chained;
      latest[k] = cs.mul(k, a, b);
      has[k] = true;
      ++i;
      waiting_since = h.cycle();
    }
    issued += budget;
    h.drain();
  }
  std::printf("column-random: %d products, %d jobs with context 1 beside, %d with s above 16, "
              "%d issued beside another product, %d beside the other context, %d chained sources\n",
              issued, wide[0], wide[1], beside, beside_context, chained_sources);
  if (beside_context == 0 || beside == 0) h.error("no product ran beside another context");
  h.set_refusal(0.0);
  h.end_group();
}

// The sizes and refusal of the job in which column-random found a slot's
// result selected again before its write-back had read the store: slot 0
// at s = 50, slot 2 at s = 12 and slot 3 at s = 4, 30 % of grants refused,
// products on each slot's latest result or on memory, issued as soon as the
// places allow
void group_column_refused(Harness& h, int commands) {
  h.begin_group("column-refused");
  ChainStimulus cs(h);
  Stimulus& st = cs.base();
  auto& rng = cs.rng();
  st.clear();
  st.load(0, 0, make_modulus(rng, 50, random_style(rng)));
  st.load(2, 2, make_modulus(rng, 12, random_style(rng)));
  st.load(3, 3, make_modulus(rng, 4, random_style(rng)));
  h.drain();
  h.set_refusal(0.3);
  const std::vector<int> slots = {0, 2, 3};
  std::array<bool, kSlots> has{};
  std::array<Tag, kSlots> latest;
  auto source = [&](int k) -> Operand {
    if (!has[k] || rng() % 3 == 0) return in_memory(pick_operand(rng, h.slot(k).modulus));
    return chained(latest[k]);
  };
  uint64_t waiting_since = h.cycle();
  for (int i = 0; i < commands;) {
    size_t first = rng() % slots.size();
    int chosen_slot = -1;
    Operand a, b;
    for (size_t n = 0; n < slots.size() && chosen_slot < 0; ++n) {
      int k = slots[(first + n) % slots.size()];
      Operand ta = source(k), tb = source(k);
      if (!cs.ready_for({k}, ta.chained || tb.chained)) continue;
      chosen_slot = k;
      a = ta;
      b = tb;
    }
    if (chosen_slot < 0) {
      h.step();
      if (h.cycle() - waiting_since > kDoneWatchdog) h.fatal("column-refused made no progress");
      continue;
    }
    latest[chosen_slot] = cs.mul(chosen_slot, a, b);
    has[chosen_slot] = true;
    ++i;
    waiting_since = h.cycle();
  }
  h.drain();
  h.set_refusal(0.0);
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

  // Beside a context of the other owner a wide load is dropped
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

// A load that unloads the other context of its half is offered while that
// context is busy. It must be accepted only once the context is idle, and
// then unload it.
void group_load_beside(Harness& h) {
  h.begin_group("load-beside");
  Stimulus st(h);
  auto& rng = st.rng();
  h.set_refusal(0.1);
  Words n8 = make_modulus(rng, 8, Style::kRandom);
  for (int s : {17, 32, 64}) {
    st.clear();
    st.load(1, 2, n8);
    background(st, h, 3, 16);
    st.mul_random(1);
    Command wide = st.load_command(0, 1, make_modulus(rng, s, Style::kRandom));
    h.wait_free({0});
    uint64_t accepted = h.issue(wide);
    if (accepted <= h.last_done(1)) {
      h.error("MOD_LOAD s=%d accepted in cycle %llu, before slot 1 was idle", s,
              static_cast<unsigned long long>(accepted));
    }
    h.drain();
    expect_fault(h, st.bare_mul(1, 2, 8));
  }
  st.clear();
  st.load(0, 1, make_modulus(rng, 40, Style::kRandom));
  background(st, h, 2, 8);
  st.mul_random(0);
  Command narrow = st.load_command(1, 2, n8);
  h.wait_free({1});
  uint64_t accepted = h.issue(narrow);
  if (accepted <= h.last_done(0)) {
    h.error("MOD_LOAD of context 1 accepted in cycle %llu, before slot 0 was idle",
            static_cast<unsigned long long>(accepted));
  }
  h.drain();
  expect_fault(h, st.bare_mul(0, 1, 40));
  h.drain();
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
// Chained issue: faults and wipes
// =============================================================================

// A chained command that must be dropped. Its destination is not in flight,
// so a write there fails the write check.
void chain_drop(Harness& h, ChainStimulus& cs, Command cmd, const char* what) {
  cs.wait_ready(Harness::named_slots(cmd));
  if (h.log()) std::printf("cycle %llu drop expected: %s\n", static_cast<unsigned long long>(h.cycle()), what);
  cs.issue(cmd, true);
  h.step(static_cast<int>(kFaultWindow) + 2);
}

// The timing of the late candidate check (sections 3.2 and 3.4): a bad
// candidate of a command accepted in t holds its place and shows its tag as
// waiting in t + 1 and pulses fault_o in t + 2, a check at acceptance pulses
// in t + 1, and the faults of one cycle give one pulse
void group_chain_late(Harness& h) {
  h.begin_group("chain-late");
  ChainStimulus cs(h);
  Stimulus& st = cs.base();
  auto& rng = cs.rng();
  h.set_refusal(0.0);
  st.clear();
  for (int k = 0; k < kSlots; ++k) st.load(k, k, make_modulus(rng, 8, random_style(rng)));
  h.drain();
  auto fresh = [&](int slot) { return in_memory(random_below(rng, h.slot(slot).modulus)); };
  Tag t0 = cs.mul(0, fresh(0), fresh(0));
  h.drain();
  Tag nothing = t0;
  nothing.seq = (t0.seq + 9) % kSeqCount;

  auto faults_since = [&](uint64_t since) {
    std::vector<uint64_t> out;
    for (const auto& e : h.trace()) {
      if (e.kind == 2 && e.cycle >= since) out.push_back(e.cycle);
    }
    return out;
  };

  for (int round = 0; round < 3; ++round) {
    // A candidate that names no result
    h.trace().clear();
    Command bad = cs.mul_command(1, chained(nothing), fresh(1));
    cs.wait_ready({1});
    uint64_t t = cs.issue(bad, true);
    unsigned place = h.place_busy();
    int waiting = h.waiting_tag(1);
    h.step(6);
    std::vector<uint64_t> seen = faults_since(t);
    if (!((place >> 1) & 1)) h.error("a command with a bad candidate did not hold its place in t + 1");
    if (waiting != encode(cs.tag_of(bad, 1))) h.error("chain_o.waiting[1] in t + 1 is %02x, not the tag of the command", waiting & 0xff);
    if (seen.size() != 1 || seen[0] != t + 2) {
      h.error("bad candidate accepted in %llu: %zu fault pulses, the first in %lld, expected one in t + 2",
              static_cast<unsigned long long>(t), seen.size(),
              seen.empty() ? -1LL : static_cast<long long>(seen[0] - t));
    }

    // A check at acceptance
    h.trace().clear();
    Command wrong = cs.mul_command(2, fresh(2), fresh(2));
    wrong.mod_id = (wrong.mod_id + 1) % 4;
    h.wait_free({2});
    t = cs.issue(wrong, true);
    h.step(6);
    seen = faults_since(t);
    if (seen.size() != 1 || seen[0] != t + 1) {
      h.error("wrong mod_id accepted in %llu: %zu fault pulses, the first in %lld, expected one in t + 1",
              static_cast<unsigned long long>(t), seen.size(),
              seen.empty() ? -1LL : static_cast<long long>(seen[0] - t));
    }

    // Both in one cycle: the candidate check of a command accepted in t and
    // the acceptance check of one accepted in t + 1 give one pulse in t + 2
    h.trace().clear();
    Command first = cs.mul_command(1, chained(nothing), fresh(1));
    Command second = cs.mul_command(2, fresh(2), fresh(2));
    second.mod_id = (second.mod_id + 1) % 4;
    cs.wait_ready({1});
    h.wait_free({2});
    t = cs.issue(first, true);
    uint64_t t2 = cs.issue(second, true);
    h.merge_expected_faults();
    h.step(6);
    seen = faults_since(t);
    if (t2 != t + 1) {
      h.error("the second faulty command was accepted %llu cycles after the first, not in the next",
              static_cast<unsigned long long>(t2 - t));
    } else if (seen.size() != 1 || seen[0] != t + 2) {
      h.error("faults of one cycle: %zu pulses, the first %lld cycles after the first acceptance, expected one "
              "in t + 2", seen.size(), seen.empty() ? -1LL : static_cast<long long>(seen[0] - t));
    }
    h.drain();
  }

  // Products still run afterwards
  Tag t1 = cs.mul(1, chained(t0), fresh(1));
  cs.mul(3, chained(t1), fresh(3));
  h.drain();
  h.end_group();
}

void group_chain_fault(Harness& h) {
  h.begin_group("chain-fault");
  ChainStimulus cs(h);
  Stimulus& st = cs.base();
  auto& rng = cs.rng();
  h.set_refusal(0.1);
  st.clear();
  h.set_owner_map(0b1000);
  for (int k = 0; k < kSlots; ++k) st.load(k, k, make_modulus(rng, 8, random_style(rng)));
  h.drain();
  auto fresh = [&](int slot) { return in_memory(random_below(rng, h.slot(slot).modulus)); };
  Tag t0 = cs.mul(0, fresh(0), fresh(0));
  Tag t2 = cs.mul(2, fresh(2), fresh(2));
  Tag t3 = cs.mul(3, fresh(3), fresh(3));
  h.drain();

  // A candidate that names no result: an unused sequence number, the other
  // owner, an unused producer code, a slot of the other owner, no ALU result
  Tag unused = t0;
  unused.seq = (t0.seq + 7) % kSeqCount;
  Tag other_owner = t0;
  other_owner.owner = kOwnEcc;
  Tag bad_code = t0;
  bad_code.producer = 5;
  Tag foreign = t3;
  foreign.owner = kOwnMexp;
  Tag no_alu = {kOwnMexp, kAlu, 3};
  const std::vector<std::pair<Tag, const char*>> nothing = {{unused, "unused seq"},
                                                            {other_owner, "candidate of the other owner"},
                                                            {bad_code, "producer code 5"},
                                                            {foreign, "slot of the other owner"},
                                                            {no_alu, "no ALU result"}};
  for (const auto& [tag, what] : nothing) {
    chain_drop(h, cs, cs.mul_command(1, chained(tag), fresh(1)), what);
    chain_drop(h, cs, cs.mul_command(1, chosen(t2, tag, 0), fresh(1)), what);
    chain_drop(h, cs, cs.mul_command(1, fresh(1), chosen(tag, t0, 1)), what);
  }

  // A held result of the other owner, and a candidate naming the command's
  // own result
  chain_drop(h, cs, cs.mul_command(1, chained(t3), fresh(1)), "held result of the other owner");
  chain_drop(h, cs, cs.mul_command(1, chosen(t0, t3, 0), fresh(1)), "held result of the other owner, not picked");
  Command own = cs.mul_command(1, fresh(1), fresh(1));
  own.chained[1] = true;
  own.candidate[1][0] = own.candidate[1][1] = cs.tag_of(own, 1);
  chain_drop(h, cs, own, "own result");

  // Chain and forward both set, and a chained modulus
  Command both = cs.mul_command(1, chained(t0), fresh(1));
  both.forward[0] = true;
  chain_drop(h, cs, both, "chain and forward");
  Command load = st.load_command(1, 1, h.slot(1).modulus);
  load.chained[0] = true;
  load.candidate[0][0] = load.candidate[0][1] = t0;
  chain_drop(h, cs, load, "chained modulus");

  // A tag that names two live results: a product given the sequence number
  // of the slot's stored result, and a consumer naming it while both live
  Command twin = cs.mul_command(0, fresh(0), fresh(0));
  twin.seq = t0.seq;
  h.wait_free({0});
  cs.issue(twin);
  chain_drop(h, cs, cs.mul_command(1, chained(t0), fresh(1)), "tag of two live results");
  chain_drop(h, cs, cs.mul_command(1, chosen(t2, t0, 0), fresh(1)), "candidate of two live results");

  // A held result of another s, and an ALU candidate above 16 words
  st.load(2, 2, make_modulus(rng, 12, random_style(rng)));
  h.drain();
  Tag t2_wide = cs.mul(2, fresh(2), fresh(2));
  h.drain();
  chain_drop(h, cs, cs.mul_command(0, chained(t2_wide), fresh(0)), "held result of another s");
  st.load(2, 2, make_modulus(rng, 8, random_style(rng)));
  h.drain();
  t2 = cs.mul(2, fresh(2), fresh(2));
  h.drain();
  st.load(0, 0, make_modulus(rng, 20, random_style(rng)));
  h.drain();
  chain_drop(h, cs, cs.mul_command(0, chosen(no_alu, no_alu, 0), fresh(0)), "ALU candidate at s = 20");

  // The result of a dropped command
  Command dropped = cs.mul_command(2, fresh(2), fresh(2));
  dropped.mod_id = 3;
  Tag lost = cs.tag_of(dropped, 2);
  chain_drop(h, cs, dropped, "producer with a wrong mod_id");
  chain_drop(h, cs, cs.mul_command(2, chained(lost), fresh(2)), "result of a dropped command");

  // A wide MOD_LOAD takes the place of the context it unloads: a chained
  // command for that context is held back until the load has launched, and
  // then finds the context empty
  st.load(1, 1, make_modulus(rng, 8, random_style(rng)));
  h.drain();
  Tag t1_kept = cs.mul(1, fresh(1), fresh(1));
  h.drain();
  Command late = cs.mul_command(1, chained(t1_kept), fresh(1));
  h.wait_free({0, 1});
  h.issue(st.load_command(0, 0, make_modulus(rng, 32, random_style(rng))));
  cs.issue(late, true);
  h.drain();

  // A PAIR naming its own result of half 1
  st.load(0, 1, make_modulus(rng, 8, random_style(rng)), true);
  h.drain();
  const Words& low = st.pair_modulus(0);
  Command own_pair = cs.pair_command(0, in_memory(random_below(rng, low)), in_memory(random_below(rng, low)),
                                     in_memory(random_below(rng, low)));
  own_pair.chained[2] = true;
  own_pair.candidate[2][0] = own_pair.candidate[2][1] = cs.tag_of(own_pair, 2);
  chain_drop(h, cs, own_pair, "own result of the other half");
  t2 = cs.mul(2, fresh(2), fresh(2));
  h.drain();

  // Products still run on every slot after the faults
  st.load(0, 0, make_modulus(rng, 8, random_style(rng)));
  st.load(1, 1, make_modulus(rng, 8, random_style(rng)));
  h.drain();
  t0 = cs.mul(0, fresh(0), fresh(0));
  Tag t1 = cs.mul(1, chained(t0), fresh(1));
  cs.mul(2, chained(t1), chained(t2));
  h.drain();

  // A producer dropped while it waits: it names slot 0's stored result, which
  // a MOD_LOAD empties before the producer can start, and its consumer
  // faults in turn
  t0 = cs.mul(0, fresh(0), fresh(0));
  h.drain();
  cs.mul(2, fresh(2), fresh(2));
  Tag waiting = cs.mul(2, chained(t0), fresh(2));
  cs.mul(1, chained(waiting), fresh(1));
  h.wait_free({0});
  h.expect_waiting_fault(2, 64);
  h.expect_waiting_fault(1, 64);
  h.issue(st.load_command(0, 0, h.slot(0).modulus));
  h.drain();
  cs.mul(1, fresh(1), fresh(1));
  cs.mul(2, fresh(2), fresh(2));
  h.drain();
  h.set_owner_map(0);
  h.set_refusal(0.0);
  h.end_group();
}

// Commands running and waiting on every slot, then CLEAR or halt: no waiting
// command may start or write. The same with a new owner map once the slots
// are idle. Afterwards every store is empty, every slot unloaded, and a new
// job runs.
void group_chain_wipe(Harness& h) {
  ChainStimulus cs(h);
  Stimulus& st = cs.base();
  auto& rng = cs.rng();
  for (const char* how : {"clear", "halt", "owner map"}) {
    for (int delay : {3, 45, 120}) {
      h.begin_group(std::string("chain-wipe ") + how + " after " + std::to_string(delay));
      h.set_refusal(0.1);
      st.clear();
      for (int k = 0; k < kSlots; ++k) st.load(k, k, make_modulus(rng, 12, random_style(rng)));
      h.drain();
      auto fresh = [&](int slot) { return in_memory(random_below(rng, h.slot(slot).modulus)); };
      std::array<Tag, kSlots> first;
      for (int k = 0; k < kSlots; ++k) first[k] = cs.mul(k, fresh(k), fresh(k));
      for (int k = 0; k < kSlots; ++k) cs.mul(k, chained(first[k ^ 2]), chained(first[k]));
      h.step(delay);

      if (std::strcmp(how, "clear") == 0) {
        Command clear;
        clear.op = kClear;
        h.issue(clear);
        h.drain();
      } else if (std::strcmp(how, "halt") == 0) {
        h.set_halt(true);
        h.step(static_cast<int>(kWipeCycles) + 4);
        if (!h.halt_reached_idle()) h.error("halt never reached idle_o");
        h.set_halt(false);
        h.step(2);
      } else {
        // The map changes only between jobs, so the slots are idle and keep
        // their results when it changes
        h.drain();
        h.set_owner_map(0b0101);
        h.step(2);
      }
      for (int k = 0; k < kSlots; ++k) {
        if (h.stored_shown(k)) h.error("slot %d still shows a stored result after the %s", k, how);
      }

      // Every slot unloaded, then a new job
      for (int k = 0; k < kSlots; ++k) expect_fault(h, st.bare_mul(k, k, 12));
      for (int k = 0; k < kSlots; ++k) st.load(k, k, make_modulus(rng, 12, random_style(rng)));
      h.drain();
      Tag t = cs.mul(0, fresh(0), fresh(0));
      cs.mul(2, chained(t), fresh(2));
      h.drain();
      h.set_owner_map(0);
      h.set_refusal(0.0);
      h.end_group();
    }
  }

  // A candidate check that fails in the cycle of a CLEAR still pulses
  // fault_o: a product naming a held result of the other owner is accepted
  // and a CLEAR follows in the next cycle
  h.begin_group("chain-wipe clear beside a failing check");
  st.clear();
  h.set_owner_map(0b1000);
  for (int k = 0; k < kSlots; ++k) st.load(k, k, make_modulus(rng, 8, random_style(rng)));
  h.drain();
  Tag foreign = cs.mul(3, in_memory(random_below(rng, h.slot(3).modulus)),
                       in_memory(random_below(rng, h.slot(3).modulus)));
  h.drain();
  for (int round = 0; round < 2; ++round) {
    Command bad = cs.mul_command(1, round ? chosen(foreign, foreign, 1) : chained(foreign),
                                 in_memory(random_below(rng, h.slot(1).modulus)));
    cs.wait_ready({1});
    cs.issue(bad, true);
    Command clear;
    clear.op = kClear;
    h.issue(clear);
    h.drain();
    for (int k = 0; k < kSlots; ++k) st.load(k, k, make_modulus(rng, 8, random_style(rng)));
    h.drain();
    foreign = cs.mul(3, in_memory(random_below(rng, h.slot(3).modulus)),
                     in_memory(random_below(rng, h.slot(3).modulus)));
    h.drain();
  }
  h.set_owner_map(0);
  h.end_group();
}

// The store rule broken on purpose: a consumer waits for a late second
// candidate, the second product of a chain on slot 2, while slot 0 selects
// the result after the one it names. The consumer must find the tag gone and
// fault, never take the new words.
void group_chain_lifetime(Harness& h) {
  h.begin_group("chain-lifetime");
  ChainStimulus cs(h);
  Stimulus& st = cs.base();
  auto& rng = cs.rng();
  for (int round = 0; round < 3; ++round) {
    st.clear();
    Words n = make_modulus(rng, 16, random_style(rng));
    st.load(0, 1, n, true);
    st.load(1, 2, n, true);
    h.drain();
    auto fresh = [&]() { return in_memory(random_below(rng, n)); };
    Tag kept = cs.mul(0, fresh(), fresh());
    h.drain();

    Tag first = cs.mul(2, fresh(), fresh());
    Tag late = cs.mul(2, chained(first), fresh());
    h.step(round * 5);
    Command consumer = cs.mul_command(3, chosen(kept, late, round % 2), fresh());
    cs.issue(consumer);
    h.expect_waiting_fault(3, kDoneWatchdog);
    h.wait_free({0});
    cs.issue(cs.mul_command(0, fresh(), fresh()));
    h.drain();
  }
  h.end_group();
}

// =============================================================================
// Chained issue through the ALU's ports
// =============================================================================

// The ALU is a model here: it reads array results through alu_read_i,
// checking every row, and offers its own results, a + b mod N, through
// malu_chain_i and malu_row_i
Words add_mod(const Words& a, const Words& b, const Words& n) {
  Bn bn_a = to_bn(a), bn_b = to_bn(b), bn_n = to_bn(n), sum(BN_new());
  BN_mod_add(sum.get(), bn_a.get(), bn_b.get(), bn_n.get(), g_ctx);
  return from_bn(sum.get(), static_cast<int>(n.size()));
}

void group_chain_alu(Harness& h) {
  h.begin_group("chain-alu");
  ChainStimulus cs(h);
  Stimulus& st = cs.base();
  auto& rng = cs.rng();
  h.set_refusal(0.1);
  h.expect_alu_rows(true);
  int alu_seq = 0;
  auto alu_tag = [&](int owner) {
    alu_seq = (alu_seq + 1) % kSeqCount;
    return Tag{owner, kAlu, alu_seq};
  };

  for (int s : {4, 8, 16}) {
    st.clear();
    Words n = make_modulus(rng, s, random_style(rng));
    for (int k = 0; k < kSlots; ++k) st.load(k, k, n);
    h.drain();
    int rows = (s + kBanks - 1) / kBanks;

    // Array, ALU and array again, alternating halves: the ALU reads each
    // array result from its store, in the cycle of its last select for the
    // last row, and the next product takes the ALU's result while the ALU
    // still runs and after it stored it
    Tag x = cs.mul(0, in_memory(random_below(rng, n)), in_memory(random_below(rng, n)));
    h.alu_read_at_last(2, 0, rows - 1);
    for (int round = 0; round < 8; ++round) {
      int producer = round % 2 ? 3 : 0;
      int consumer = round % 2 ? 0 : 3;
      while (!h.stored_shown(producer) || h.queued(producer) != 0) h.step();
      h.alu_read(0, producer, rows);
      h.step(rows + 1);
      Tag ya = alu_tag(h.owner(consumer));
      h.alu_run(ya, add_mod(cs.value(x), cs.value(x), n), 6 + round % 3);
      h.step(1);
      Tag z = cs.mul(consumer, chained(ya), chosen(x, ya, round % 2));
      h.alu_read_at_last(2, consumer, rows - 1);
      while (h.alu_busy()) h.step();
      cs.mul(producer, chosen(ya, z, round % 2), in_memory(random_below(rng, n)));
      x = z;
    }
    h.drain();
    if (h.alu_rows_checked() == 0 || h.alu_rows_served() == 0) h.error("no rows crossed the ALU's ports");

    // ALU candidates on products above 16 words name no result
    if (s == 16) {
      Tag held = alu_tag(kOwnMexp);
      h.alu_run(held, random_below(rng, n), 1);
      h.step(3);
      st.load(0, 0, make_modulus(rng, 17, random_style(rng)));
      st.load(2, 2, make_modulus(rng, 32, random_style(rng)));
      h.drain();
      for (int k : {0, 2}) {
        Command cmd = cs.mul_command(k, chained(held), in_memory(random_below(rng, h.slot(k).modulus)));
        chain_drop(h, cs, cmd, "ALU candidate above 16 words");
      }
    }
  }

  // A stored ALU word with bad parity fails the job with ST_OPMEM_PARITY,
  // and the copy goes on
  st.clear();
  Words n = make_modulus(rng, 8, random_style(rng));
  st.load(2, 2, n);
  h.drain();
  Tag bad = alu_tag(kOwnMexp);
  h.alu_run(bad, random_below(rng, n), 1);
  h.step(3);
  h.alu_bad_parity(alu_entry(bad), 5);
  h.expect_fault_status(kOpmemParity, 400, "copy of an ALU row with bad parity");
  cs.mul(2, chained(bad), in_memory(random_below(rng, n)));
  h.drain();
  h.alu_bad_parity(alu_entry(bad), -1);
  h.expect_alu_rows(false);
  h.set_refusal(0.0);
  h.end_group();
}

#ifdef TB_MONT_ALU
// =============================================================================
// pri_mont joined to the real pri_malu
// =============================================================================

// An ALU command whose memory sources get places of their own; the places
// are released once it is issued
AluCommand alu_command(Harness& h, int op, int owner, int context, const std::vector<Operand>& sources) {
  AluCommand cmd;
  cmd.op = op;
  cmd.owner = owner;
  cmd.context = context;
  cmd.words = static_cast<int>(h.alu_modulus(context).size());
  for (size_t i = 0; i < sources.size(); ++i) {
    const Operand& o = sources[i];
    if (o.chained) {
      cmd.chained[i] = true;
      cmd.candidate[i][0] = o.candidate[0];
      cmd.candidate[i][1] = o.candidate[1];
      cmd.pick[i] = o.pick;
      continue;
    }
    cmd.src[i] = h.free_place(cmd.words);
    h.put(cmd.src[i], o.value);
  }
  cmd.dest = h.free_place(cmd.words);
  cmd.seq = h.alu_next_seq(owner);
  return cmd;
}

Tag alu_run(Harness& h, const AluCommand& cmd, bool expect_drop = false) {
  h.alu_issue(cmd, expect_drop);
  h.release_places();
  return {cmd.owner, kAlu, cmd.seq};
}

void alu_load(Harness& h, int owner, int context, const Words& n) {
  AluCommand cmd;
  cmd.op = kAluLoadMod;
  cmd.owner = owner;
  cmd.context = context;
  cmd.words = static_cast<int>(n.size());
  cmd.src[0] = h.free_place(cmd.words);
  h.put(cmd.src[0], n);
  cmd.seq = h.alu_next_seq(owner);
  h.alu_issue(cmd);
  h.release_places();
  h.drain();
}

void wait_alu(Harness& h) {
  uint64_t start = h.cycle();
  while (!h.alu_idle()) {
    h.step();
    if (h.cycle() - start > kDoneWatchdog) h.fatal("the ALU never became idle");
  }
}

// One modulus on every slot that takes s and in ALU context 0
std::vector<int> load_joined(Harness& h, ChainStimulus& cs, int owner, int s, Words& n) {
  Stimulus& st = cs.base();
  st.clear();
  h.alu_job_start();
  h.set_owner_map(owner ? 0xf : 0x0);
  n = make_modulus(cs.rng(), s, random_style(cs.rng()));
  st.load(0, 1, n, true);
  std::vector<int> slots = {0, 2};
  if (s <= kNarrowWords) {
    st.load(1, 2, n, true);
    slots = {0, 1, 2, 3};
  }
  alu_load(h, owner, 0, n);
  h.drain();
  return slots;
}

// ALU sources chained from each array slot, in flight and stored, and from
// the ALU's own store; array products naming ALU results in flight and
// stored, at s = 4, 9, 16, 32 and 64
void group_alu_sources(Harness& h) {
  h.begin_group("alu-sources");
  ChainStimulus cs(h);
  auto& rng = cs.rng();
  h.set_refusal(0.1);
  h.expect_alu_rows(true);
  int alu_from_array = 0, array_from_alu = 0, alu_from_alu = 0;
  for (int s : {4, 9, 16, 32, 64}) {
    int owner = s % 2 ? kOwnMexp : kOwnEcc;
    Words n;
    std::vector<int> slots = load_joined(h, cs, owner, s, n);
    Tag previous;
    bool have_previous = false;
    for (int k : slots) {
      for (int stored = 0; stored < 2; ++stored) {
        Tag product = cs.mul(k, in_memory(pick_operand(rng, n)), in_memory(pick_operand(rng, n)));
        if (stored) h.drain();
        h.step();
        static const int kOps[] = {kAluAdd, kAluSub, kAluAddSub, kAluSubSub, kAluHalve, kAluSelect};
        int op = kOps[rng() % 6];
        std::vector<Operand> sources = {chained(product)};
        if (alu_sources(op) > 1) {
          sources.push_back(have_previous && s <= kAluWords ? chained(previous) : in_memory(pick_operand(rng, n)));
          alu_from_alu += have_previous && s <= kAluWords;
        }
        if (alu_sources(op) > 2) sources.push_back(chosen(product, product, 1));
        AluCommand cmd = alu_command(h, op, owner, 0, sources);
        cmd.select = rng() % 2;
        Tag result = alu_run(h, cmd);
        ++alu_from_array;
        if (s <= kAluWords) {
          // The next product takes the ALU result, in flight or stored
          if (stored) wait_alu(h);
          h.step();
          int consumer = slots[(k + 1) % slots.size()];
          wait_alu(h);
          cs.mul(consumer, chained(result), in_memory(pick_operand(rng, n)));
          ++array_from_alu;
          previous = result;
          have_previous = true;
        }
        wait_alu(h);
        h.drain();
      }
    }
  }
  std::printf("alu-sources: %d ALU commands on array results, %d on ALU results, %d products on ALU results\n",
              alu_from_array, alu_from_alu, array_from_alu);
  h.expect_alu_rows(false);
  h.set_refusal(0.0);
  h.end_group();
}

// The size limit of a CP_ALU candidate: taken at 16 words, dropped with
// ST_SLOT_OWNER above it by the array and by the ALU
void group_alu_size(Harness& h) {
  h.begin_group("alu-size");
  ChainStimulus cs(h);
  auto& rng = cs.rng();
  h.set_refusal(0.1);
  h.expect_alu_rows(true);
  int owner = kOwnEcc;
  Words n;
  load_joined(h, cs, owner, kAluWords, n);
  Tag product = cs.mul(0, in_memory(pick_operand(rng, n)), in_memory(pick_operand(rng, n)));
  h.step();
  Tag result = alu_run(h, alu_command(h, kAluAdd, owner, 0, {chained(product), in_memory(pick_operand(rng, n))}));
  h.step();
  cs.mul(2, chained(result), in_memory(pick_operand(rng, n)));
  h.drain();

  // Slots 0 and 2 at 17 and 32 words, ALU context 1 at 17 words
  Stimulus& st = cs.base();
  Words wide = make_modulus(rng, 17, random_style(rng));
  st.load(0, 3, wide);
  st.load(2, 3, make_modulus(rng, 32, random_style(rng)));
  alu_load(h, owner, 1, wide);
  h.drain();
  for (int k : {0, 2}) {
    for (int pick = 0; pick < 2; ++pick) {
      Command cmd = cs.mul_command(k, pick ? chosen(result, result, 1) : chained(result),
                                   in_memory(random_below(rng, h.slot(k).modulus)));
      chain_drop(h, cs, cmd, "ALU candidate above 16 words");
    }
  }
  Tag wide_product = cs.mul(0, in_memory(pick_operand(rng, wide)), in_memory(pick_operand(rng, wide)));
  h.step();
  alu_run(h, alu_command(h, kAluAdd, owner, 1, {chained(result), chained(wide_product)}), true);
  h.step(static_cast<int>(kFaultWindow) + 2);
  alu_run(h, alu_command(h, kAluSub, owner, 1, {chained(wide_product), in_memory(pick_operand(rng, wide))}));
  h.drain();
  h.expect_alu_rows(false);
  h.set_refusal(0.0);
  h.end_group();
}

// ALU commands interleaved with array commands of the same owner, the two
// counters kept apart: every ALU result lands in entry {owner, seq[0]},
// which the stored tags and the products that copy it show
void group_alu_interleave(Harness& h) {
  h.begin_group("alu-interleave");
  ChainStimulus cs(h);
  auto& rng = cs.rng();
  h.set_refusal(0.05);
  h.expect_alu_rows(true);
  int results = 0;
  for (int owner : {kOwnMexp, kOwnEcc}) {
    for (int s : {4, 9}) {
      Words n;
      std::vector<int> slots = load_joined(h, cs, owner, s, n);
      Tag product = cs.mul(slots[0], in_memory(pick_operand(rng, n)), in_memory(pick_operand(rng, n)));
      Tag before{}, last{};
      for (int i = 0; i < 20; ++i) {
        h.step();
        std::vector<Operand> sources = {chained(product)};
        sources.push_back(i >= 1 ? chained(last) : in_memory(pick_operand(rng, n)));
        if (i % 2 && i >= 2 && s <= kBanks) {
          sources.push_back(chained(before));
        } else if (i % 2) {
          sources.push_back(in_memory(pick_operand(rng, n)));
        }
        AluCommand cmd = alu_command(h, i % 2 ? kAluAddSub : kAluAdd, owner, 0, sources);
        Tag result = alu_run(h, cmd);
        ++results;
        before = last;
        last = result;
        wait_alu(h);
        h.step();
        int slot = slots[(i + 1) % slots.size()];
        product = cs.mul(slot, chosen(last, product, i % 2), in_memory(pick_operand(rng, n)));
      }
      h.drain();
      if (alu_entry(last) == alu_entry(before)) h.error("consecutive ALU results share entry %d", alu_entry(last));
      if (!h.alu_holds(last) || !h.alu_holds(before)) h.error("the owner's last two ALU results are not both held");
    }
  }
  std::printf("alu-interleave: %d ALU results between products\n", results);
  h.expect_alu_rows(false);
  h.set_refusal(0.0);
  h.end_group();
}

// MC_CLEAR with an ALU command waiting on a running product, on a stored
// array result and on a stored ALU result: no fault on either unit, nothing
// written, every place empty, and the next job runs
void group_alu_clear(Harness& h) {
  h.begin_group("alu-clear");
  ChainStimulus cs(h);
  auto& rng = cs.rng();
  h.set_refusal(0.0);
  h.expect_alu_rows(true);
  int owner = kOwnMexp;
  for (int s : {4, 16, 64}) {
    for (int variant = 0; variant < 3; ++variant) {
      Words n;
      std::vector<int> slots = load_joined(h, cs, owner, s, n);
      Tag stored = cs.mul(slots.back(), in_memory(pick_operand(rng, n)), in_memory(pick_operand(rng, n)));
      h.drain();
      Tag alu_stored{};
      if (s <= kAluWords) {
        // Two results first, so that the next job's first ALU commands, whose
        // counter starts at zero again, carry other sequence numbers
        for (int i = 0; i < 2; ++i) alu_run(h, alu_command(h, kAluSub, owner, 0, {chained(stored), chained(stored)}));
        alu_stored = alu_run(h, alu_command(h, kAluAdd, owner, 0, {chained(stored), chained(stored)}));
        h.drain();
      }
      Tag running = cs.mul(0, in_memory(pick_operand(rng, n)), in_memory(pick_operand(rng, n)));
      h.step();
      Operand first = chained(running);
      if (variant == 1) first = chosen(stored, running, 0);
      if (variant == 2) first = s <= kAluWords ? chosen(alu_stored, running, 0) : chosen(running, stored, 1);
      alu_run(h, alu_command(h, kAluAdd, owner, 0, {first, chained(stored)}));
      h.step(5 + static_cast<int>(rng() % 10));
      Command clear;
      clear.op = kClear;
      h.issue(clear);
      h.drain();
      if (!h.alu_idle()) h.error("an ALU command is still expected after the CLEAR");

      // The emptied stores name nothing afterwards
      Words again;
      load_joined(h, cs, owner, s, again);
      if (s <= kAluWords) {
        alu_run(h, alu_command(h, kAluAdd, owner, 0, {chained(alu_stored), in_memory(pick_operand(rng, again))}),
                true);
        h.step(static_cast<int>(kFaultWindow) + 2);
      }
      Tag fresh = cs.mul(0, in_memory(pick_operand(rng, again)), in_memory(pick_operand(rng, again)));
      h.step();
      alu_run(h, alu_command(h, kAluSub, owner, 0, {chained(fresh), in_memory(pick_operand(rng, again))}));
      h.drain();
    }
  }
  h.expect_alu_rows(false);
  h.end_group();
}

// Producer and consumer on the two units offered in consecutive cycles, the
// least that section 10.2 allows
void group_alu_handoff(Harness& h) {
  h.begin_group("alu-handoff");
  ChainStimulus cs(h);
  auto& rng = cs.rng();
  h.set_refusal(0.0);
  h.expect_alu_rows(true);
  int owner = kOwnEcc;
  for (int s : {4, 8}) {
    Words n;
    load_joined(h, cs, owner, s, n);
    for (int round = 0; round < 4; ++round) {
      Tag product = cs.mul(round % 2 ? 2 : 0, in_memory(pick_operand(rng, n)), in_memory(pick_operand(rng, n)));
      AluCommand cmd = alu_command(h, kAluAdd, owner, 0, {chained(product), in_memory(pick_operand(rng, n))});
      Tag result = alu_run(h, cmd);
      Command next = cs.mul_command(round % 2 ? 0 : 2, chained(result), in_memory(pick_operand(rng, n)));
      cs.issue(next);
      h.drain();
    }
  }
  h.expect_alu_rows(false);
  h.end_group();
}

// Random products and ALU commands on one modulus, each source from memory,
// from the latest result of an array slot or of the ALU, or picked between
// two of them, issued as soon as the places and the stores' rules allow
void group_alu_random(Harness& h, int commands) {
  h.begin_group("alu-random");
  ChainStimulus cs(h);
  auto& rng = cs.rng();
  h.expect_alu_rows(true);
  int issued = 0, alu_commands = 0, crossing = 0;
  while (issued < commands) {
    static const int sizes[] = {3, 4, 5, 8, 9, 12, 16, 17, 32};
    int s = sizes[rng() % 9];
    int owner = static_cast<int>(rng() % 2);
    Words n;
    std::vector<int> slots = load_joined(h, cs, owner, s, n);
    h.set_refusal(0.05 * static_cast<double>(rng() % 5));
    std::array<bool, kSlots> has{};
    std::array<Tag, kSlots> latest;
    std::vector<Tag> alu;  // ALU results of this job, oldest first
    auto pick = [&]() -> Operand {
      std::vector<Tag> live;
      for (int k : slots) {
        if (has[k]) live.push_back(latest[k]);
      }
      // An ALU result above 16 words is not stored, and a multi-group ALU
      // command names only the ALU result just before it
      if (!alu.empty() && s <= kAluWords) live.push_back(alu.back());
      if (live.empty() || rng() % 4 == 0) return in_memory(pick_operand(rng, n));
      Tag first = live[rng() % live.size()];
      if (rng() % 3) return chained(first);
      Tag second = live[rng() % live.size()];
      return chosen(first, second, static_cast<int>(rng() % 2));
    };
    int budget = std::min(commands - issued, 20 + static_cast<int>(rng() % 20));
    uint64_t waiting_since = h.cycle();
    for (int i = 0; i < budget;) {
      bool to_alu = rng() % 3 == 0;
      if (to_alu) {
        Operand a = pick(), b = pick();
        bool ready = h.alu_pending_count() < 2 && !h.alu_entry_named(owner, h.alu_peek_seq(owner));
        if (!ready) {
          h.step();
          if (h.cycle() - waiting_since > kDoneWatchdog) h.fatal("alu-random made no progress");
          continue;
        }
        h.step();  // a producer on the array was accepted in an earlier cycle
        for (const Operand* o : {&a, &b}) crossing += o->chained && o->candidate[o->pick].producer < kSlots;
        Tag result = alu_run(h, alu_command(h, rng() % 2 ? kAluAdd : kAluSub, owner, 0, {a, b}));
        alu.push_back(result);
        ++alu_commands;
      } else {
        int k = slots[rng() % slots.size()];
        Operand a = pick(), b = pick();
        bool chained_any = a.chained || b.chained;
        if (!cs.ready_for({k}, chained_any) || h.alu_reads_slot(k)) {
          h.step();
          if (h.cycle() - waiting_since > kDoneWatchdog) h.fatal("alu-random made no progress");
          continue;
        }
        h.step();  // a producer on the ALU was accepted in an earlier cycle
        for (const Operand* o : {&a, &b}) crossing += o->chained && o->candidate[o->pick].producer == kAlu;
        latest[k] = cs.mul(k, a, b);
        has[k] = true;
      }
      ++i;
      waiting_since = h.cycle();
    }
    issued += budget;
    h.drain();
  }
  std::printf("alu-random: %d commands, %d to the ALU, %d sources crossing between the units\n", issued,
              alu_commands, crossing);
  h.expect_alu_rows(false);
  h.set_refusal(0.0);
  h.end_group();
}

// Products and ALU commands in one chain at s = 4, each taking the result
// before it, with no grant refused. The other ALU source comes from memory,
// or from a product kept in the store of slot 1.
void group_alu_measure(Harness& h) {
  h.begin_group("alu-measure");
  ChainStimulus cs(h);
  auto& rng = cs.rng();
  h.set_refusal(0.0);
  h.expect_alu_rows(true);
  int owner = kOwnEcc;
  for (int variant = 0; variant < 2; ++variant) {
    Words n;
    load_joined(h, cs, owner, 4, n);
    Tag kept = cs.mul(1, in_memory(random_below(rng, n)), in_memory(random_below(rng, n)));
    h.drain();
    h.trace().clear();
    h.alu_lasts().clear();
    Tag product = cs.mul(0, in_memory(random_below(rng, n)), in_memory(random_below(rng, n)));
    for (int i = 0; i < 12; ++i) {
      h.step();
      Operand other = variant ? chained(kept) : in_memory(random_below(rng, n));
      Tag result = alu_run(h, alu_command(h, kAluAdd, owner, 0, {chained(product), other}));
      h.step();
      product = cs.mul(i % 2 ? 0 : 2, chained(result), in_memory(random_below(rng, n)));
    }
    h.drain();
    std::vector<uint64_t> array_lasts;
    for (const auto& e : h.trace()) {
      if (e.kind == 3) array_lasts.push_back(e.cycle);
    }
    const auto& alu_lasts = h.alu_lasts();
    if (array_lasts.size() != 13 || alu_lasts.size() != 12) {
      h.error("chain of 13 products and 12 ALU commands gave %zu and %zu final rows", array_lasts.size(),
              alu_lasts.size());
      continue;
    }
    double la = 0.0, lm = 0.0;
    for (size_t i = 0; i < alu_lasts.size(); ++i) {
      la += static_cast<double>(alu_lasts[i].first - array_lasts[i]);
      lm += static_cast<double>(array_lasts[i + 1] - alu_lasts[i].first);
    }
    std::printf("MEASURE L_a s=4, MA_ADD after an array product, b %s: %.1f cycles (budget 7)\n",
                variant ? "chained from a stored product" : "from memory", la / 12.0);
    std::printf("MEASURE L_m s=4, product after an ALU result, b from memory: %.1f cycles (budget 40)\n",
                lm / 12.0);
  }
  h.expect_alu_rows(false);
  h.end_group();
}
#endif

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
  // An assertion of the design stops the run through the harness, which
  // names the cycle and the group
  Verilated::fatalOnError(false);
  const char* seed_arg = plusarg(argc, argv, "seed");
  const char* groups_arg = plusarg(argc, argv, "groups");
  const char* commands_arg = plusarg(argc, argv, "commands");
  const char* products_arg = plusarg(argc, argv, "products");
  const char* chains_arg = plusarg(argc, argv, "chains");
  uint64_t seed = seed_arg ? std::strtoull(seed_arg, nullptr, 0) : 1;
  int commands = commands_arg ? std::atoi(commands_arg) : 300;
  int products = products_arg ? std::atoi(products_arg) : 1;
  int chains = chains_arg ? std::atoi(chains_arg) : 1;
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
  static const std::set<std::string> known = {
      "reference", "sizes",       "all-ones",     "forward",       "random",     "constant-time",
      "measure",   "faults",      "wipe",         "load-beside",         "chain-sizes",   "chain-cross", "chain-beside",
      "chain-ladder", "chain-measure", "chain-fault", "chain-wipe", "chain-alu", "chain-random",
      "chain-lifetime", "column-random", "chain-late", "column-refused"};
#ifdef TB_MONT_ALU
  static const std::set<std::string> joined = {"alu-sources", "alu-size",    "alu-interleave", "alu-clear",
                                               "alu-handoff", "alu-measure", "alu-random"};
#else
  static const std::set<std::string> joined;
#endif
  for (const auto& name : wanted) {
    if (!known.count(name) && !joined.count(name)) {
      std::printf("FAIL groups: no group named %s\n", name.c_str());
      return 1;
    }
  }
  if ((wanted.count("faults") || wanted.count("wipe") || wanted.count("load-beside") ||
       wanted.count("chain-fault") ||
       wanted.count("chain-wipe") || wanted.count("chain-alu") || wanted.count("chain-lifetime") ||
       wanted.count("chain-late") ||
       wanted.count("alu-size") || wanted.count("alu-clear")) &&
      !faults_allowed) {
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
    if (wanted.count("chain-sizes")) group_chain_sizes(h, chains);
    if (wanted.count("chain-cross")) group_chain_cross(h);
    if (wanted.count("chain-beside")) group_chain_beside(h);
    if (wanted.count("chain-random")) group_chain_random(h, commands);
    if (wanted.count("column-random")) group_column_random(h, commands);
    if (wanted.count("column-refused")) group_column_refused(h, commands);
    if (wanted.count("chain-ladder")) group_chain_ladder(h);
    if (wanted.count("chain-measure")) group_chain_measure(h);
    if (wanted.count("faults")) group_faults(h);
    if (wanted.count("wipe")) group_wipe(h);
    if (wanted.count("load-beside")) group_load_beside(h);
    if (wanted.count("chain-fault")) group_chain_fault(h);
    if (wanted.count("chain-late")) group_chain_late(h);
    if (wanted.count("chain-wipe")) group_chain_wipe(h);
    if (wanted.count("chain-alu")) group_chain_alu(h);
    if (wanted.count("chain-lifetime")) group_chain_lifetime(h);
#ifdef TB_MONT_ALU
    if (wanted.count("alu-sources")) group_alu_sources(h);
    if (wanted.count("alu-size")) group_alu_size(h);
    if (wanted.count("alu-interleave")) group_alu_interleave(h);
    if (wanted.count("alu-clear")) group_alu_clear(h);
    if (wanted.count("alu-handoff")) group_alu_handoff(h);
    if (wanted.count("alu-measure")) group_alu_measure(h);
    if (wanted.count("alu-random")) group_alu_random(h, commands);
#endif
    std::printf("%d products checked in %llu cycles, %d mismatches\n", h.products(),
                static_cast<unsigned long long>(h.cycle()), h.errors());
    failed = h.errors();
  }
  BN_CTX_free(g_ctx);
  return failed ? 1 : 0;
}
