// =============================================================================
// tb_mont.cpp : pri_mont unit test against OpenSSL BIGNUM
// =============================================================================

#include <openssl/bn.h>

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_mont.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr int kBanks = 4;
constexpr int kMemWords = 2048;
constexpr int kMinWords = 3;
constexpr int kMaxWords = 64;
constexpr int kReadLatency = 2;
constexpr uint64_t kWatchdog = 20000;  // cycles from accept to done or fault
constexpr uint64_t kHaltBound = 64;    // cycles from halt to idle
constexpr int kFaultSlotOwner = 0x4b;

enum Op { kModLoad = 0, kMul = 1, kPair = 2, kClear = 3 };
enum Owner { kOwnMexp = 0, kOwnEcc = 1 };

using Words = std::vector<uint64_t>;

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
    std::printf("FAIL test-pri_mont: reference has no inverse of R\n");
    std::exit(1);
  }
  BN_mod_mul(product.get(), bn_a.get(), bn_b.get(), bn_n.get(), g_ctx);
  BN_mod_mul(product.get(), product.get(), r_inv.get(), bn_n.get(), g_ctx);
  return from_bn(product.get(), s);
}

bool below(const Words& x, const Words& n) {
  Bn bn_x = to_bn(x), bn_n = to_bn(n);
  return BN_cmp(bn_x.get(), bn_n.get()) < 0;
}

std::string hex(const Words& x) {
  std::string out;
  char buf[20];
  for (size_t i = x.size(); i-- > 0;) {
    std::snprintf(buf, sizeof buf, "%016llx", static_cast<unsigned long long>(x[i]));
    out += buf;
  }
  return out;
}

// =============================================================================
// Harness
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

struct Result {
  bool fault = false;
  int fault_status = 0;
  unsigned done_mask = 0;
  uint64_t cycles = 0;
};

