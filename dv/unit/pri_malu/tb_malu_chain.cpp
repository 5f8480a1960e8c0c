// =============================================================================
// tb_malu_chain.cpp : pri_malu on the chain against OpenSSL BIGNUM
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

#include "Vtb_malu_chain.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr int kBanks = 4;
constexpr int kMemWords = 2048;
constexpr int kAddrBits = 11;
constexpr int kReadLatency = 2;
constexpr int kMinWords = 3;
constexpr int kMaxWords = 64;
constexpr int kAluWords = 16;  // entry of the ALU store
constexpr int kSlots = 4;
constexpr int kAlu = 4;
constexpr int kSeqCount = 16;
constexpr int kSlotOwner = 0x4b;
constexpr int kOpmemParity = 0x42;
constexpr uint64_t kAcceptWatchdog = 4000;
constexpr uint64_t kDoneWatchdog = 4000;
constexpr uint64_t kFaultWindow = 4;
constexpr uint64_t kParityWindow = 300;  // a copy with bad parity faults within this
constexpr int kLatencyBudget = 7;  // L_a at s = 4, Primrose-PKA Architecture, section 11
constexpr int kMaxReports = 30;

// Operand memory: the two moduli, then places handed out to operands
constexpr int kModulusBase[2] = {0, 64};
constexpr int kFirstPlace = 128;

enum Op {
  kLoadMod = 0,
  kAdd = 1,
  kSub = 2,
  kAddSub = 3,
  kSubSub = 4,
  kCmp = 5,
  kHalve = 6,
  kSelect = 7,
  kZero = 8,
  kImm = 9,
  kCopy = 10,
};

enum Owner { kOwnMexp = 0, kOwnEcc = 1 };

using Words = std::vector<uint64_t>;

const char* op_name(int op) {
  static const char* const names[] = {"LOAD_MOD", "ADD",    "SUB",  "ADD_SUB", "SUB_SUB", "CMP",
                                      "HALVE",    "SELECT", "ZERO", "IMM",     "COPY"};
  return op >= 0 && op <= kCopy ? names[op] : "?";
}

int sources_of(int op) {
  switch (op) {
    case kAddSub:
    case kSubSub:
      return 3;
    case kAdd:
    case kSub:
    case kCmp:
    case kSelect:
      return 2;
    case kImm:
      return 0;
    default:
      return 1;
  }
}

bool writes_result(int op) { return op != kLoadMod && op != kCmp && op != kZero; }

int groups_of(int s) { return (s + kBanks - 1) / kBanks; }

// Groups the read stage issues for a command (section 11.2)
int read_groups(int op, int s) {
  int g = groups_of(s);
  switch (op) {
    case kAdd:
    case kSub:
    case kAddSub:
    case kSubSub:
      return g == 1 ? 1 : 2 * g - 1;
    case kHalve:
      return g + 1;
    default:
      return g;
  }
}

// =============================================================================
// Reference arithmetic
// =============================================================================

BN_CTX* g_ctx = nullptr;

struct BnFree {
  void operator()(BIGNUM* bn) const { BN_free(bn); }
};
using Bn = std::unique_ptr<BIGNUM, BnFree>;

Bn to_bn(const Words& words) {
  std::vector<unsigned char> bytes(words.size() * 8);
  for (size_t i = 0; i < words.size(); ++i) {
    for (int b = 0; b < 8; ++b) bytes[i * 8 + b] = static_cast<unsigned char>(words[i] >> (8 * b));
  }
  return Bn(BN_lebin2bn(bytes.data(), static_cast<int>(bytes.size()), nullptr));
}

Words from_bn(const BIGNUM* bn, int count) {
  std::vector<unsigned char> bytes(static_cast<size_t>(count) * 8);
  if (BN_bn2lebinpad(bn, bytes.data(), static_cast<int>(bytes.size())) < 0) {
    std::printf("FAIL testbench: value does not fit %d words\n", count);
    std::exit(1);
  }
  Words words(count, 0);
  for (int i = 0; i < count; ++i) {
    for (int b = 0; b < 8; ++b) words[i] |= static_cast<uint64_t>(bytes[i * 8 + b]) << (8 * b);
  }
  return words;
}

bool below(const Words& x, const Words& n) {
  Bn bx = to_bn(x), bn = to_bn(n);
  return BN_cmp(bx.get(), bn.get()) < 0;
}

std::string hex(const Words& x) {
  std::string out;
  char text[20];
  for (size_t i = x.size(); i-- > 0;) {
    std::snprintf(text, sizeof text, "%016llx%s", static_cast<unsigned long long>(x[i]), i ? "_" : "");
    out += text;
  }
  return out;
}

struct Flags {
  bool zero = false;
  bool odd = false;
  bool less = false;
  bool equal = false;
};

// The result of a command from its operand values
Words alu_ref(int op, const Words& a, const Words& b, const Words& c, const Words& n, bool select,
              int imm_index, uint64_t imm_value, Flags& flags) {
  int s = static_cast<int>(n.size());
  Bn ba = to_bn(a), bb = to_bn(b), bc = to_bn(c), bn = to_bn(n), r(BN_new());
  switch (op) {
    case kAdd:
      BN_mod_add(r.get(), ba.get(), bb.get(), bn.get(), g_ctx);
      break;
    case kSub:
      BN_mod_sub(r.get(), ba.get(), bb.get(), bn.get(), g_ctx);
      break;
    case kAddSub:
      BN_add(r.get(), ba.get(), bb.get());
      BN_sub(r.get(), r.get(), bc.get());
      BN_nnmod(r.get(), r.get(), bn.get(), g_ctx);
      break;
    case kSubSub:
      BN_sub(r.get(), ba.get(), bb.get());
      BN_sub(r.get(), r.get(), bc.get());
      BN_nnmod(r.get(), r.get(), bn.get(), g_ctx);
      break;
    case kHalve: {
      Bn two(BN_new()), inverse(BN_new());
      BN_set_word(two.get(), 2);
      BN_mod_inverse(inverse.get(), two.get(), bn.get(), g_ctx);
      BN_mod_mul(r.get(), ba.get(), inverse.get(), bn.get(), g_ctx);
      break;
    }
    case kSelect:
      BN_copy(r.get(), select ? bb.get() : ba.get());
      break;
    case kCopy:
      BN_copy(r.get(), ba.get());
      break;
    case kImm: {
      Words w(s, 0);
      w[imm_index] = imm_value;
      return w;
    }
    case kCmp:
      flags.less = BN_cmp(ba.get(), bb.get()) < 0;
      flags.equal = BN_cmp(ba.get(), bb.get()) == 0;
      return {};
    case kZero:
      flags.zero = BN_is_zero(ba.get());
      flags.odd = BN_is_odd(ba.get());
      return {};
    default:
      return {};
  }
  return from_bn(r.get(), s);
}

// Word-serial forms of the modular add and subtract, used only to cross-check
// the reference
Words words_add_mod(const Words& a, const Words& b, const Words& n, bool subtract) {
  size_t s = n.size();
  Words t(s + 1, 0);
  unsigned __int128 carry = 0;
  __int128 borrow = 0;
  if (!subtract) {
    for (size_t i = 0; i < s; ++i) {
      carry += static_cast<unsigned __int128>(a[i]) + b[i];
      t[i] = static_cast<uint64_t>(carry);
      carry >>= 64;
    }
    t[s] = static_cast<uint64_t>(carry);
  } else {
    for (size_t i = 0; i < s; ++i) {
      __int128 d = static_cast<__int128>(a[i]) - b[i] + borrow;
      t[i] = static_cast<uint64_t>(d);
      borrow = d < 0 ? -1 : 0;
    }
    t[s] = borrow ? ~0ull : 0;
  }
  // Add N once when negative, subtract it once when at or above N
  Words r(s);
  if (subtract && t[s]) {
    unsigned __int128 c = 0;
    for (size_t i = 0; i < s; ++i) {
      c += static_cast<unsigned __int128>(t[i]) + n[i];
      r[i] = static_cast<uint64_t>(c);
      c >>= 64;
    }
    return r;
  }
  Words d(s + 1);
  __int128 br = 0;
  for (size_t i = 0; i <= s; ++i) {
    __int128 x = static_cast<__int128>(t[i]) - (i < s ? n[i] : 0) + br;
    d[i] = static_cast<uint64_t>(x);
    br = x < 0 ? -1 : 0;
  }
  if (br) return Words(t.begin(), t.begin() + s);
  return Words(d.begin(), d.begin() + s);
}

// =============================================================================
// Operands
// =============================================================================

enum class Style { kRandom, kOnesWords, kAllOnes, kSmallTop };

Words make_modulus(std::mt19937_64& rng, int s, Style style) {
  Words n(s);
  for (auto& w : n) w = rng();
  if (style == Style::kOnesWords) {
    for (auto& w : n) {
      if (rng() % 3 == 0) w = ~0ull;
    }
  } else if (style == Style::kAllOnes) {
    std::fill(n.begin(), n.end(), ~0ull);
  } else if (style == Style::kSmallTop) {
    n[s - 1] = 1 + rng() % 7;
  }
  while (n[s - 1] == 0) n[s - 1] = rng();
  n[0] |= 1;
  return n;
}

Style random_style(std::mt19937_64& rng) {
  switch (rng() % 8) {
    case 0:
      return Style::kAllOnes;
    case 1:
    case 2:
      return Style::kOnesWords;
    case 3:
      return Style::kSmallTop;
    default:
      return Style::kRandom;
  }
}

Words random_below(std::mt19937_64& rng, const Words& n) {
  Words x(n.size());
  for (auto& w : x) w = rng();
  Bn bx = to_bn(x), bn = to_bn(n);
  BN_mod(bx.get(), bx.get(), bn.get(), g_ctx);
  return from_bn(bx.get(), static_cast<int>(n.size()));
}

// Zero, one and N-1 appear more often than chance would give
Words pick_operand(std::mt19937_64& rng, const Words& n) {
  Words x(n.size(), 0);
  switch (rng() % 10) {
    case 0:
      return x;
    case 1:
      x[0] = 1;
      return x;
    case 2:
    case 3:
      x = n;
      x[0] -= 1;
      return x;
    default:
      return random_below(rng, n);
  }
}

// =============================================================================
// Tags and commands
// =============================================================================

struct Tag {
  int owner = kOwnMexp;
  int producer = 0;
  int seq = 0;
  bool operator==(const Tag& other) const {
    return owner == other.owner && producer == other.producer && seq == other.seq;
  }
  bool operator!=(const Tag& other) const { return !(*this == other); }
};

int encode(const Tag& tag) { return (tag.owner & 1) << 7 | (tag.producer & 7) << 4 | (tag.seq & 0xf); }

Tag decode(int bits) { return {(bits >> 7) & 1, (bits >> 4) & 7, bits & 0xf}; }

std::string name(const Tag& tag) {
  char text[32];
  std::snprintf(text, sizeof text, "%d:%s.%d", tag.owner,
                tag.producer == kAlu ? "ALU" : std::to_string(tag.producer).c_str(), tag.seq);
  return text;
}