class Harness {
 public:
  explicit Harness(uint64_t seed) : rng_(seed), mem_(kMemWords, 0) {
    dut_ = std::make_unique<Vtb_mont>();
    dut_->owner_map_i = 0;
    dut_->gnt_i = 0;
    dut_->rsp_valid_i = 0;
    dut_->halt_i = 0;
    dut_->cmd_valid_i = 0;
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
  void set_refusal(double p) { refusal_ = p; }
  void set_owner_map(unsigned map) { dut_->owner_map_i = map; }
  void set_halt(bool halt) { dut_->halt_i = halt; }
  bool idle() const { return dut_->idle_o; }
  unsigned done_count() const { return done_count_; }
  unsigned faults_seen() const { return faults_seen_; }
  int errors() const { return errors_; }

  void write_mem(int addr, const Words& w) {
    for (size_t i = 0; i < w.size(); ++i) mem_[(addr + i) % kMemWords] = w[i];
  }
  Words read_mem(int addr, int words) const {
    Words w(words);
    for (int i = 0; i < words; ++i) w[i] = mem_[(addr + i) % kMemWords];
    return w;
  }

  // One clock: responses due, combinational grants, then the edge
  void step() {
    dut_->clk_i = 0;
    unsigned rvalid = 0;
    for (int b = 0; b < kBanks; ++b) {
      if (pipe_[0][b].valid) rvalid |= 1u << b;
      dut_->rsp_rdata_i[2 * b] = static_cast<uint32_t>(pipe_[0][b].data);
      dut_->rsp_rdata_i[2 * b + 1] = static_cast<uint32_t>(pipe_[0][b].data >> 32);
    }
    dut_->rsp_valid_i = rvalid;
    dut_->gnt_i = 0;
    dut_->eval();

    unsigned gnt = 0;
    std::uniform_real_distribution<double> uni(0.0, 1.0);
    for (int b = 0; b < kBanks; ++b) {
      if (!((dut_->req_valid_o >> b) & 1)) continue;
      if (refusal_ > 0.0 && uni(rng_) < refusal_) continue;
      gnt |= 1u << b;
    }
    dut_->gnt_i = gnt;
    dut_->eval();

    for (int b = 0; b < kBanks; ++b) {
      if (!((gnt >> b) & 1)) continue;
      int addr = static_cast<int>((dut_->req_addr_o >> (11 * b)) & 0x7ff);
      if ((addr & 3) != b) error("lane %d addressed bank %d", b, addr & 3);
      if ((dut_->req_write_o >> b) & 1) {
        mem_[addr] = static_cast<uint64_t>(dut_->req_wdata_o[2 * b]) |
                     (static_cast<uint64_t>(dut_->req_wdata_o[2 * b + 1]) << 32);
      } else {
        pipe_[kReadLatency][b] = {true, mem_[addr]};
      }
    }

    if (dut_->rst_ni && dut_->state_value_o != static_cast<uint32_t>(~dut_->state_value_n_o)) {
      error("state copy mismatch %08x %08x", dut_->state_value_o, dut_->state_value_n_o);
    }
    last_done_ = dut_->done_o;
    last_fault_ = dut_->fault_valid_o;
    last_fault_status_ = dut_->fault_status_o;
    if (dut_->done_o) ++done_count_;
    if (dut_->fault_valid_o) ++faults_seen_;
    accepted_ = dut_->cmd_valid_i && dut_->cmd_ready_o;

    dut_->clk_i = 1;
    dut_->eval();
    for (int stage = 0; stage < kReadLatency; ++stage) {
      for (int b = 0; b < kBanks; ++b) pipe_[stage][b] = pipe_[stage + 1][b];
    }
    for (int b = 0; b < kBanks; ++b) pipe_[kReadLatency][b] = {};
    ++cycle_;
  }

  // Issue one command and wait for its done pulse or fault
  Result run(const Command& cmd) {
    Result result;
    drive(cmd);
    uint64_t start = 0;
    while (true) {
      step();
      if (accepted_) {
        start = cycle_;
        break;
      }
      if (cycle_ > watchdog_base_ + kWatchdog) {
        error("command not accepted");
        return result;
      }
    }
    dut_->cmd_valid_i = 0;
    while (cycle_ - start < kWatchdog) {
      step();
      if (last_fault_) {
        result.fault = true;
        result.fault_status = last_fault_status_;
        result.cycles = cycle_ - start;
        return result;
      }
      if (last_done_) {
        result.done_mask = last_done_;
        result.cycles = cycle_ - start;
        return result;
      }
    }
    error("watchdog: op %d words %d did not finish within %llu cycles", cmd.op, cmd.words,
          static_cast<unsigned long long>(kWatchdog));
    return result;
  }

  // Accept a command and return without waiting
  void launch(const Command& cmd) {
    drive(cmd);
    uint64_t start = cycle_;
    do {
      step();
    } while (!accepted_ && cycle_ - start < kWatchdog);
    dut_->cmd_valid_i = 0;
  }

  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, fmt);
    std::printf("ERROR cycle %llu: ", static_cast<unsigned long long>(cycle_));
    std::vprintf(fmt, args);
    std::printf("\n");
    va_end(args);
    ++errors_;
  }

 private:
  struct Pending {
    bool valid = false;
    uint64_t data = 0;
  };

  void drive(const Command& cmd) {
    dut_->cmd_valid_i = 1;
    dut_->cmd_op_i = cmd.op;
    dut_->cmd_owner_i = cmd.owner;
    dut_->cmd_slot_i = cmd.slot;
    dut_->cmd_mod_id_i = cmd.mod_id;
    dut_->cmd_both_halves_i = cmd.both_halves;
    dut_->cmd_words_i = cmd.words;
    unsigned forward = 0, half = 0;
    uint64_t src = 0;
    for (int i = 0; i < 3; ++i) {
      forward |= (cmd.forward[i] ? 1u : 0u) << i;
      half |= static_cast<unsigned>(cmd.half[i] & 1) << i;
      src |= static_cast<uint64_t>(cmd.src[i] & 0x7ff) << (11 * i);
    }
    dut_->cmd_forward_i = forward;
    dut_->cmd_half_i = half;
    dut_->cmd_src_i = src;
    dut_->cmd_dest_i = (cmd.dest[0] & 0x7ff) | ((cmd.dest[1] & 0x7ff) << 11);
    watchdog_base_ = cycle_;
  }

  std::unique_ptr<Vtb_mont> dut_;
  std::mt19937_64 rng_;
  Words mem_;
  Pending pipe_[kReadLatency + 1][kBanks];
  double refusal_ = 0.0;
  uint64_t cycle_ = 0;
  uint64_t watchdog_base_ = 0;
  unsigned last_done_ = 0;
  bool last_fault_ = false;
  int last_fault_status_ = 0;
  unsigned done_count_ = 0;
  unsigned faults_seen_ = 0;
  bool accepted_ = false;
  int errors_ = 0;
};

// =============================================================================
// Operands
// =============================================================================

Words random_modulus(std::mt19937_64& rng, int words) {
  Words n(words);
  for (auto& w : n) w = rng();
  while (n[words - 1] == 0) n[words - 1] = rng();
  n[0] |= 1;
  return n;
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
  x[0] -= 1;  // n is odd
  return x;
}

// Region bases spread over both windows, with a random bank offset
struct Layout {
  int n, a, b, c, dest_a, dest_b;
};

Layout random_layout(std::mt19937_64& rng) {
  auto base = [&](int region) { return region * 128 + static_cast<int>(rng() % 4); };
  return {base(0), base(1), base(2), base(3), base(4), base(5)};
}

// =============================================================================
// Checks
// =============================================================================

struct Stats {
  int products = 0;
  int loads = 0;
  std::map<std::string, uint64_t> cycles;  // per size and mode, must not vary
};

Stats g_stats;

void check_constant(Harness& h, const std::string& key, uint64_t cycles) {
  auto it = g_stats.cycles.find(key);
  if (it == g_stats.cycles.end()) {
    g_stats.cycles[key] = cycles;
  } else if (it->second != cycles) {
    h.error("cycle count of %s varies: %llu and %llu", key.c_str(),
            static_cast<unsigned long long>(it->second), static_cast<unsigned long long>(cycles));
  }
}

void check_result(Harness& h, const char* what, int dest, const Words& a, const Words& b,
                  const Words& n) {
  int s = static_cast<int>(n.size());
  Words got = h.read_mem(dest, s);
  Words want = mont_ref(a, b, n);
  if (got != want || !below(got, n)) {
    h.error("%s s=%d\n  N   %s\n  A   %s\n  B   %s\n  exp %s\n  got %s", what, s, hex(n).c_str(),
            hex(a).c_str(), hex(b).c_str(), hex(want).c_str(), hex(got).c_str());
  }
  ++g_stats.products;
}

unsigned slot_bit(int slot) { return 1u << slot; }

Result load_modulus(Harness& h, int slot, int mod_id, const Words& n, int addr, bool both) {
  h.write_mem(addr, n);
  Command cmd;
  cmd.op = kModLoad;
  cmd.slot = slot;
  cmd.mod_id = mod_id;
  cmd.both_halves = both;
  cmd.words = static_cast<int>(n.size());
  cmd.src[0] = addr;
  Result r = h.run(cmd);
  unsigned want = both ? (slot_bit(slot & 1) | slot_bit(2 | (slot & 1))) : slot_bit(slot);
  if (r.fault || r.done_mask != want) {
    h.error("MOD_LOAD slot %d s=%zu: fault %d done %x, expected done %x", slot, n.size(), r.fault,
            r.done_mask, want);
  }
  ++g_stats.loads;
  return r;
}