// Entry of the ALU store that holds a result (section 11.3)
int entry_of(const Tag& tag) { return (tag.owner & 1) << 1 | (tag.seq & 1); }

// A source read from memory, or chained from one of two candidate results
struct Source {
  bool chained = false;
  Tag candidate[2];
  int pick = 0;
  Words value;  // the operand, placed in memory when not chained
  int addr = 0;
};

Source in_memory(const Words& value) {
  Source s;
  s.value = value;
  return s;
}

Source chained(const Tag& tag) {
  Source s;
  s.chained = true;
  s.candidate[0] = s.candidate[1] = tag;
  return s;
}

Source chosen(const Tag& first, const Tag& second, int pick) {
  Source s;
  s.chained = true;
  s.candidate[0] = first;
  s.candidate[1] = second;
  s.pick = pick & 1;
  return s;
}

struct Command {
  int op = kAdd;
  int owner = kOwnEcc;
  int context = 0;
  int words = 4;
  int seq = 0;
  Source src[3];
  int dest = 0;
  bool select = false;
  int imm_index = 0;
  uint64_t imm_value = 0;
};

std::string describe(const Command& cmd) {
  char text[160];
  std::snprintf(text, sizeof text, "%s s=%d ctx %d owner %d seq %d", op_name(cmd.op), cmd.words,
                cmd.context, cmd.owner, cmd.seq);
  std::string out = text;
  for (int i = 0; i < sources_of(cmd.op); ++i) {
    const Source& src = cmd.src[i];
    if (src.chained) {
      std::snprintf(text, sizeof text, " %c=chain(%s|%s pick %d)", "abc"[i], name(src.candidate[0]).c_str(),
                    name(src.candidate[1]).c_str(), src.pick);
    } else {
      std::snprintf(text, sizeof text, " %c=%03x", "abc"[i], src.addr);
    }
    out += text;
  }
  if (writes_result(cmd.op)) {
    std::snprintf(text, sizeof text, " dest=%03x", cmd.dest);
    out += text;
  }
  return out;
}

// One accepted ALU command and what it must do
struct Pending {
  Command cmd;
  uint64_t id = 0;
  Tag tag;
  bool result = false;  // writes a result and stores it
  Words expected;
  Flags flags;
  Words modulus;
  bool drop = false;       // dropped with ST_SLOT_OWNER by its checks
  bool cleared = false;    // emptied by a CLEAR while it waits
  std::string what;
  uint64_t accepted = 0;
  bool selected = false;
  uint64_t select_cycle = 0;
  std::vector<char> written;
  std::vector<std::pair<int, int>> reads;  // memory sources, address and words
  std::vector<int> slots_read;             // array slots whose stores it copies
};

// =============================================================================
// Model of the array's side of the chain
// =============================================================================

// A slot's store and the product running on it. The rows of a product are
// selected one a cycle and the last at cycle `last`; row r can be read from
// the cycle after its select (Montgomery Array, section 5.2).
struct ArraySlot {
  bool stored = false;
  Tag stored_tag;
  Words stored_value;
  bool running = false;
  Tag running_tag;
  Words running_value;
  uint64_t first = 0;
  uint64_t last = 0;
  bool waiting = false;
  Tag waiting_tag;
  int bad_parity_word = -1;
};

// A row of the ALU store read through malu_read_i, checked in its cycle
struct StoreRead {
  uint64_t cycle;
  Tag tag;
  int row;
};

struct ReadTrace {
  uint64_t cycle;
  unsigned chained;            // ports with a row request
  std::array<int, 3> store{};  // slot or entry of each port
  std::array<int, 3> row{};
  std::vector<int> memory;     // addresses read from operand memory
};

// =============================================================================
// Harness
// =============================================================================

class Harness {
 public:
  explicit Harness(uint64_t seed) : rng_(seed), refusal_rng_(seed ^ 0x9e3779b97f4a7c15ull) {
    dut_ = std::make_unique<Vtb_malu_chain>();
    dut_->cmd_valid_i = 0;
    dut_->halt_i = 0;
    dut_->clear_i = 0;
    dut_->job_start_i = 0;
    dut_->gnt_i = 0;
    dut_->rsp_valid_i = 0;
    dut_->malu_read_valid_i = 0;
    mem_.assign(kMemWords, 0);
    golden_.assign(kMemWords, 0);
    dut_->rst_ni = 1;
    dut_->clk_i = 0;
    dut_->eval();
    dut_->rst_ni = 0;
    for (int i = 0; i < 5; ++i) step();
    dut_->rst_ni = 1;
    for (int i = 0; i < 3; ++i) step();
    // The modulus copies are swept after reset
    settle_idle();
  }

  ~Harness() { dut_->final(); }

  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  int checked() const { return checked_; }
  void set_refusal(double rate) { refusal_ = rate; }
  void set_log(bool on) { log_ = on; }
  bool log() const { return log_; }

  // A fault that drops no command, such as bad parity in a store copy
  void expect_fault(int status, const std::string& what) {
    faults_.push_back({cycle_ + kParityWindow, status, what, true, false});
  }
  const Words& modulus(int context) const { return modulus_[context]; }
  const std::vector<ReadTrace>& reads() const { return trace_; }
  void clear_trace() { trace_.clear(); lasts_.clear(); }
  const std::vector<std::pair<uint64_t, Tag>>& lasts() const { return lasts_; }
  void set_store_check(bool on) { store_check_ = on; }