Result multiply(Harness& h, int slot, int mod_id, const Words& n, const Words& a, const Words& b,
                const Layout& at, const char* mode) {
  h.write_mem(at.a, a);
  h.write_mem(at.b, b);
  Command cmd;
  cmd.op = kMul;
  cmd.slot = slot;
  cmd.mod_id = mod_id;
  cmd.words = static_cast<int>(n.size());
  cmd.src[0] = at.a;
  cmd.src[1] = at.b;
  cmd.dest[0] = at.dest_a;
  Result r = h.run(cmd);
  if (r.fault || r.done_mask != slot_bit(slot)) {
    h.error("MUL %s slot %d s=%zu: fault %d done %x", mode, slot, n.size(), r.fault, r.done_mask);
    return r;
  }
  check_result(h, mode, at.dest_a, a, b, n);
  return r;
}

Result pair(Harness& h, int context, int mod_id, const Words& n, const Words& a, const Words& b,
            const Words& c, const Layout& at) {
  h.write_mem(at.a, a);
  h.write_mem(at.b, b);
  h.write_mem(at.c, c);
  Command cmd;
  cmd.op = kPair;
  cmd.slot = context;
  cmd.mod_id = mod_id;
  cmd.words = static_cast<int>(n.size());
  cmd.src[0] = at.a;
  cmd.src[1] = at.b;
  cmd.src[2] = at.c;
  cmd.dest[0] = at.dest_a;
  cmd.dest[1] = at.dest_b;
  Result r = h.run(cmd);
  unsigned want = slot_bit(context) | slot_bit(2 | context);
  if (r.fault || r.done_mask != want) {
    h.error("PAIR ctx %d s=%zu: fault %d done %x", context, n.size(), r.fault, r.done_mask);
    return r;
  }
  check_result(h, "pair half 0", at.dest_a, a, b, n);
  check_result(h, "pair half 1", at.dest_b, a, c, n);
  return r;
}

// Slots that can hold a modulus of s words
std::vector<int> slots_for(int s) {
  if (s <= 16) return {0, 1, 2, 3};
  if (s <= 32) return {0, 2};
  return {0};
}

// =============================================================================
// Tests
// =============================================================================

void test_sweep(Harness& h, int products) {
  auto& rng = h.rng();
  for (int s = kMinWords; s <= kMaxWords; ++s) {
    Layout at = random_layout(rng);

    // One slot (the full array above 32 words)
    for (int slot : slots_for(s)) {
      Words n = random_modulus(rng, s);
      int mod_id = static_cast<int>(rng() % 4);
      load_modulus(h, slot, mod_id, n, at.n, false);
      for (int i = 0; i < products; ++i) {
        Result r = multiply(h, slot, mod_id, n, random_below(rng, n), random_below(rng, n), at,
                            s > 32 ? "full" : "slot");
        check_constant(h, "mul s=" + std::to_string(s), r.cycles);
      }
    }

    // Two contexts of one half, interleaved
    if (s <= 16) {
      int half = static_cast<int>(rng() % 2);
      Words n0 = random_modulus(rng, s), n1 = random_modulus(rng, s);
      load_modulus(h, 2 * half, 1, n0, at.n, false);
      load_modulus(h, 2 * half + 1, 2, n1, at.n + 64, false);
      for (int i = 0; i < products; ++i) {
        multiply(h, 2 * half, 1, n0, random_below(rng, n0), random_below(rng, n0), at, "ctx0");
        multiply(h, 2 * half + 1, 2, n1, random_below(rng, n1), random_below(rng, n1), at, "ctx1");
      }
    }

    // Pair mode on each usable context
    if (s <= 32) {
      for (int context = 0; context < (s <= 16 ? 2 : 1); ++context) {
        Words n = random_modulus(rng, s);
        load_modulus(h, context, 3, n, at.n, true);
        for (int i = 0; i < products; ++i) {
          Result r = pair(h, context, 3, n, random_below(rng, n), random_below(rng, n),
                          random_below(rng, n), at);
          check_constant(h, "pair s=" + std::to_string(s), r.cycles);
        }
      }
    }
  }
}

void test_edges(Harness& h) {
  auto& rng = h.rng();
  Layout at = random_layout(rng);

  // All-ones moduli
  for (int s : {5, 6, 9, 17}) {
    Words n(s, ~0ull);
    load_modulus(h, 0, 0, n, at.n, false);
    Words zero(s, 0), top = minus_one(n), one(s, 0);
    one[0] = 1;
    multiply(h, 0, 0, n, top, top, at, "all-ones N-1*N-1");
    multiply(h, 0, 0, n, top, zero, at, "all-ones N-1*0");
    multiply(h, 0, 0, n, zero, zero, at, "all-ones 0*0");
    multiply(h, 0, 0, n, one, top, at, "all-ones 1*N-1");
    for (int i = 0; i < 4; ++i) {
      multiply(h, 0, 0, n, random_below(rng, n), random_below(rng, n), at, "all-ones random");
    }
  }

  // Moduli with all-ones words, the smallest and largest moduli of a size
  for (int round = 0; round < 40; ++round) {
    int s = kMinWords + static_cast<int>(rng() % (kMaxWords - kMinWords + 1));
    Words n = random_modulus(rng, s);
    for (auto& w : n) {
      if (rng() % 3 == 0) w = ~0ull;
    }
    if (round % 8 == 1) {
      std::fill(n.begin(), n.end(), 0);
      n[0] = 1;
      n[s - 1] = 1;  // 2^(64(s-1)) + 1
    }
    n[0] |= 1;
    int slot = slots_for(s)[rng() % slots_for(s).size()];
    load_modulus(h, slot, 2, n, at.n, false);
    Words top = minus_one(n), zero(s, 0);
    multiply(h, slot, 2, n, top, top, at, "ones-words N-1*N-1");
    multiply(h, slot, 2, n, zero, top, at, "ones-words 0*N-1");
    multiply(h, slot, 2, n, random_below(rng, n), top, at, "ones-words random");
  }
}

void test_forwarding(Harness& h, uint64_t* lm_cycles) {
  auto& rng = h.rng();
  for (int round = 0; round < 24; ++round) {
    int s = round == 0 ? 4 : kMinWords + static_cast<int>(rng() % (kMaxWords - kMinWords + 1));
    Layout at = random_layout(rng);
    int slot = slots_for(s)[rng() % slots_for(s).size()];
    int half = s > 32 ? 0 : slot >> 1;
    Words n = random_modulus(rng, s);
    load_modulus(h, slot, 1, n, at.n, false);
    Words a = random_below(rng, n), b = random_below(rng, n);
    multiply(h, slot, 1, n, a, b, at, "forward source");
    Words x = mont_ref(a, b, n);

    // Overwrite the stored result so that only the buffer can supply it
    Words stale = random_below(rng, n);
    h.write_mem(at.dest_a, stale);
    Words c = random_below(rng, n);
    h.write_mem(at.b, c);
    Command cmd;
    cmd.op = kMul;
    cmd.slot = slot;
    cmd.mod_id = 1;
    cmd.words = s;
    cmd.forward[0] = true;
    cmd.half[0] = half;
    cmd.src[0] = at.dest_a;
    cmd.src[1] = at.b;
    cmd.dest[0] = at.dest_b;
    Result r = h.run(cmd);
    if (r.fault || r.done_mask != slot_bit(slot)) {
      h.error("forwarded MUL s=%d: fault %d done %x", s, r.fault, r.done_mask);
      continue;
    }
    check_result(h, "forwarded", at.dest_b, x, c, n);
    if (s == 4 && lm_cycles) *lm_cycles = r.cycles;

    // Second operand forwarded, back to back with the one before
    Words y = mont_ref(x, c, n);
    h.write_mem(at.a, a);
    cmd.forward[0] = false;
    cmd.src[0] = at.a;
    cmd.forward[1] = true;
    cmd.half[1] = half;
    cmd.src[1] = at.dest_b;
    cmd.dest[0] = at.dest_a;
    r = h.run(cmd);
    if (r.fault) continue;
    check_result(h, "forwarded second", at.dest_a, a, y, n);
  }

  // Pair results forwarded from each half
  Layout at = random_layout(rng);
  int s = 12;
  Words n = random_modulus(rng, s);
  load_modulus(h, 1, 2, n, at.n, true);
  Words a = random_below(rng, n), b = random_below(rng, n), c = random_below(rng, n);
  pair(h, 1, 2, n, a, b, c, at);
  Words d = random_below(rng, n);
  h.write_mem(at.c, d);
  for (int half = 0; half < 2; ++half) {
    Command cmd;
    cmd.op = kMul;
    cmd.slot = 2 * half + 1;
    cmd.mod_id = 2;
    cmd.words = s;
    cmd.forward[0] = true;
    cmd.half[0] = half;
    cmd.src[1] = at.c;
    cmd.dest[0] = at.dest_a + 4 * 64;
    Result r = h.run(cmd);
    if (r.fault) {
      h.error("pair forward half %d faulted", half);
      continue;
    }
    Words x = mont_ref(a, half ? c : b, n);
    check_result(h, "pair forwarded", at.dest_a + 4 * 64, x, d, n);
  }
}