  void begin_group(const std::string& group) {
    group_ = group;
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
  // Operand memory
  // ===========================================================================

  void put(int addr, const Words& w) {
    for (size_t i = 0; i < w.size(); ++i) {
      mem_[addr + i] = w[i];
      golden_[addr + i] = w[i];
    }
  }

  Words peek(int addr, int words) const { return Words(mem_.begin() + addr, mem_.begin() + addr + words); }

  // An aligned place of s words that no command in flight reads or writes
  int place(int s) {
    int span = groups_of(s) * kBanks;
    for (int tries = 0; tries < kMemWords / kBanks; ++tries) {
      int addr = cursor_;
      cursor_ += span;
      if (cursor_ + span > kMemWords) cursor_ = kFirstPlace;
      if (addr + span > kMemWords) continue;
      bool clash = false;
      for (const auto& p : pending_) {
        if (p.result && overlaps(addr, span, p.cmd.dest, p.cmd.words)) clash = true;
        for (auto [base, words] : p.reads) clash = clash || overlaps(addr, span, base, words);
      }
      if (!clash) return addr;
    }
    fatal("testbench: no free place of %d words", s);
  }

  // ===========================================================================
  // The array's side: stores, products and tags
  // ===========================================================================

  // A product on a slot whose last row is selected after the given cycles
  void array_run(int slot, const Tag& tag, const Words& value, int cycles) {
    // The issuers' rule 2: a slot's next result is selected only after
    // every command that copies the stored one has read it
    uint64_t start = cycle_;
    while (store_named(slot)) {
      step();
      if (cycle_ - start > kDoneWatchdog) fatal("testbench: slot %d stays named by a waiting command", slot);
    }
    ArraySlot& a = array_[slot];
    if (a.running) fatal("testbench: slot %d already runs a product", slot);
    int rows = groups_of(static_cast<int>(value.size()));
    if (cycles < rows) fatal("testbench: product on slot %d too short for its rows", slot);
    a.running = true;
    a.running_tag = tag;
    a.running_value = value;
    a.last = cycle_ + cycles;
    a.first = a.last - (rows - 1);
    a.waiting = false;
  }

  bool store_named(int slot) const {
    for (const auto& p : pending_) {
      if (p.selected || p.drop || p.cleared) continue;
      if (std::find(p.slots_read.begin(), p.slots_read.end(), slot) != p.slots_read.end()) return true;
    }
    return false;
  }

  // A result already in the store, as after an earlier product
  void array_store(int slot, const Tag& tag, const Words& value) {
    array_run(slot, tag, value, groups_of(static_cast<int>(value.size())));
    while (array_[slot].running) step();
    step();
  }

  // A tag shown as waiting on a slot, for the live-tag checks
  void array_wait(int slot, const Tag& tag) {
    array_[slot].waiting = true;
    array_[slot].waiting_tag = tag;
  }

  const ArraySlot& array(int slot) const { return array_[slot]; }
  bool array_running(int slot) const { return array_[slot].running; }
  void array_bad_parity(int slot, int word) { array_[slot].bad_parity_word = word; }

  // The array's own CLEAR empties its stores and drops its products
  void array_clear() {
    for (auto& a : array_) {
      int bad = a.bad_parity_word;
      a = ArraySlot{};
      a.bad_parity_word = bad;
    }
  }

  // ===========================================================================
  // Commands
  // ===========================================================================

  // The owner's next ALU sequence number: one counter per owner, advanced
  // by one with every ALU command (section 11.1)
  int peek_seq(int owner) const { return alu_seq_[owner & 1]; }
  int next_seq(int owner) {
    int seq = alu_seq_[owner & 1];
    alu_seq_[owner & 1] = (seq + 1) % kSeqCount;
    return seq;
  }

  // Every job starts its counters at zero, after the CLEAR that ended the
  // job before
  void reset_seq() { alu_seq_ = {0, 0}; }

  Command load_command(int context, const Words& n) {
    Command cmd;
    cmd.op = kLoadMod;
    cmd.owner = kOwnMexp;
    cmd.context = context;
    cmd.words = static_cast<int>(n.size());
    int addr = kModulusBase[context];
    put(addr, n);
    cmd.src[0] = in_memory(n);
    cmd.src[0].addr = addr;
    return cmd;
  }

  void load(int context, const Words& n) {
    Command cmd = load_command(context, n);
    cmd.seq = next_seq(cmd.owner);
    issue(cmd);
    drain();
  }

  // A command of given sources; memory sources get a place of their own
  Command make(int op, int owner, int context, const std::vector<Source>& sources) {
    Command cmd;
    cmd.op = op;
    cmd.owner = owner;
    cmd.context = context;
    cmd.words = static_cast<int>(modulus_[context].size());
    for (size_t i = 0; i < sources.size(); ++i) {
      cmd.src[i] = sources[i];
      if (!sources[i].chained) {
        if (static_cast<int>(sources[i].value.size()) != cmd.words) fatal("testbench: source of another s");
        cmd.src[i].addr = place(cmd.words);
        put(cmd.src[i].addr, sources[i].value);
      }
    }
    if (writes_result(op)) {
      cmd.dest = place(cmd.words);
    }
    cmd.seq = next_seq(owner);
    return cmd;
  }

  Tag tag_of(const Command& cmd) const { return {cmd.owner, kAlu, cmd.seq}; }

  // Offer a command and clock until it is accepted; returns the accepting
  // cycle
  uint64_t issue(const Command& cmd, bool expect_drop = false) {
    Pending p = prepare(cmd);
    if (p.drop != expect_drop) {
      fatal("testbench: %s meant to %s but predicted to %s (%s)", describe(cmd).c_str(),
            expect_drop ? "drop" : "run", p.drop ? "drop" : "run", p.what.c_str());
    }
    drive(cmd);
    dut_->cmd_valid_i = 1;
    uint64_t start = cycle_;
    offered_ = &p;
    accepted_ = false;
    while (!accepted_) {
      step();
      if (cycle_ - start > kAcceptWatchdog) fatal("%s not accepted", describe(cmd).c_str());
    }
    offered_ = nullptr;
    dut_->cmd_valid_i = 0;
    return accept_cycle_;
  }

  // Clock until every command is done and the unit is idle
  void drain() {
    uint64_t start = cycle_;
    while (!pending_.empty() || !faults_.empty() || !store_reads_.empty()) {
      step();
      if (cycle_ - start > kDoneWatchdog) {
        if (!pending_.empty()) {
          fatal("watchdog: %s accepted at cycle %llu not done", pending_.front().what.c_str(),
                static_cast<unsigned long long>(pending_.front().accepted));
        }
        fatal("drain did not finish");
      }
    }
    settle_idle();
  }

  void settle_idle() {
    uint64_t start = cycle_;
    while (!dut_->idle_o) {
      step();
      if (cycle_ - start > 200) {
        error("idle_o low with nothing in flight");
        return;
      }
    }
  }

  void step() { advance(); }
  void step(int cycles) {
    for (int i = 0; i < cycles; ++i) advance();
  }

  // A CLEAR seen by the ALU, as pri_mont's clear output gives it
  void clear() {
    dut_->clear_i = 1;
    clear_now_ = true;
    step();
    dut_->clear_i = 0;
    clear_now_ = false;
  }

  // The start of a job empties both entries as a CLEAR does, with no ALU
  // command held
  void job_start() {
    dut_->job_start_i = 1;
    clear_now_ = true;
    step();
    dut_->job_start_i = 0;
    clear_now_ = false;
  }

  // A row of the ALU store read by the array side in a given cycle
  void read_store(uint64_t cycle, const Tag& tag, int row) { store_reads_.push_back({cycle, tag, row}); }

  bool entry_valid(int entry) const { return entries_[entry].valid; }

  // Read row 0 of a stored result in every cycle until its entry takes the
  // next result
  void watch(const Tag& tag) {
    watch_ = {true, tag, {}};
    watch_reads_ = 0;
  }
  bool watching() const { return watch_.valid; }
  int watch_reads() const { return watch_reads_; }
  uint64_t watch_last_read() const { return watch_read_.cycle; }

  // The value a tag names, in flight or stored, on either unit
  bool value_of(const Tag& tag, Words& out) const {
    if (tag.producer == kAlu) {
      for (auto it = pending_.rbegin(); it != pending_.rend(); ++it) {
        if (it->result && !it->drop && !it->cleared && it->tag == tag) {
          out = it->expected;
          return true;
        }
      }
      const EntryModel& e = entries_[entry_of(tag)];
      if (e.valid && e.tag == tag) {
        out = e.value;
        return true;
      }
      return false;
    }
    if (tag.producer < 0 || tag.producer >= kSlots) return false;
    const ArraySlot& a = array_[tag.producer];
    if (a.running && a.running_tag == tag) {
      out = a.running_value;
      return true;
    }
    if (a.stored && a.stored_tag == tag) {
      out = a.stored_value;
      return true;
    }
    return false;
  }

  // A candidate that names exactly one live result
  bool names_one(const Tag& tag, int owner, int s) const { return classify(tag, owner, s).empty(); }

  bool alu_pending() const { return !pending_.empty(); }
  size_t pending_count() const { return pending_.size(); }

 private:
  struct EntryModel {
    bool valid = false;
    Tag tag;
    Words value;
    uint64_t since = 0;
  };

  struct ExpectedFault {
    uint64_t deadline;
    int status;
    std::string what;
    bool repeats = false;  // may pulse again, as every copy of a bad word does
    bool seen = false;
  };

  static bool overlaps(int a, int size_a, int b, int size_b) { return a < b + size_b && b < a + size_a; }

  // ===========================================================================
  // Expected effect of a command, from the specification
  // ===========================================================================

  // Held, coming or nothing, by the rules of section 10.2
  std::string classify(const Tag& tag, int owner, int s) const {
    if (tag.owner != owner) return "candidate of another owner";
    if (tag.producer > kAlu) return "producer code above CP_ALU";
    int live = 0;
    if (tag.producer == kAlu) {
      if (s > kAluWords) return "ALU candidate above 16 words";
      for (const auto& e : entries_) live += e.valid && e.tag == tag;
      for (const auto& p : pending_) live += p.result && !p.drop && !p.cleared && !p.selected && p.tag == tag;
    } else {
      const ArraySlot& a = array_[tag.producer];
      live += a.stored && a.stored_tag == tag;
      live += a.running && a.running_tag == tag;
      live += a.waiting && a.waiting_tag == tag;
      Words value;
      if (live == 1 && value_of(tag, value) && static_cast<int>(value.size()) != s) {
        return "array result of another s";
      }
    }
    if (live > 1) return "names more than one live result";
    if (live == 0) return "names no result";
    return "";
  }

  Pending prepare(const Command& cmd) {
    Pending p;
    p.cmd = cmd;
    p.tag = tag_of(cmd);
    p.result = writes_result(cmd.op);
    p.what = describe(cmd);
    int s = cmd.words;
    Words value[3];
    for (int i = 0; i < sources_of(cmd.op); ++i) {
      const Source& src = cmd.src[i];
      if (!src.chained) {
        value[i] = src.value;
        p.reads.push_back({src.addr, s});
        continue;
      }
      for (int c = 0; c < 2; ++c) {
        std::string why = classify(src.candidate[c], cmd.owner, s);
        if (!why.empty() && !p.drop) {
          p.drop = true;
          p.what += std::string(" (source ") + "abc"[i] + " candidate " + std::to_string(c) + ": " + why + ")";
        }
      }
      if (p.drop) continue;
      if (!value_of(src.candidate[src.pick], value[i])) fatal("testbench: picked candidate not found");
      for (int c = 0; c < 2; ++c) {
        if (src.candidate[c].producer < kSlots) p.slots_read.push_back(src.candidate[c].producer);
      }
    }
    if (p.drop) {
      p.result = false;
      return p;
    }
    if (cmd.op == kLoadMod) {
      p.modulus = value[0];
      return p;
    }
    const Words& n = modulus_[cmd.context];
    if (static_cast<int>(n.size()) != s) fatal("testbench: command s differs from its context's modulus");
    for (int i = 0; i < sources_of(cmd.op); ++i) {
      if ((cmd.op != kCmp && cmd.op != kZero && cmd.op != kCopy) && !below(value[i], n)) {
        fatal("testbench: operand %c of %s not below N", "abc"[i], p.what.c_str());
      }
    }
    p.modulus = n;
    Words zero(s, 0);
    p.expected = alu_ref(cmd.op, value[0], sources_of(cmd.op) > 1 ? value[1] : zero,
                         sources_of(cmd.op) > 2 ? value[2] : zero, n, cmd.select, cmd.imm_index, cmd.imm_value,
                         p.flags);
    if (p.result) p.written.assign(s, 0);
    return p;
  }

  // ===========================================================================
  // One clock
  // ===========================================================================

  void advance() {
    dut_->clk_i = 0;

    // Read data due in this cycle, noise on the banks without
    unsigned rvalid = 0;
    for (int b = 0; b < kBanks; ++b) {
      uint64_t value = pipe_valid_[0][b] ? pipe_data_[0][b] : noise_();
      if (pipe_valid_[0][b]) rvalid |= 1u << b;
      set_wide(dut_->rsp_rdata_i.data(), b, value);
    }
    dut_->rsp_valid_i = rvalid;
    dut_->gnt_i = 0;
    drive_array();
    drive_store_read();
    dut_->eval();
    serve_array_rows();
    dut_->eval();

    // Grants in the request cycle
    unsigned req_valid = dut_->req_valid_o, req_write = dut_->req_write_o;
    unsigned gnt = 0;
    for (int b = 0; b < kBanks; ++b) {
      if (!((req_valid >> b) & 1) || !dut_->rst_ni) continue;
      if (refusal_ > 0.0 && std::uniform_real_distribution<double>(0.0, 1.0)(refusal_rng_) < refusal_) continue;
      gnt |= 1u << b;
    }
    dut_->gnt_i = gnt;
    dut_->eval();

    ReadTrace trace;
    trace.cycle = cycle_;
    trace.chained = dut_->alu_read_valid_o & 7;
    for (int j = 0; j < 3; ++j) {
      trace.store[j] = static_cast<int>((dut_->alu_read_store_o >> (2 * j)) & 3);
      trace.row[j] = static_cast<int>((dut_->alu_read_row_o >> (4 * j)) & 0xf);
    }
    bool new_valid[kBanks] = {};
    uint64_t new_data[kBanks] = {};
    for (int b = 0; b < kBanks; ++b) {
      if (!((req_valid >> b) & 1)) continue;
      int addr = static_cast<int>(wide_field(dut_->req_addr_o, b));
      if ((addr & (kBanks - 1)) != b) error("bank %d requested address %03x", b, addr);
      if (!((gnt >> b) & 1)) continue;
      if ((req_write >> b) & 1) {
        uint64_t value = get_wide(dut_->req_wdata_o.data(), b);
        check_write(addr, value, (dut_->req_wparity_o >> b) & 1);
        mem_[addr] = value;
      } else {
        if (dut_->rst_ni && !readable(addr)) error("read of %03x outside every source of a command in flight", addr);
        trace.memory.push_back(addr);
        new_valid[b] = true;
        new_data[b] = mem_[addr];
      }
    }
    if (trace.chained || !trace.memory.empty()) trace_.push_back(trace);
    for (int b = 0; b < kBanks; ++b) {
      for (int stage = 0; stage < kReadLatency - 1; ++stage) {
        pipe_valid_[stage][b] = pipe_valid_[stage + 1][b];
        pipe_data_[stage][b] = pipe_data_[stage + 1][b];
      }
      pipe_valid_[kReadLatency - 1][b] = new_valid[b];
      pipe_data_[kReadLatency - 1][b] = new_data[b];
    }

    if (dut_->rst_ni) observe();

    dut_->clk_i = 1;
    dut_->eval();
    if (Verilated::gotError()) fatal("assertion failed in the design");
    end_of_cycle();
    ++cycle_;
  }

  static uint64_t get_wide(const uint32_t* data, int index) {
    return static_cast<uint64_t>(data[2 * index]) | static_cast<uint64_t>(data[2 * index + 1]) << 32;
  }
  static void set_wide(uint32_t* data, int index, uint64_t value) {
    data[2 * index] = static_cast<uint32_t>(value);
    data[2 * index + 1] = static_cast<uint32_t>(value >> 32);
  }
  static uint64_t wide_field(uint64_t bits, int index) { return (bits >> (kAddrBits * index)) & (kMemWords - 1); }

  // Status of the array, from registers but for the last bits
  void drive_array() {
    unsigned last = 0, stored = 0, running = 0, waiting = 0;
    uint32_t stored_tag = 0, running_tag = 0, waiting_tag = 0;
    for (int k = 0; k < kSlots; ++k) {
      const ArraySlot& a = array_[k];
      if (a.running && cycle_ == a.last) last |= 1u << k;
      // The first row of a new result clears the slot's valid bit
      if (a.stored && !(a.running && cycle_ > a.first)) {
        stored |= 1u << k;
        stored_tag |= static_cast<uint32_t>(encode(a.stored_tag)) << (8 * k);
      }
      if (a.running) {
        running |= 1u << k;
        running_tag |= static_cast<uint32_t>(encode(a.running_tag)) << (8 * k);
      }
      if (a.waiting) {
        waiting |= 1u << k;
        waiting_tag |= static_cast<uint32_t>(encode(a.waiting_tag)) << (8 * k);
      }
    }
    dut_->mont_last_i = last;
    dut_->mont_stored_valid_i = stored;
    dut_->mont_stored_tag_i = stored_tag;
    dut_->mont_running_valid_i = running;
    dut_->mont_running_tag_i = running_tag;
    dut_->mont_waiting_valid_i = waiting;
    dut_->mont_waiting_tag_i = waiting_tag;
  }

  // Row requests into the array's stores, answered in the cycle of the
  // request from the store's flops. A row selected in this cycle is not yet
  // there.
  void serve_array_rows() {
    unsigned valid = dut_->alu_read_valid_o & 7;
    unsigned parity = 0;
    for (int j = 0; j < 3; ++j) {
      if (!((valid >> j) & 1)) {
        for (int b = 0; b < kBanks; ++b) set_wide(dut_->alu_row_data_i.data(), j * kBanks + b, noise_());
        continue;
      }
      int slot = static_cast<int>((dut_->alu_read_store_o >> (2 * j)) & 3);
      int row = static_cast<int>((dut_->alu_read_row_o >> (4 * j)) & 0xf);
      const ArraySlot& a = array_[slot];
      const Words* value = nullptr;
      bool bad = false;
      if (a.running && cycle_ > a.first + row) {
        value = &a.running_value;
      } else if (a.running && cycle_ >= a.first) {
        bad = true;
        error("alu_read_o[%d] asks row %d of slot %d, whose new result %s selects that row in cycle %llu", j, row,
              slot, name(a.running_tag).c_str(), static_cast<unsigned long long>(a.first + row));
      } else if (a.stored) {
        value = &a.stored_value;
      } else {
        bad = true;
        error("alu_read_o[%d] asks row %d of slot %d, which holds no result", j, row, slot);
      }
      for (int b = 0; b < kBanks; ++b) {
        int index = kBanks * row + b;
        uint64_t word = noise_();
        if (!bad && index < static_cast<int>(value->size())) word = (*value)[index];
        unsigned p = static_cast<unsigned>(__builtin_parityll(word));
        if (!bad && a.bad_parity_word == index) p ^= 1;
        parity |= p << (j * kBanks + b);
        set_wide(dut_->alu_row_data_i.data(), j * kBanks + b, word);
      }
    }
    dut_->alu_row_parity_i = parity;
  }

  void drive_store_read() {
    dut_->malu_read_valid_i = 0;
    store_read_now_ = nullptr;
    // A watched result is read in every cycle its entry holds it, the cycle
    // in which the next result's first row is selected included
    if (watch_.valid) {
      const EntryModel& e = entries_[entry_of(watch_.tag)];
      if (e.valid && e.tag == watch_.tag) {
        watch_read_ = {cycle_, watch_.tag, 0};
        dut_->malu_read_valid_i = 1;
        dut_->malu_read_store_i = entry_of(watch_.tag);
        dut_->malu_read_row_i = 0;
        store_read_now_ = &watch_read_;
        ++watch_reads_;
        return;
      }
      if (e.valid && e.tag != watch_.tag) watch_.valid = false;
    }
    for (auto& read : store_reads_) {
      if (read.cycle != cycle_) continue;
      dut_->malu_read_valid_i = 1;
      dut_->malu_read_store_i = entry_of(read.tag);
      dut_->malu_read_row_i = read.row;
      store_read_now_ = &read;
      break;
    }
  }

  // ===========================================================================
  // Checks of one cycle
  // ===========================================================================

  void observe() {
    if (!dut_->state_ok_o) error("state copy mismatch");

    // Acceptance
    accepted_ = dut_->cmd_valid_i && dut_->cmd_ready_o;
    if (accepted_) {
      if (offered_ == nullptr) fatal("testbench: acceptance without an offer");
      accept_cycle_ = cycle_;
      Pending p = *offered_;
      p.accepted = cycle_;
      p.id = next_id_++;
      if (log_) std::printf("cycle %llu accept %s\n", static_cast<unsigned long long>(cycle_), p.what.c_str());
      if (p.drop) {
        faults_.push_back({cycle_ + kFaultWindow, kSlotOwner, p.what});
        recent_.push_back({cycle_ + kFaultWindow, p.tag});
      } else {
        if (p.cmd.op == kLoadMod) modulus_[p.cmd.context] = p.modulus;
        pending_.push_back(p);
      }
    }

    // Store rows read by the array side
    if (store_read_now_ != nullptr) {
      const StoreRead& read = *store_read_now_;
      const EntryModel& e = entries_[entry_of(read.tag)];
      if (!e.valid || e.tag != read.tag) {
        error("testbench: store read of %s, which entry %d does not hold", name(read.tag).c_str(), entry_of(read.tag));
      } else {
        for (int b = 0; b < kBanks; ++b) {
          int index = kBanks * read.row + b;
          // Words beyond s are stored as zero
          uint64_t want = index < static_cast<int>(e.value.size()) ? e.value[index] : 0;
          uint64_t word = get_wide(dut_->malu_row_data_o.data(), b);
          unsigned parity = (dut_->malu_row_parity_o >> b) & 1;
          if (word != want || parity != static_cast<unsigned>(__builtin_parityll(word))) {
            error("malu_row_o, entry %d row %d word %d of %s: %016llx parity %u, expected %016llx",
                  entry_of(read.tag), read.row, index, name(read.tag).c_str(),
                  static_cast<unsigned long long>(word), parity, static_cast<unsigned long long>(want));
          }
        }
        ++checked_;
      }
    }

    // Last select of a result, in order
    if (dut_->last_o) {
      Tag tag = decode(dut_->last_tag_o);
      Pending* next = nullptr;
      for (auto& p : pending_) {
        if (p.result && !p.selected && !p.cleared) {
          next = &p;
          break;
        }
      }
      if (next == nullptr) {
        error("chain last with tag %s and no result expected", name(tag).c_str());
      } else if (next->tag != tag) {
        error("chain last with tag %s, expected %s of %s", name(tag).c_str(), name(next->tag).c_str(),
              next->what.c_str());
      } else {
        next->selected = true;
        next->select_cycle = cycle_;
        lasts_.push_back({cycle_, tag});
        if (static_cast<int>(next->expected.size()) <= kAluWords) {
          stored_next_ = {true, tag, next->expected};
          stored_next_entry_ = entry_of(tag);
          // The final row in time first, in the cycle after the last select
          if (store_check_) {
            int g = groups_of(static_cast<int>(next->expected.size()));
            int final_row = g >= 2 ? g - 2 : 0;
            std::vector<int> order = {final_row};
            for (int r = 0; r < g; ++r) {
              if (r != final_row) order.push_back(r);
            }
            uint64_t at = cycle_ + 1;
            for (int r : order) {
              while (store_port_busy(at)) ++at;
              store_reads_.push_back({at++, tag, r});
            }
          }
        }
      }
    }

    // Stored tags: only the result of the entry's owner and sequence parity,
    // never before the cycle after its last select, and then at once
    for (int e = 0; e < 4; ++e) {
      bool valid = (dut_->stored_valid_o >> e) & 1;
      Tag tag = decode(static_cast<int>((dut_->stored_tag_o >> (8 * e)) & 0xff));
      if (!valid) {
        if (entries_[e].valid && entries_[e].since + 1 == cycle_) {
          error("chain stored[%d] not valid in the cycle after the last select of %s", e,
                name(entries_[e].tag).c_str());
        }
        continue;
      }
      if (tag.producer != kAlu || entry_of(tag) != e) {
        error("chain stored[%d] shows %s, which belongs to entry %d", e, name(tag).c_str(), entry_of(tag));
      } else if (!entries_[e].valid || entries_[e].tag != tag) {
        error("chain stored[%d] shows %s before the cycle after its last select", e, name(tag).c_str());
      }
    }

    // A dropped or cleared command may show for a few cycles
    recent_.erase(std::remove_if(recent_.begin(), recent_.end(),
                                 [this](const std::pair<uint64_t, Tag>& r) { return r.first < cycle_; }),
                  recent_.end());

    // Memory sources are pending only while a command has not finished
    if (dut_->read_pending_o) {
      bool open = !recent_.empty();
      for (const auto& p : pending_) open = open || !p.selected;
      if (!open && !reported_pending_) {
        error("read_pending_o high with every command past its reads");
        reported_pending_ = true;
      }
    }

    // Running and waiting tags name accepted commands that have not selected
    if (dut_->running_valid_o) check_live(decode(dut_->running_tag_o), "running");
    if (dut_->waiting_valid_o) check_live(decode(dut_->waiting_tag_o), "waiting");

    // Faults
    if (dut_->fault_valid_o) {
      if (faults_.empty()) {
        error("fault_o status %02x with no command to drop", dut_->fault_status_o);
      } else {
        ExpectedFault& f = faults_.front();
        if (dut_->fault_status_o != f.status) {
          error("fault_o status %02x, expected %02x for %s", dut_->fault_status_o, f.status, f.what.c_str());
        }
        f.seen = true;
        if (!f.repeats) faults_.pop_front();
      }
    }
    while (!faults_.empty() && cycle_ > faults_.front().deadline) {
      if (!faults_.front().seen) error("no fault_o for %s", faults_.front().what.c_str());
      faults_.pop_front();
    }

    // Done pulses, in order
    if (dut_->done_valid_o) retire();

    if (!pending_.empty() && cycle_ - pending_.front().accepted > kDoneWatchdog) {
      fatal("watchdog: %s accepted at cycle %llu not done within %llu cycles", pending_.front().what.c_str(),
            static_cast<unsigned long long>(pending_.front().accepted),
            static_cast<unsigned long long>(kDoneWatchdog));
    }

    // A CLEAR empties the waiting command and both entries without a fault.
    // The groups that clear leave no command running beside the waiting one.
    if (clear_now_) {
      for (auto& p : pending_) {
        p.cleared = !p.selected;
        if (p.cleared) recent_.push_back({cycle_ + kFaultWindow, p.tag});
      }
      pending_.erase(std::remove_if(pending_.begin(), pending_.end(), [](const Pending& p) { return p.cleared; }),
                     pending_.end());
      for (auto& e : entries_) e = EntryModel{};
      stored_next_.valid = false;
      store_reads_.clear();
    }
  }

  bool store_port_busy(uint64_t at) const {
    for (const auto& read : store_reads_) {
      if (read.cycle == at) return true;
    }
    return false;
  }

  void check_live(const Tag& tag, const char* what) {
    for (const auto& p : pending_) {
      if (p.tag == tag && !p.selected) return;
    }
    for (const auto& r : recent_) {
      if (r.second == tag) return;
    }
    // A one-row result may still show as running in the cycle after its select
    for (const auto& p : pending_) {
      if (p.tag == tag && p.select_cycle + 1 >= cycle_) return;
    }
    if (!reported_live_) error("chain %s shows %s, which no command waiting or running carries", what, name(tag).c_str());
    reported_live_ = true;
  }

  void retire() {
    if (pending_.empty()) {
      error("done_o with no command in flight");
      return;
    }
    Pending p = pending_.front();
    pending_.pop_front();
    ++checked_;
    if (log_) std::printf("cycle %llu done %s\n", static_cast<unsigned long long>(cycle_), p.what.c_str());
    if (static_cast<int>(dut_->done_owner_o) != p.cmd.owner) {
      error("%s: done_owner_o is %d", p.what.c_str(), dut_->done_owner_o);
    }
    if (p.cmd.op == kCmp || p.cmd.op == kZero) {
      bool zero = dut_->done_zero_o, odd = dut_->done_odd_o, less = dut_->done_less_o, equal = dut_->done_equal_o;
      bool want_zero = p.cmd.op == kZero && p.flags.zero, want_odd = p.cmd.op == kZero && p.flags.odd;
      bool want_less = p.cmd.op == kCmp && p.flags.less, want_equal = p.cmd.op == kCmp && p.flags.equal;
      if ((p.cmd.op == kZero && (zero != want_zero || odd != want_odd)) ||
          (p.cmd.op == kCmp && (less != want_less || equal != want_equal))) {
        error("%s flags zero %d odd %d less %d equal %d, expected %d %d %d %d", p.what.c_str(), zero, odd, less,
              equal, want_zero, want_odd, want_less, want_equal);
      }
    }
    // A command whose result is not stored empties the entry of its seq by
    // its final row (section 11.3)
    if (!p.result || p.cmd.words > kAluWords) entries_[entry_of(p.tag)] = EntryModel{};
    if (!p.result) return;
    if (!p.selected && static_cast<int>(p.expected.size()) <= kAluWords) {
      error("%s: done_o with no chain last before it", p.what.c_str());
    }
    int s = p.cmd.words;
    int missing = static_cast<int>(std::count(p.written.begin(), p.written.end(), 0));
    Words got = peek(p.cmd.dest, s);
    if (missing) error("%s: done_o with %d result words not written", p.what.c_str(), missing);
    if (got != p.expected || !below(got, p.modulus)) {
      error("%s accepted at cycle %llu\n  N   %s\n  exp %s\n  got %s", p.what.c_str(),
            static_cast<unsigned long long>(p.accepted), hex(p.modulus).c_str(), hex(p.expected).c_str(),
            hex(got).c_str());
    }
    for (int i = 0; i < s; ++i) golden_[p.cmd.dest + i] = p.expected[i];
  }

  void check_write(int addr, uint64_t value, unsigned parity) {
    if (parity != static_cast<unsigned>(__builtin_parityll(value))) {
      error("write of %016llx to %03x carries parity %u", static_cast<unsigned long long>(value), addr, parity);
    }
    for (auto& p : pending_) {
      if (!p.result) continue;
      int index = addr - p.cmd.dest;
      if (index < 0 || index >= p.cmd.words) continue;
      if (value != p.expected[index]) {
        error("%s wrote word %d at %03x: %016llx, expected %016llx", p.what.c_str(), index, addr,
              static_cast<unsigned long long>(value), static_cast<unsigned long long>(p.expected[index]));
      }
      p.written[index] = 1;
      golden_[addr] = p.expected[index];
      return;
    }
    error("write of %016llx to %03x outside every destination in flight", static_cast<unsigned long long>(value),
          addr);
  }

  // Reads fall on memory sources of commands in flight, rounded up to whole
  // groups
  bool readable(int addr) const {
    // A command from memory alone starts in its acceptance cycle
    if (offered_ != nullptr && dut_->cmd_valid_i && dut_->cmd_ready_o) {
      for (auto [base, words] : offered_->reads) {
        if (addr >= base && addr < base + groups_of(words) * kBanks) return true;
      }
    }
    for (const auto& p : pending_) {
      for (auto [base, words] : p.reads) {
        if (addr >= base && addr < base + groups_of(words) * kBanks) return true;
      }
    }
    return false;
  }

  void compare_memory() {
    int reported = 0;
    for (int a = 0; a < kMemWords; ++a) {
      if (mem_[a] == golden_[a]) continue;
      if (reported++ < 4) {
        error("operand memory word %03x changed: %016llx, expected %016llx", a,
              static_cast<unsigned long long>(mem_[a]), static_cast<unsigned long long>(golden_[a]));
      }
      golden_[a] = mem_[a];
    }
  }

  void end_of_cycle() {
    for (auto& a : array_) {
      if (a.running && cycle_ == a.last) {
        a.stored = true;
        a.stored_tag = a.running_tag;
        a.stored_value = a.running_value;
        a.running = false;
      }
    }
    if (stored_next_.valid) {
      entries_[stored_next_entry_] = {true, stored_next_.tag, stored_next_.value, cycle_};
      stored_next_.valid = false;
    }
    store_reads_.erase(std::remove_if(store_reads_.begin(), store_reads_.end(),
                                      [this](const StoreRead& r) { return r.cycle <= cycle_; }),
                       store_reads_.end());
  }

  void drive(const Command& cmd) {
    dut_->cmd_op_i = cmd.op;
    dut_->cmd_owner_i = cmd.owner;
    dut_->cmd_context_i = cmd.context;
    dut_->cmd_words_i = cmd.words & 0x7f;
    dut_->cmd_seq_i = cmd.seq & 0xf;
    unsigned chain = 0, pick = 0;
    uint64_t candidates = 0, src = 0;
    for (int i = 0; i < 3; ++i) {
      const Source& s = cmd.src[i];
      chain |= (s.chained ? 1u : 0u) << i;
      pick |= static_cast<unsigned>(s.pick & 1) << i;
      for (int c = 0; c < 2; ++c) candidates |= static_cast<uint64_t>(encode(s.candidate[c])) << (16 * i + 8 * c);
      src |= static_cast<uint64_t>(s.chained ? 0 : s.addr & (kMemWords - 1)) << (kAddrBits * i);
    }
    dut_->cmd_chain_i = chain;
    dut_->cmd_pick_i = pick;
    dut_->cmd_candidate_i = candidates;
    dut_->cmd_src_i = src;
    dut_->cmd_dest_i = cmd.dest & (kMemWords - 1);
    dut_->cmd_select_i = cmd.select;
    dut_->cmd_imm_index_i = cmd.imm_index & 0x3f;
    dut_->cmd_imm_value_i = cmd.imm_value;
  }

  struct Stored {
    bool valid = false;
    Tag tag;
    Words value;
  };

  std::unique_ptr<Vtb_malu_chain> dut_;
  std::mt19937_64 rng_;
  std::mt19937_64 refusal_rng_;
  std::mt19937_64 noise_{0x5eed};
  double refusal_ = 0.0;
  Words mem_;
  Words golden_;
  bool pipe_valid_[kReadLatency][kBanks] = {};
  uint64_t pipe_data_[kReadLatency][kBanks] = {};
  std::array<ArraySlot, kSlots> array_;
  std::array<EntryModel, 4> entries_;
  Stored stored_next_;
  int stored_next_entry_ = 0;
  std::deque<Pending> pending_;
  std::deque<ExpectedFault> faults_;
  std::vector<StoreRead> store_reads_;
  const StoreRead* store_read_now_ = nullptr;
  Stored watch_;
  StoreRead watch_read_{};
  int watch_reads_ = 0;
  std::vector<ReadTrace> trace_;
  std::vector<std::pair<uint64_t, Tag>> lasts_;
  std::array<Words, 2> modulus_;
  std::array<int, 2> alu_seq_{};
  int cursor_ = kFirstPlace;
  const Pending* offered_ = nullptr;
  bool accepted_ = false;
  uint64_t accept_cycle_ = 0;
  uint64_t next_id_ = 1;
  bool clear_now_ = false;
  bool store_check_ = true;
  bool reported_live_ = false;
  bool reported_pending_ = false;
  std::vector<std::pair<uint64_t, Tag>> recent_;
  bool log_ = false;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  int group_errors_ = 0;
  int reports_ = 0;
  int checked_ = 0;
  std::string group_ = "reset";
};

// =============================================================================
// Stimulus
// =============================================================================

// Array results of one owner, numbered by the owner's array counter, which
// is kept apart from its ALU counter (section 11.1)
class ArrayTags {
 public:
  explicit ArrayTags(int owner) : owner_(owner) {}
  Tag next(int slot) {
    seq_ = (seq_ + 1) % kSeqCount;
    return {owner_, slot, seq_};
  }
  void set(int seq) { seq_ = seq; }