void test_refusal(Harness& h) {
  auto& rng = h.rng();
  h.set_refusal(0.3);
  for (int round = 0; round < 12; ++round) {
    int s = kMinWords + static_cast<int>(rng() % (kMaxWords - kMinWords + 1));
    Layout at = random_layout(rng);
    int slot = slots_for(s)[rng() % slots_for(s).size()];
    Words n = random_modulus(rng, s);
    load_modulus(h, slot, 0, n, at.n, false);
    multiply(h, slot, 0, n, random_below(rng, n), random_below(rng, n), at, "refused grants");
    if (s <= 32) {
      load_modulus(h, slot & 1, 0, n, at.n, true);
      pair(h, slot & 1, 0, n, random_below(rng, n), random_below(rng, n), random_below(rng, n),
           at);
    }
  }
  h.set_refusal(0.0);
}

void measure(Harness& h, uint64_t lm_cycles) {
  auto& rng = h.rng();
  Layout at = random_layout(rng);
  std::printf("MEASURE L_m s=4 one operand forwarded: %llu cycles (budget 32)\n",
              static_cast<unsigned long long>(lm_cycles));

  std::map<int, uint64_t> product;
  for (int s : {4, 8, 16, 32, 64}) {
    int slot = 0;
    Words n = random_modulus(rng, s);
    load_modulus(h, slot, 0, n, at.n, false);
    Result r = multiply(h, slot, 0, n, random_below(rng, n), random_below(rng, n), at, "measure");
    product[s] = r.cycles;
  }
  std::printf("MEASURE block step s=4 to s=8 (one block, quotient loop and both passes): "
              "%llu cycles (quotient loop budget 21)\n",
              static_cast<unsigned long long>(product[8] - product[4]));
  for (int s : {16, 32, 64}) {
    std::printf("MEASURE product s=%d: %llu cycles\n", s,
                static_cast<unsigned long long>(product[s]));
  }

  // Ladder step at s = 16: one PAIR on each context
  Words n0 = random_modulus(rng, 16), n1 = random_modulus(rng, 16);
  load_modulus(h, 0, 1, n0, at.n, true);
  load_modulus(h, 1, 2, n1, at.n + 64, true);
  uint64_t start = h.cycle();
  pair(h, 0, 1, n0, random_below(rng, n0), random_below(rng, n0), random_below(rng, n0), at);
  pair(h, 1, 2, n1, random_below(rng, n1), random_below(rng, n1), random_below(rng, n1), at);
  std::printf("MEASURE PAIR step s=16 on both contexts: %llu cycles (budget 150 for both)\n",
              static_cast<unsigned long long>(h.cycle() - start));

  // N' is computed after the modulus read
  for (int s : {4, 64}) {
    Words n = random_modulus(rng, s);
    Result r = load_modulus(h, 0, 0, n, at.n, false);
    std::printf("MEASURE MOD_LOAD s=%d (read, N' and done): %llu cycles (N' budget 100)\n", s,
                static_cast<unsigned long long>(r.cycles));
  }
}

// =============================================================================
// Faults, clear and halt
// =============================================================================

void expect_fault(Harness& h, const Command& cmd, const char* what, int dest_check = -1,
                  int dest_words = 0) {
  Words before;
  if (dest_check >= 0) before = h.read_mem(dest_check, dest_words);
  Result r = h.run(cmd);
  if (!r.fault || r.fault_status != kFaultSlotOwner || r.done_mask) {
    h.error("%s: expected ST_SLOT_OWNER fault, got fault %d status %x done %x", what, r.fault,
            r.fault_status, r.done_mask);
  }
  for (int i = 0; i < 4; ++i) h.step();
  if (dest_check >= 0 && h.read_mem(dest_check, dest_words) != before) {
    h.error("%s: dropped command wrote its destination", what);
  }
}

void test_faults(Harness& h) {
  auto& rng = h.rng();
  Layout at = random_layout(rng);
  int s = 8;
  Words n = random_modulus(rng, s);
  Words a = random_below(rng, n), b = random_below(rng, n);
  h.write_mem(at.a, a);
  h.write_mem(at.b, b);
  h.write_mem(at.dest_a, random_below(rng, n));

  Command mul;
  mul.op = kMul;
  mul.words = s;
  mul.src[0] = at.a;
  mul.src[1] = at.b;
  mul.dest[0] = at.dest_a;

  // Nothing loaded after reset
  mul.slot = 3;
  expect_fault(h, mul, "unloaded slot", at.dest_a, s);

  // Owner map: slot 1 belongs to the curve sequencer
  h.set_owner_map(0b0010);
  load_modulus(h, 0, 1, n, at.n, false);
  Command load;
  load.op = kModLoad;
  load.slot = 1;
  load.mod_id = 1;
  load.words = s;
  load.src[0] = at.n;
  expect_fault(h, load, "MOD_LOAD by the wrong owner");
  load.owner = kOwnEcc;
  if (h.run(load).fault) h.error("MOD_LOAD by the owner faulted");
  mul.slot = 1;
  mul.mod_id = 1;
  mul.owner = kOwnMexp;
  expect_fault(h, mul, "MUL by the wrong owner", at.dest_a, s);
  mul.owner = kOwnEcc;
  if (h.run(mul).fault) h.error("MUL by the owner faulted");
  check_result(h, "owned slot", at.dest_a, a, b, n);
  h.set_owner_map(0);

  // Modulus identifier and size
  mul.owner = kOwnMexp;
  mul.slot = 0;
  mul.mod_id = 2;
  expect_fault(h, mul, "wrong modulus identifier", at.dest_a, s);
  mul.mod_id = 1;
  mul.words = 9;
  expect_fault(h, mul, "size differs from the loaded modulus", at.dest_a, s);
  mul.words = s;

  Command bad = load;
  bad.owner = kOwnMexp;
  for (auto [slot, words] : {std::pair{1, 20}, {3, 17}, {2, 33}, {0, 2}, {0, 65}, {1, 64}}) {
    bad.slot = slot;
    bad.words = words;
    expect_fault(h, bad, "size does not fit the slot");
  }
  Command pair_cmd;
  pair_cmd.op = kPair;
  pair_cmd.slot = 0;
  pair_cmd.mod_id = 1;
  pair_cmd.words = s;
  pair_cmd.src[0] = at.a;
  pair_cmd.src[1] = at.b;
  pair_cmd.src[2] = at.b;
  pair_cmd.dest[0] = at.dest_a;
  pair_cmd.dest[1] = at.dest_b;
  expect_fault(h, pair_cmd, "PAIR with one half unloaded", at.dest_a, s);

  // A wider modulus takes over the context beside it
  Words n8 = random_modulus(rng, 8), n20 = random_modulus(rng, 20);
  load_modulus(h, 1, 1, n8, at.n, false);
  load_modulus(h, 0, 1, n20, at.n + 64, false);
  mul.slot = 1;
  mul.mod_id = 1;
  mul.words = 8;
  expect_fault(h, mul, "context overwritten by a wider modulus", at.dest_a, 8);

  // CLEAR wipes contexts and result buffers
  load_modulus(h, 2, 1, n, at.n, false);
  mul.slot = 2;
  mul.words = s;
  if (h.run(mul).fault) h.error("MUL before CLEAR faulted");
  Command clear;
  clear.op = kClear;
  Result r = h.run(clear);
  if (r.fault || r.done_mask != 0xf) h.error("CLEAR done %x fault %d", r.done_mask, r.fault);
  expect_fault(h, mul, "MUL after CLEAR", at.dest_a, s);
  load_modulus(h, 2, 1, n, at.n, false);
  Command forwarded = mul;
  forwarded.forward[0] = true;
  forwarded.half[0] = 1;
  h.write_mem(at.dest_a, random_below(rng, n));
  r = h.run(forwarded);
  if (r.fault) h.error("forwarded MUL after CLEAR faulted");
  check_result(h, "cleared buffer", at.dest_a, Words(s, 0), b, n);

  // Halt in the middle of the largest product
  Words n64 = random_modulus(rng, 64);
  load_modulus(h, 0, 3, n64, at.n, false);
  h.write_mem(at.a, random_below(rng, n64));
  h.write_mem(at.b, random_below(rng, n64));
  Command big;
  big.op = kMul;
  big.mod_id = 3;
  big.words = 64;
  big.src[0] = at.a;
  big.src[1] = at.b;
  big.dest[0] = at.dest_a;
  unsigned done_before = h.done_count();
  h.launch(big);
  for (int i = 0; i < 300; ++i) h.step();
  h.set_halt(true);
  uint64_t halt_at = h.cycle();
  while (!h.idle() && h.cycle() - halt_at < kHaltBound) h.step();
  uint64_t halt_cycles = h.cycle() - halt_at;
  for (int i = 0; i < 5; ++i) h.step();
  h.set_halt(false);
  for (int i = 0; i < 1500; ++i) h.step();
  if (halt_cycles >= kHaltBound) h.error("halt: not idle within %llu cycles",
                                         static_cast<unsigned long long>(kHaltBound));
  if (h.done_count() != done_before) h.error("halted product still pulsed done");
  std::printf("MEASURE halt to idle: %llu cycles (bound %llu)\n",
              static_cast<unsigned long long>(halt_cycles),
              static_cast<unsigned long long>(kHaltBound));
  expect_fault(h, big, "MUL after halt");
  load_modulus(h, 0, 3, n64, at.n, false);
  Words x = random_below(rng, n64), y = random_below(rng, n64);
  multiply(h, 0, 3, n64, x, y, at, "after halt");
}

}  // namespace