 private:
  int owner_;
  int seq_ = kSeqCount - 1;
};

Words random_value(Harness& h, int context) { return random_below(h.rng(), h.modulus(context)); }

// Results on every array slot, stored
void fill_slots(Harness& h, ArrayTags& tags, int context, std::array<Tag, kSlots>& held) {
  for (int k = 0; k < kSlots; ++k) {
    held[k] = tags.next(k);
    h.array_store(k, held[k], random_value(h, context));
  }
}

// Reference of the testbench against word-serial forms
void group_reference(Harness& h) {
  h.begin_group("reference");
  auto& rng = h.rng();
  for (int round = 0; round < 400; ++round) {
    int s = kMinWords + round % (kMaxWords - kMinWords + 1);
    Words n = make_modulus(rng, s, random_style(rng));
    Words a = pick_operand(rng, n), b = pick_operand(rng, n), c = pick_operand(rng, n);
    Flags flags;
    Words zero(s, 0);
    Words sum = alu_ref(kAdd, a, b, zero, n, false, 0, 0, flags);
    Words difference = alu_ref(kSub, a, b, zero, n, false, 0, 0, flags);
    if (sum != words_add_mod(a, b, n, false) || difference != words_add_mod(a, b, n, true)) {
      h.error("reference add or subtract differs from the word-serial form at s=%d", s);
    }
    Words fused = alu_ref(kAddSub, a, b, c, n, false, 0, 0, flags);
    if (fused != words_add_mod(words_add_mod(a, b, n, false), c, n, true)) {
      h.error("reference a + b - c differs at s=%d", s);
    }
    fused = alu_ref(kSubSub, a, b, c, n, false, 0, 0, flags);
    if (fused != words_add_mod(difference, c, n, true)) h.error("reference a - b - c differs at s=%d", s);
    Words half = alu_ref(kHalve, a, zero, zero, n, false, 0, 0, flags);
    if (words_add_mod(half, half, n, false) != a) h.error("reference halving does not double back at s=%d", s);
  }
  h.end_group();
}

// Every modular form with each source chained from each array slot and
// from the ALU's own store, or read from memory, at sizes from 3 to 64
void group_chain_sources(Harness& h) {
  h.begin_group("chain-sources");
  auto& rng = h.rng();
  h.set_refusal(0.1);
  static const int kOps[] = {kAdd, kSub, kAddSub, kSubSub, kHalve, kCopy, kSelect};
  int chained_sources = 0, alu_sources = 0, picks = 0;
  std::array<int, kSlots + 1> from{};
  for (int s : {3, 4, 5, 8, 9, 12, 16, 17, 24, 32, 64}) {
    int owner = s % 2 ? kOwnEcc : kOwnMexp;
    int context = (s / 4) % 2;
    h.load(context, make_modulus(rng, s, random_style(rng)));
    ArrayTags tags(owner);
    std::array<Tag, kSlots> held;
    fill_slots(h, tags, context, held);
    Tag previous;
    bool have_previous = false;
    for (int round = 0; round < 3; ++round) {
      // Two slots run a new product while the commands are offered, so the
      // commands that name them wait
      std::array<Tag, kSlots> name = held;
      for (int k : {(round + 1) % kSlots, (round + 3) % kSlots}) {
        name[k] = tags.next(k);
        h.array_run(k, name[k], random_value(h, context), 20 + static_cast<int>(rng() % 60));
      }
      h.step();
      int index = 0;
      for (int op : kOps) {
        for (int variant = 0; variant < 6; ++variant, ++index) {
          std::vector<Source> sources;
          for (int i = 0; i < sources_of(op); ++i) {
            int producer = (variant + 2 * i + round) % 6;
            if (producer == kAlu && (!have_previous || s > kAluWords)) producer = 5;
            Source src;
            if (producer == 5) {
              src = in_memory(pick_operand(rng, h.modulus(context)));
            } else {
              Tag first = producer == kAlu ? previous : name[producer];
              if (rng() % 3 == 0) {
                int other = static_cast<int>(rng() % kSlots);
                src = rng() % 2 ? chosen(first, name[other], 0) : chosen(name[other], first, 1);
                ++picks;
              } else {
                src = chained(first);
              }
              ++chained_sources;
              ++from[producer];
              alu_sources += producer == kAlu;
            }
            sources.push_back(src);
          }
          Command cmd = h.make(op, owner, context, sources);
          cmd.select = rng() % 2;
          h.issue(cmd);
          if (s <= kAluWords) {
            previous = h.tag_of(cmd);
            have_previous = true;
          }
        }
      }
      h.drain();
      held = name;
    }
  }
  std::printf("chain-sources: %d chained sources (slots %d %d %d %d, ALU %d), %d picking between two\n",
              chained_sources, from[0], from[1], from[2], from[3], alu_sources, picks);
  h.set_refusal(0.0);
  h.end_group();
}

uint64_t last_of(Harness& h, const Tag& tag, uint64_t from) {
  for (const auto& [cycle, t] : h.lasts()) {
    if (cycle >= from && t == tag) return cycle;
  }
  return 0;
}

// ALU results interleaved with array results that share their sequence
// numbers, for both owners: every result in entry {owner, seq[0]}, its tag
// shown only from the cycle after its final row in time, and its rows read
// back through the store port from that cycle on
void group_chain_entries(Harness& h) {
  h.begin_group("chain-entries");
  auto& rng = h.rng();
  h.set_refusal(0.0);
  int results = 0;
  for (int owner : {kOwnMexp, kOwnEcc}) {
    for (int s : {4, 6, 9, 16}) {
      int context = owner;
      h.load(context, make_modulus(rng, s, random_style(rng)));
      ArrayTags tags(owner);
      std::array<Tag, kSlots> held;
      fill_slots(h, tags, context, held);
      Tag previous{}, before{};
      int made = 0;
      for (int i = 0; i < 24; ++i) {
        // An array product whose tag carries the same seq as the ALU result
        int slot = i % kSlots;
        Tag product = tags.next(slot);
        h.array_run(slot, product, random_value(h, context), 6 + static_cast<int>(rng() % 20));
        h.step();
        std::vector<Source> sources;
        sources.push_back(chained(product));
        if (made >= 1) {
          sources.push_back(chained(previous));
        } else {
          sources.push_back(in_memory(random_value(h, context)));
        }
        int op = i % 3 == 0 ? kAddSub : (i % 3 == 1 ? kSub : kAdd);
        if (op == kAddSub) {
          // One-group results live until the owner's second result after
          // them, so the result before the previous one is still held
          if (made >= 2 && s <= kBanks) {
            sources.push_back(chained(before));
          } else {
            sources.push_back(chained(held[(slot + 1) % kSlots]));
          }
        }
        Command cmd = h.make(op, owner, context, sources);
        h.issue(cmd);
        before = previous;
        previous = h.tag_of(cmd);
        ++made;
        ++results;
        while (h.array_running(slot)) h.step();
        held[slot] = product;
        if (i % 5 == 4) h.drain();
      }
      h.drain();
      // Both entries of the owner hold its last two results
      int e0 = entry_of(previous), e1 = entry_of(before);
      if (e0 == e1) h.error("consecutive ALU results %s and %s share entry %d", name(before).c_str(),
                            name(previous).c_str(), e0);
      if (!h.entry_valid(e0) || !h.entry_valid(e1)) h.error("the owner's last two results are not both stored");
    }
  }
  // The last cycle of a lifetime: the array side reads result A in every
  // cycle until the owner's second command after A selects its first row
  // into A's entry, and gets A's words in that cycle too. With one row the
  // first row is the final row, which the harness sees on last.
  for (int s : {3, 4}) {
    h.drain();
    int owner = kOwnEcc;
    h.load(1, make_modulus(rng, s, random_style(rng)));
    ArrayTags tags(owner);
    std::array<Tag, kSlots> held;
    fill_slots(h, tags, 1, held);
    h.set_store_check(false);
    Command a = h.make(kAdd, owner, 1, {chained(held[0]), chained(held[1])});
    h.issue(a);
    h.drain();
    h.watch(h.tag_of(a));
    h.clear_trace();
    h.issue(h.make(kSub, owner, 1, {chained(held[2]), chained(held[3])}));
    Command next = h.make(kAdd, owner, 1, {chained(held[1]), chained(held[2])});
    h.issue(next);
    h.drain();
    uint64_t select = last_of(h, h.tag_of(next), 0);
    if (h.watching()) h.error("the entry of the watched result never took the next result");
    if (h.watch_reads() < 2 || h.watch_last_read() != select) {
      h.error("the watched result was read in %d cycles, the last in %llu, not in the next result's select %llu",
              h.watch_reads(), static_cast<unsigned long long>(h.watch_last_read()),
              static_cast<unsigned long long>(select));
    }
    h.set_store_check(true);
  }

  // Two jobs of one owner: the first ends with seq 0 stored, a CLEAR or
  // the start of the next job empties the store, and the second names its
  // own seq 0 in the cycle after accepting it
  for (int round = 0; round < 4; ++round) {
    int s = round % 2 ? 9 : 4;
    bool by_start = round >= 2;
    h.drain();
    h.clear();
    h.array_clear();
    h.reset_seq();
    int owner = kOwnMexp;
    h.load(0, make_modulus(rng, s, random_style(rng)));
    ArrayTags tags(owner);
    std::array<Tag, kSlots> held;
    fill_slots(h, tags, 0, held);
    while (h.peek_seq(owner) != 0) {
      h.issue(h.make(kAdd, owner, 0, {chained(held[0]), chained(held[1])}));
    }
    h.issue(h.make(kAdd, owner, 0, {chained(held[2]), chained(held[3])}));
    h.drain();
    if (!h.entry_valid(entry_of(Tag{owner, kAlu, 0}))) h.error("the first job did not end with seq 0 stored");
    if (by_start) {
      h.job_start();
    } else {
      h.clear();
    }
    h.array_clear();
    h.reset_seq();
    // The second job keeps the modulus copy and starts at seq 0
    fill_slots(h, tags, 0, held);
    Command first = h.make(kSub, owner, 0, {chained(held[0]), chained(held[3])});
    h.issue(first);
    h.issue(h.make(kAdd, owner, 0, {chained(h.tag_of(first)), chained(held[1])}));
    h.drain();
  }
  std::printf("chain-entries: %d results, %d rows read back through the store port\n", results, h.checked());
  h.end_group();
}

// Launch of each command: the first cycle that reads one of its marks, a
// store that only it reads or a memory address of its own
struct Marked {
  Command cmd;
  uint64_t accepted;
  std::set<int> stores;  // slot read through a row port
  std::set<int> addresses;
};

uint64_t launch_of(Harness& h, const Marked& m, uint64_t from) {
  for (const auto& t : h.reads()) {
    if (t.cycle < from) continue;
    for (int j = 0; j < 3; ++j) {
      if (((t.chained >> j) & 1) && m.stores.count(t.store[j]) && t.row[j] == 0) return t.cycle;
    }
    for (int addr : t.memory) {
      if (m.addresses.count(addr)) return t.cycle;
    }
  }
  return 0;
}

// The budget of L_a is given at s = 4 only
void report(const char* item, double value, const char* account, bool budget = true) {
  std::string note = budget ? "budget " + std::to_string(kLatencyBudget) : "";
  if (account[0]) note += (note.empty() ? "" : ", ") + std::string(account);
  std::printf("MEASURE %s: %.1f cycles%s%s%s\n", item, value, note.empty() ? "" : " (", note.c_str(),
              note.empty() ? "" : ")");
}

// Back-to-back commands at s = 4 and s = 9: the read stage takes max(1, m)
// cycles a group, and the next command starts in the cycle after the last
// group of the one before it when it waits there (section 11.2)
void group_chain_issue(Harness& h) {
  h.begin_group("chain-issue");
  auto& rng = h.rng();
  h.set_refusal(0.0);
  int pairs = 0;
  for (int s : {4, 9}) {
    int context = 0, owner = kOwnEcc;
    h.load(context, make_modulus(rng, s, random_style(rng)));
    ArrayTags tags(owner);
    std::array<Tag, kSlots> held;
    fill_slots(h, tags, context, held);
    struct Case {
      int op;
      int memory;  // sources read from memory
    };
    static const Case kCases[] = {{kAdd, 0},    {kAddSub, 0}, {kSubSub, 0}, {kHalve, 0}, {kCopy, 0},
                                  {kSelect, 0}, {kAdd, 1},    {kAdd, 2},    {kAddSub, 3}, {kHalve, 1}};
    for (const Case& c : kCases) {
      // Two commands of one case: the first reads slots 0 and 1, the second
      // slots 2 and 3, so each launch is seen on its own stores
      h.drain();
      h.clear_trace();
      std::array<Marked, 2> m;
      for (int k = 0; k < 2; ++k) {
        std::vector<Source> sources;
        int n = sources_of(c.op);
        for (int i = 0; i < n; ++i) {
          if (i < c.memory) {
            sources.push_back(in_memory(random_value(h, context)));
          } else {
            int slot = 2 * k + i % 2;
            sources.push_back(chained(held[slot]));
            m[k].stores.insert(slot);
          }
        }
        Command cmd = h.make(c.op, owner, context, sources);
        for (int i = 0; i < n; ++i) {
          if (!cmd.src[i].chained) m[k].addresses.insert(cmd.src[i].addr);
        }
        m[k].cmd = cmd;
        m[k].accepted = h.issue(cmd);
      }
      h.drain();
      uint64_t first = launch_of(h, m[0], m[0].accepted);
      uint64_t second = launch_of(h, m[1], first + 1);
      if (first == 0 || second == 0) {
        h.error("%s s=%d: launch not seen in the reads", op_name(c.op), s);
        continue;
      }
      // Checked from the cycle after its acceptance, a waiting command with
      // a memory source is launched from a register and starts a cycle
      // later (section 11.2)
      int cycles = read_groups(c.op, s) * std::max(1, c.memory);
      uint64_t earliest = std::max<uint64_t>(first + cycles, m[1].accepted + (c.memory ? 2 : 1));
      std::printf("MEASURE %s s=%d with %d memory sources: starts %llu cycles apart, the second accepted %lld "
                  "cycles from the first start (read stage %d)\n",
                  op_name(c.op), s, c.memory, static_cast<unsigned long long>(second - first),
                  static_cast<long long>(m[1].accepted) - static_cast<long long>(first), cycles);
      if (second < earliest) {
        h.error("%s s=%d: second command started %llu cycles after the first, before its read stage of %d "
                "cycles ended", op_name(c.op), s, static_cast<unsigned long long>(second - first), cycles);
      } else if (second != earliest) {
        h.error("%s s=%d: second command, accepted %lld cycles from the first start, started %llu cycles after "
                "it, expected %llu", op_name(c.op), s,
                static_cast<long long>(m[1].accepted) - static_cast<long long>(first),
                static_cast<unsigned long long>(second - first),
                static_cast<unsigned long long>(earliest - first));
      }
      uint64_t last0 = last_of(h, h.tag_of(m[0].cmd), first), last1 = last_of(h, h.tag_of(m[1].cmd), second);
      if (last0 == 0 || last1 == 0) {
        h.error("%s s=%d: a final row not seen", op_name(c.op), s);
      } else {
        std::printf("MEASURE %s s=%d with %d memory sources: final rows %llu and %llu cycles after the starts\n",
                    op_name(c.op), s, c.memory, static_cast<unsigned long long>(last0 - first),
                    static_cast<unsigned long long>(last1 - second));
      }
      ++pairs;
    }

    // A stream of independent chained commands, as fast as they are taken
    h.drain();
    h.clear_trace();
    const int stream = 12;
    for (int k = 0; k < stream; ++k) {
      h.issue(h.make(kAdd, owner, context, {chained(held[k % 4]), chained(held[(k + 1) % 4])}));
    }
    h.drain();
    if (h.lasts().size() == static_cast<size_t>(stream)) {
      double interval = static_cast<double>(h.lasts().back().first - h.lasts().front().first) / (stream - 1);
      std::printf("MEASURE issue interval s=%d, independent chained MA_ADD offered back to back: %.1f cycles "
                  "(read stage %d)\n", s, interval, read_groups(kAdd, s));
    } else {
      h.error("stream of %d commands gave %zu final rows", stream, h.lasts().size());
    }
  }
  std::printf("chain-issue: %d pairs\n", pairs);
  h.end_group();
}

// L_a inside a chain (section 11.4), from the ALU's own results and from an
// array producer
void group_chain_latency(Harness& h) {
  h.begin_group("chain-latency");
  auto& rng = h.rng();
  h.set_refusal(0.0);
  for (int s : {4, 9}) {
    int context = 1, owner = kOwnEcc;
    int g = groups_of(s);
    int account = g == 1 ? 2 : 2 * g;
    h.load(context, make_modulus(rng, s, random_style(rng)));
    ArrayTags tags(owner);
    std::array<Tag, kSlots> held;
    fill_slots(h, tags, context, held);

    // Chains of 16 commands, each taking the previous ALU result and offered
    // as soon as the waiting place takes it. The account of section 11.4
    // holds for a consumer that waits when its producer selects.
    for (int op : {kAdd, kAddSub, kSubSub}) {
      h.drain();
      h.clear_trace();
      Tag previous;
      std::vector<uint64_t> accepted;
      for (int k = 0; k < 16; ++k) {
        std::vector<Source> sources;
        sources.push_back(k == 0 ? chained(held[0]) : chained(previous));
        sources.push_back(chained(held[1 + k % 3]));
        if (sources_of(op) == 3) sources.push_back(chained(held[(2 + k) % 4]));
        Command cmd = h.make(op, owner, context, sources);
        accepted.push_back(h.issue(cmd));
        previous = h.tag_of(cmd);
      }
      h.drain();
      const auto& lasts = h.lasts();
      if (lasts.size() != 16) {
        h.error("chain of 16 %s gave %zu final rows", op_name(op), lasts.size());
        continue;
      }
      double step = static_cast<double>(lasts.back().first - lasts.front().first) / 15.0;
      double waiting = 0.0;
      int counted = 0;
      for (size_t k = 1; k < lasts.size(); ++k) {
        uint64_t distance = lasts[k].first - lasts[k - 1].first;
        // Checked from the cycle after its acceptance, it can start in the
        // cycle before its producer's final select
        if (accepted[k] + 2 > lasts[k - 1].first) continue;
        waiting += static_cast<double>(distance);
        ++counted;
        if (distance != static_cast<uint64_t>(account)) {
          h.error("%s s=%d: result %zu, waiting since cycle %llu, selected %llu cycles after the one it takes, "
                  "account %d", op_name(op), s, k, static_cast<unsigned long long>(accepted[k]),
                  static_cast<unsigned long long>(distance), account);
        }
      }
      char item[140], text[80];
      std::snprintf(item, sizeof item, "chained L_a s=%d, %s on the previous ALU result, every source chained, "
                    "chain of 16", s, op_name(op));
      report(item, step, "", s == 4);
      std::snprintf(item, sizeof item, "chained L_a s=%d, %s, consumer waiting at the producer's final row", s,
                    op_name(op));
      std::snprintf(text, sizeof text, "account %d in section 11.4, %d of 15 waited", account, counted);
      if (counted) report(item, waiting / counted, text, s == 4);
      if (counted == 0) h.error("%s s=%d: no consumer waited for its producer", op_name(op), s);
    }

    // From an array producer: the command waits on a running product
    uint64_t total = 0;
    const int rounds = 8;
    for (int k = 0; k < rounds; ++k) {
      h.drain();
      h.clear_trace();
      Tag product = tags.next(0);
      h.array_run(0, product, random_value(h, context), 30);
      h.step();
      Command cmd = h.make(kAdd, owner, context, {chained(product), chained(held[1])});
      h.issue(cmd);
      uint64_t select = h.array(0).last;
      h.drain();
      uint64_t last = last_of(h, h.tag_of(cmd), 0);
      total += last - select;
      held[0] = product;
    }
    char item[120];
    std::snprintf(item, sizeof item, "L_a s=%d, MA_ADD from an array producer's final row, every source chained",
                  s);
    report(item, static_cast<double>(total) / rounds,
           "the array's rows can be read from the cycle after their select", s == 4);
    if (s == 4 && static_cast<double>(total) / rounds > kLatencyBudget) {
      h.error("L_a from an array producer at s=4 is %.1f, over the budget of %d",
              static_cast<double>(total) / rounds, kLatencyBudget);
    }

    // With one source in operand memory
    h.drain();
    h.clear_trace();
    Tag previous;
    for (int k = 0; k < 8; ++k) {
      Source first = k == 0 ? chained(held[0]) : chained(previous);
      Command cmd = h.make(kAdd, owner, context, {first, in_memory(random_value(h, context))});
      h.issue(cmd);
      previous = h.tag_of(cmd);
    }
    h.drain();
    if (h.lasts().size() == 8) {
      std::snprintf(item, sizeof item, "chained L_a s=%d, MA_ADD on the previous ALU result, b from memory", s);
      report(item, static_cast<double>(h.lasts().back().first - h.lasts().front().first) / 7.0, "", s == 4);
    }
  }
  h.end_group();
}

// CP_ALU candidates at the entry size and above it, candidates that name
// nothing, and a store row with bad parity
void group_chain_faults(Harness& h) {
  h.begin_group("chain-faults");
  auto& rng = h.rng();
  h.set_refusal(0.1);
  int owner = kOwnMexp;
  h.load(0, make_modulus(rng, kAluWords, random_style(rng)));
  ArrayTags tags(owner);
  std::array<Tag, kSlots> held;
  fill_slots(h, tags, 0, held);

  // At 16 words an ALU candidate is taken
  Command first = h.make(kAdd, owner, 0, {chained(held[0]), chained(held[1])});
  h.issue(first);
  Tag alu16 = h.tag_of(first);
  Command taker = h.make(kSub, owner, 0, {chained(alu16), chained(held[2])});
  h.issue(taker);
  h.drain();
  Tag kept = h.tag_of(taker);

  // Above 16 words it names no result, whatever the ALU holds
  for (int s : {17, 32, 64}) {
    h.load(1, make_modulus(rng, s, random_style(rng)));
    ArrayTags wide(owner);
    wide.set(8);
    std::array<Tag, kSlots> wide_held;
    fill_slots(h, wide, 1, wide_held);
    for (const Source& src : {chained(kept), chosen(wide_held[0], kept, 0), chosen(kept, wide_held[1], 1)}) {
      Command cmd = h.make(kAdd, owner, 1, {src, chained(wide_held[2])});
      h.issue(cmd, true);
      h.drain();
    }
    // Array results of any size are taken
    Command good = h.make(kAddSub, owner, 1, {chained(wide_held[0]), chained(wide_held[1]), chained(wide_held[3])});
    h.issue(good);
    h.drain();
  }

  // Candidates that name nothing, as the picked one and as the other
  fill_slots(h, tags, 0, held);
  Command again = h.make(kAdd, owner, 0, {chained(held[0]), chained(held[1])});
  h.issue(again);
  h.drain();
  Tag live = h.tag_of(again);
  std::vector<std::pair<Tag, const char*>> none = {
      {Tag{owner, 2, (held[2].seq + 5) % kSeqCount}, "an unused sequence number"},
      {Tag{1 - owner, 1, held[1].seq}, "the other owner"},
      {Tag{owner, 5, 0}, "producer code 5"},
      {Tag{owner, 7, 3}, "producer code 7"},
      {Tag{owner, kAlu, (live.seq + 7) % kSeqCount}, "an ALU result never made"},
  };
  for (const auto& [tag, what] : none) {
    for (int pick = 0; pick < 2; ++pick) {
      Source src = pick ? chosen(held[3], tag, 0) : chosen(tag, held[3], 0);
      Command cmd = h.make(kAdd, owner, 0, {src, chained(live)});
      if (h.log()) std::printf("drop: %s\n", what);
      h.issue(cmd, true);
      h.drain();
      // The dropped command took a sequence number, so the next result
      // lands in the entry of live and must not read it
      Command good = h.make(kAdd, owner, 0, {chained(held[3]), chained(held[0])});
      h.issue(good);
      h.drain();
      live = h.tag_of(good);
    }
  }

  // ALU candidates whose owner or number is wrong for the ALU's own store:
  // the other owner with the number of the stored result, the command's own
  // tag, and a result whose entry has taken the owner's next result but one
  for (int pick = 0; pick < 2; ++pick) {
    for (int kind = 0; kind < 3; ++kind) {
      Tag wrong;
      if (kind == 2) {
        wrong = live;
        for (int step = 0; step < 2; ++step) {
          Command next = h.make(kAdd, owner, 0, {chained(held[3]), chained(held[step])});
          h.issue(next);
          h.drain();
          live = h.tag_of(next);
        }
        if ((wrong.seq & 1) != (live.seq & 1)) h.fatal("testbench: stale tag in another entry");
      } else {
        wrong = Tag{1 - owner, kAlu, live.seq};
      }
      Command cmd = h.make(kAdd, owner, 0, {chained(held[3]), chained(live)});
      if (kind == 1) wrong = h.tag_of(cmd);
      cmd.src[0] = pick ? chosen(held[3], wrong, 0) : chosen(wrong, held[3], 0);
      if (h.log()) std::printf("drop: wrong ALU tag, kind %d\n", kind);
      h.issue(cmd, true);
      h.drain();
      Command good = h.make(kAdd, owner, 0, {chained(held[3]), chained(held[0])});
      h.issue(good);
      h.drain();
      live = h.tag_of(good);
    }
  }

  // An ALU tag both stored and running names no single result. The second
  // producer is given the stored result's number, which no issuer does.
  Command stored = h.make(kAdd, owner, 0, {chained(held[3]), chained(held[0])});
  h.issue(stored);
  h.drain();
  Command twin = h.make(kAdd, owner, 0, {chained(held[1]), chained(held[2])});
  twin.seq = stored.seq;
  h.issue(twin);
  Command named = h.make(kAdd, owner, 0, {chained(h.tag_of(stored)), chained(held[3])});
  if (h.log()) std::printf("drop: ALU tag stored and running\n");
  h.issue(named, true);
  h.drain();

  // A row of a store with bad parity fails the job, and the copy goes on
  h.array_bad_parity(2, 1);
  h.expect_fault(kOpmemParity, "copy of a store row with bad parity");
  Command bad = h.make(kAdd, owner, 0, {chained(held[2]), chained(held[0])});
  h.issue(bad);
  h.drain();
  h.array_bad_parity(2, -1);
  h.set_refusal(0.0);
  h.end_group();
}

// CLEAR with a command waiting on a running product, on a stored result of
// the array and on a stored result of the ALU: no fault, nothing written,
// both entries empty
void group_chain_clear(Harness& h) {
  h.begin_group("chain-clear");
  auto& rng = h.rng();
  h.set_refusal(0.0);
  int owner = kOwnEcc;
  for (int s : {4, 9, 16}) {
    for (int variant = 0; variant < 3; ++variant) {
      h.load(0, make_modulus(rng, s, random_style(rng)));
      ArrayTags tags(owner);
      std::array<Tag, kSlots> held;
      fill_slots(h, tags, 0, held);
      Command result = h.make(kAdd, owner, 0, {chained(held[2]), chained(held[3])});
      h.issue(result);
      h.drain();
      Tag stored = h.tag_of(result);
      Tag product = tags.next(0);
      h.array_run(0, product, random_value(h, 0), 120);
      h.step();
      Source waiting;
      switch (variant) {
        case 0:
          waiting = chained(product);
          break;
        case 1:
          waiting = chosen(held[1], product, 0);
          break;
        default:
          waiting = chosen(stored, product, 0);
          break;
      }
      Command cmd = h.make(kAdd, owner, 0, {waiting, chained(held[1])});
      h.issue(cmd);
      h.step(10 + static_cast<int>(rng() % 20));
      h.clear();
      h.array_clear();
      h.drain();
      for (int e = 0; e < 4; ++e) {
        if (h.entry_valid(e)) h.error("entry %d still valid in the model after a CLEAR", e);
      }
      // A stored ALU result is gone after the CLEAR
      fill_slots(h, tags, 0, held);
      Command late = h.make(kAdd, owner, 0, {chained(stored), chained(held[0])});
      h.issue(late, true);
      h.drain();
      Command good = h.make(kAdd, owner, 0, {chained(held[0]), chained(held[1])});
      h.issue(good);
      h.drain();
    }
  }
  h.end_group();
}

// Random commands on random sizes, sources from memory, from array results
// stored or in flight and from the last ALU results, grants refused at random
void group_chain_random(Harness& h, int commands) {
  h.begin_group("chain-random");
  auto& rng = h.rng();
  int issued = 0, chained_sources = 0;
  static const int kOps[] = {kAdd, kSub, kAddSub, kSubSub, kHalve, kCopy, kSelect, kImm, kCmp, kZero};
  while (issued < commands) {
    int s = kMinWords + static_cast<int>(rng() % (kMaxWords - kMinWords + 1));
    if (rng() % 2) s = kMinWords + static_cast<int>(rng() % (kAluWords - kMinWords + 1));
    int context = static_cast<int>(rng() % 2), owner = static_cast<int>(rng() % 2);
    // Each batch is a job of its own, which starts with empty stores
    h.drain();
    h.clear();
    h.array_clear();
    // Up to 40 % refused, so the write queue fills behind refused banks
    h.set_refusal(0.05 * static_cast<double>(rng() % 9));
    h.load(context, make_modulus(rng, s, random_style(rng)));
    ArrayTags tags(owner);
    tags.set(static_cast<int>(rng() % kSeqCount));
    std::array<Tag, kSlots> held;
    fill_slots(h, tags, context, held);
    int batch = std::min(commands - issued, 8 + static_cast<int>(rng() % 12));
    std::array<Tag, kSlots> name = held;
    for (int k = 0; k < kSlots; ++k) {
      if (rng() % 3 == 0) {
        name[k] = tags.next(k);
        h.array_run(k, name[k], random_value(h, context), groups_of(s) + static_cast<int>(rng() % 80));
      }
    }
    h.step();
    std::vector<Tag> alu;  // results of this batch, oldest first
    for (int i = 0; i < batch; ++i) {
      int op = kOps[rng() % 10];
      std::vector<Source> sources;
      for (int j = 0; j < sources_of(op); ++j) {
        int choice = static_cast<int>(rng() % 6);
        bool check = op == kCmp || op == kZero;
        if (check || choice == 0) {
          sources.push_back(in_memory(pick_operand(rng, h.modulus(context))));
          continue;
        }
        // An ALU result lives until the owner's second result after it,
        // and a command of several groups rereads it after that one's top
        // group, so only the last result is named above one group
        Tag first = name[rng() % kSlots];
        if (choice >= 4 && !alu.empty() && s <= kAluWords) {
          size_t back = groups_of(s) == 1 && alu.size() >= 2 && rng() % 2 ? 2 : 1;
          if (h.names_one(alu[alu.size() - back], owner, s)) first = alu[alu.size() - back];
        }
        Tag second = rng() % 2 ? first : name[rng() % kSlots];
        sources.push_back(chosen(first, second, static_cast<int>(rng() % 2)));
        ++chained_sources;
      }
      Command cmd = h.make(op, owner, context, sources);
      cmd.select = rng() % 2;
      cmd.imm_index = static_cast<int>(rng() % (s - 1));
      cmd.imm_value = rng();
      h.issue(cmd);
      if (writes_result(op)) alu.push_back(h.tag_of(cmd));
      else alu.clear();
    }
    h.drain();
    for (int k = 0; k < kSlots; ++k) {
      while (h.array_running(k)) h.step();
    }
    issued += batch;
  }
  std::printf("chain-random: %d commands, %d chained sources\n", issued, chained_sources);
  h.set_refusal(0.0);
  h.end_group();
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
  // An assertion of the design stops the run through the harness, which
  // names the cycle and the group
  Verilated::fatalOnError(false);
  const char* seed_arg = plusarg(argc, argv, "seed");
  const char* groups_arg = plusarg(argc, argv, "groups");
  const char* commands_arg = plusarg(argc, argv, "commands");
  uint64_t seed = seed_arg ? std::strtoull(seed_arg, nullptr, 0) : 1;
  int commands = commands_arg ? std::atoi(commands_arg) : 300;
  std::string groups = groups_arg ? groups_arg : "reference,chain-sources,chain-entries,chain-random";
  std::printf("seed %llu, groups %s\n", static_cast<unsigned long long>(seed), groups.c_str());
  std::set<std::string> wanted;
  for (size_t start = 0; start <= groups.size();) {
    size_t end = groups.find(',', start);
    if (end == std::string::npos) end = groups.size();
    wanted.insert(groups.substr(start, end - start));
    start = end + 1;
  }
  static const std::set<std::string> known = {"reference",     "chain-sources", "chain-entries", "chain-issue",
                                               "chain-latency", "chain-faults",  "chain-clear",   "chain-random"};
  for (const auto& group : wanted) {
    if (!known.count(group)) {
      std::printf("FAIL groups: no group named %s\n", group.c_str());
      return 1;
    }
  }

  g_ctx = BN_CTX_new();
  int failed = 0;
  {
    Harness h(seed);
    h.set_log(plusarg(argc, argv, "log") != nullptr);
    if (wanted.count("reference")) group_reference(h);
    if (wanted.count("chain-sources")) group_chain_sources(h);
    if (wanted.count("chain-entries")) group_chain_entries(h);
    if (wanted.count("chain-issue")) group_chain_issue(h);
    if (wanted.count("chain-latency")) group_chain_latency(h);
    if (wanted.count("chain-faults")) group_chain_faults(h);
    if (wanted.count("chain-clear")) group_chain_clear(h);
    if (wanted.count("chain-random")) group_chain_random(h, commands);
    std::printf("%d commands and rows checked in %llu cycles, %d mismatches\n", h.checked(),
                static_cast<unsigned long long>(h.cycle()), h.errors());
    failed = h.errors();
  }
  BN_CTX_free(g_ctx);
  return failed ? 1 : 0;
}