// =============================================================================
// Main
// =============================================================================

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* seed_arg = Verilated::commandArgsPlusMatch("seed=");
  uint64_t seed = 1;
  if (seed_arg && *seed_arg) seed = std::strtoull(seed_arg + 6, nullptr, 0);
  const char* products_arg = Verilated::commandArgsPlusMatch("products=");
  int products = 2;
  if (products_arg && *products_arg) products = std::atoi(products_arg + 10);
  bool faults = Verilated::commandArgsPlusMatch("pri_mont_expect_fault")[0] != '\0';
  std::string name = faults ? "test-pri_mont faults" : "test-pri_mont";
  std::printf("seed %llu, %d products per size and mode\n", static_cast<unsigned long long>(seed),
              products);

  g_ctx = BN_CTX_new();
  Harness h(seed);
  if (faults) {
    test_faults(h);
  } else {
    uint64_t lm = 0;
    test_sweep(h, products);
    test_edges(h);
    test_forwarding(h, &lm);
    test_refusal(h);
    measure(h, lm);
  }
  if (!faults && h.faults_seen()) h.error("%u unexpected faults", h.faults_seen());
  std::printf("%d products and %d modulus loads checked in %llu cycles\n", g_stats.products,
              g_stats.loads, static_cast<unsigned long long>(h.cycle()));
  BN_CTX_free(g_ctx);
  if (h.errors()) {
    std::printf("FAIL %s: %d errors\n", name.c_str(), h.errors());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
