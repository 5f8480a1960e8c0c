// =============================================================================
// tb_malu.cpp : pri_malu unit testbench against OpenSSL BIGNUM
// =============================================================================

#include <openssl/bn.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_malu.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr int kOpmemWords = 2048;
constexpr int kLanes = 4;
constexpr int kReadLatency = 2;
constexpr int kMinWords = 3;
constexpr int kMaxWords = 64;
constexpr uint64_t kCommandTimeout = 4000;  // cycles from issue to done
constexpr int kLatencyBudget = 7;           // L_a at s = 4
constexpr int kHaltIdleCycles = 40;         // zeroize sweep of both modulus copies
constexpr uint64_t kDefaultSeed = 0x6d616c75;

enum Op : uint8_t {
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

const char *op_name(int op) {
  static const char *names[] = {"LOAD_MOD", "ADD",    "SUB",  "ADD_SUB", "SUB_SUB", "CMP",
                                "HALVE",    "SELECT", "ZERO", "IMM",     "COPY"};
  return names[op];
}

// Memory layout: two modulus regions, then 64-word slots for operands
constexpr int kModRegion[2] = {0, 64};
constexpr int kFirstSlot = 128;
constexpr int kSlotWords = kMaxWords + 4;
constexpr int kSlots = (kOpmemWords - kFirstSlot) / kSlotWords;

using Words = std::vector<uint64_t>;

// =============================================================================
// BIGNUM helpers
// =============================================================================

struct BnDeleter {
  void operator()(BIGNUM *bn) const { BN_free(bn); }
};
using Bn = std::unique_ptr<BIGNUM, BnDeleter>;

Bn bn_new() { return Bn(BN_new()); }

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
    fprintf(stderr, "FAIL test-pri_malu: value does not fit %d words\n", count);
    exit(1);
  }
  Words words(count, 0);
  for (int i = 0; i < count; i++) {
    for (int b = 0; b < 8; b++) words[i] |= uint64_t(bytes[i * 8 + b]) << (8 * b);
  }
  return words;
}

Bn bn_copy(const BIGNUM *bn) { return Bn(BN_dup(bn)); }

// =============================================================================
// Testbench
// =============================================================================

struct Command {
  int op = kAdd;
  int context = 0;
  int words = kMinWords;
  int src_a = 0;
  int src_b = 0;
  int src_c = 0;
  int dest = 0;
  bool select = false;
  int imm_index = 0;
  uint64_t imm_value = 0;
};

struct Expected {
  Command cmd;
  bool writes = false;
  Words result;
  bool zero = false;
  bool odd = false;
  bool less = false;
  bool equal = false;
  uint64_t issue_cycle = 0;
};

struct Bench {
  VerilatedContext *context;
  Vtb_malu *top;
  std::mt19937_64 rng;
  uint64_t mem[kOpmemWords] = {};
  bool pipe_valid[kReadLatency][kLanes] = {};
  uint64_t pipe_data[kReadLatency][kLanes] = {};
  uint64_t cycle = 0;
  double deny_rate = 0.0;
  std::deque<Expected> pending;
  Bn modulus[2];
  int modulus_words[2] = {0, 0};
  int checks = 0;
  int commands = 0;
  bool halting = false;
  uint64_t last_latency = 0;
  std::string failure;

  Bench(VerilatedContext *ctx, uint64_t seed) : context(ctx), top(new Vtb_malu(ctx)), rng(seed) {}
  ~Bench() {
    top->final();
    delete top;
  }

  void fail(const std::string &reason) {
    if (failure.empty()) failure = reason;
  }

  static uint64_t get_word(const VlWide<8> &wide, int lane) {
    return uint64_t(wide[2 * lane]) | (uint64_t(wide[2 * lane + 1]) << 32);
  }
  static void set_word(VlWide<8> &wide, int lane, uint64_t value) {
    wide[2 * lane] = uint32_t(value);
    wide[2 * lane + 1] = uint32_t(value >> 32);
  }

  // One clock cycle: present read data, settle, grant, perform, clock
  void step() {
    top->rvalid_i = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      if (pipe_valid[kReadLatency - 1][lane]) top->rvalid_i |= 1u << lane;
      set_word(top->rdata_i, lane, pipe_data[kReadLatency - 1][lane]);
    }
    top->gnt_i = 0;
    top->eval();

    std::uniform_real_distribution<double> coin(0.0, 1.0);
    uint32_t grant = 0;
    // The operand memory is in reset with the unit and grants nothing
    for (int lane = 0; lane < kLanes && top->rst_ni; lane++) {
      if (((top->req_valid_o >> lane) & 1) && !(coin(rng) < deny_rate)) grant |= 1u << lane;
    }
    top->gnt_i = grant;
    top->eval();

    bool new_valid[kLanes] = {};
    uint64_t new_data[kLanes] = {};
    for (int lane = 0; lane < kLanes; lane++) {
      if (!((top->req_valid_o >> lane) & 1)) continue;
      int addr = int((top->req_addr_o >> (11 * lane)) & 0x7ff);
      if (!((grant >> lane) & 1)) continue;
      if ((addr & 3) != lane) fail("lane " + std::to_string(lane) + " addressed another bank");
      if ((top->req_write_o >> lane) & 1) {
        check_write(addr);
        mem[addr] = get_word(top->req_wdata_o, lane);
      } else {
        new_valid[lane] = true;
        new_data[lane] = mem[addr];
      }
    }
    for (int stage = kReadLatency - 1; stage > 0; stage--) {
      for (int lane = 0; lane < kLanes; lane++) {
        pipe_valid[stage][lane] = pipe_valid[stage - 1][lane];
        pipe_data[stage][lane] = pipe_data[stage - 1][lane];
      }
    }
    for (int lane = 0; lane < kLanes; lane++) {
      pipe_valid[0][lane] = new_valid[lane];
      pipe_data[0][lane] = new_data[lane];
    }

    if (top->rst_ni && !top->state_ok_o) fail("complement state copy mismatch");

    top->clk_i = 1;
    top->eval();
    top->clk_i = 0;
    top->eval();
    context->timeInc(1);
    cycle++;
    if (context->gotError()) fail("assertion failed in the design");

    if (top->done_valid_o) retire();
    if (!pending.empty() && cycle - pending.front().issue_cycle > kCommandTimeout) {
      fail(std::string("watchdog: ") + op_name(pending.front().cmd.op) + " at s = " +
           std::to_string(pending.front().cmd.words) + " not done within " +
           std::to_string(kCommandTimeout) + " cycles");
      pending.clear();
    }
  }

  // Every write must land in the destination of a command in flight
  void check_write(int addr) {
    for (const Expected &entry : pending) {
      if (entry.writes && addr >= entry.cmd.dest && addr < entry.cmd.dest + entry.cmd.words) return;
    }
    fail("write to " + std::to_string(addr) + " outside every destination in flight");
  }

  void retire() {
    if (halting) {
      fail("done pulsed during halt");
      return;
    }
    if (pending.empty()) {
      fail("done without a command");
      return;
    }
    Expected entry = pending.front();
    pending.pop_front();
    last_latency = cycle - entry.issue_cycle;
    const Command &cmd = entry.cmd;
    std::string where = std::string(op_name(cmd.op)) + " s = " + std::to_string(cmd.words);
    bool zero = top->done_zero_o, odd = top->done_odd_o;
    bool less = top->done_less_o, equal = top->done_equal_o;
    if (zero != entry.zero || odd != entry.odd || less != entry.less || equal != entry.equal) {
      char text[160];
      snprintf(text, sizeof text, "%s flags zero %d odd %d less %d equal %d, expected %d %d %d %d",
               where.c_str(), zero, odd, less, equal, entry.zero, entry.odd, entry.less,
               entry.equal);
      fail(text);
    }
    checks++;
    if (entry.writes) {
      for (int i = 0; i < cmd.words; i++) {
        if (mem[cmd.dest + i] != entry.result[i]) {
          char text[160];
          snprintf(text, sizeof text, "%s word %d is %016llx, expected %016llx", where.c_str(), i,
                   (unsigned long long)mem[cmd.dest + i], (unsigned long long)entry.result[i]);
          fail(text);
          break;
        }
      }
      checks++;
    }
  }

  void reset() {
    top->clk_i = 0;
    top->rst_ni = 0;
    top->cmd_valid_i = 0;
    top->halt_i = 0;
    for (int i = 0; i < 4; i++) step();
    top->rst_ni = 1;
    step();
  }

  Words read_words(int addr, int count) const {
    return Words(mem + addr, mem + addr + count);
  }
  void write_words(int addr, const Words &words) {
    for (size_t i = 0; i < words.size(); i++) mem[addr + i] = words[i];
  }

  // Reference result of a command, from the memory as the issuer sees it
  Expected reference(const Command &cmd) {
    Expected entry;
    entry.cmd = cmd;
    int s = cmd.words;
    Bn a = bn_from_words(read_words(cmd.src_a, s));
    Bn b = bn_from_words(read_words(cmd.src_b, s));
    Bn c = bn_from_words(read_words(cmd.src_c, s));
    const BIGNUM *n = modulus[cmd.context].get();
    BN_CTX *bn_ctx = BN_CTX_new();
    Bn result = bn_new();
    entry.writes = true;
    switch (cmd.op) {
      case kLoadMod:
        entry.writes = false;
        break;
      case kAdd:
        BN_mod_add(result.get(), a.get(), b.get(), n, bn_ctx);
        break;
      case kSub:
        BN_mod_sub(result.get(), a.get(), b.get(), n, bn_ctx);
        break;
      case kAddSub: {
        Bn sum = bn_new();
        BN_add(sum.get(), a.get(), b.get());
        BN_sub(sum.get(), sum.get(), c.get());
        BN_nnmod(result.get(), sum.get(), n, bn_ctx);
        break;
      }
      case kSubSub: {
        Bn sum = bn_new();
        BN_sub(sum.get(), a.get(), b.get());
        BN_sub(sum.get(), sum.get(), c.get());
        BN_nnmod(result.get(), sum.get(), n, bn_ctx);
        break;
      }
      case kCmp:
        entry.writes = false;
        entry.less = BN_cmp(a.get(), b.get()) < 0;
        entry.equal = BN_cmp(a.get(), b.get()) == 0;
        break;
      case kHalve: {
        // A zeroized modulus copy halves as (a + a0 * 0) / 2
        if (BN_is_zero(n)) {
          BN_rshift1(result.get(), a.get());
          break;
        }
        Bn two = bn_new(), inverse = bn_new();
        BN_set_word(two.get(), 2);
        BN_mod_inverse(inverse.get(), two.get(), n, bn_ctx);
        BN_mod_mul(result.get(), a.get(), inverse.get(), n, bn_ctx);
        break;
      }
      case kSelect:
        result = bn_copy(cmd.select ? b.get() : a.get());
        break;
      case kZero:
        entry.writes = false;
        entry.zero = BN_is_zero(a.get());
        entry.odd = BN_is_odd(a.get());
        break;
      case kImm:
        BN_set_word(result.get(), 0);
        {
          Words words(s, 0);
          words[cmd.imm_index] = cmd.imm_value;
          result = bn_from_words(words);
        }
        break;
      case kCopy:
        result = bn_copy(a.get());
        break;
    }
    BN_CTX_free(bn_ctx);
    if (entry.writes) entry.result = bn_to_words(result.get(), s);
    return entry;
  }

  void drive(const Command &cmd) {
    top->cmd_op_i = cmd.op;
    top->cmd_context_i = cmd.context;
    top->cmd_words_i = cmd.words;
    top->cmd_src_a_i = cmd.src_a;
    top->cmd_src_b_i = cmd.src_b;
    top->cmd_src_c_i = cmd.src_c;
    top->cmd_dest_i = cmd.dest;
    top->cmd_select_i = cmd.select;
    top->cmd_imm_index_i = cmd.imm_index;
    top->cmd_imm_value_i = cmd.imm_value;
  }

  // Present a command until accepted, then record its expected result
  void issue(const Command &cmd) {
    Expected entry = reference(cmd);
    drive(cmd);
    top->cmd_valid_i = 1;
    uint64_t start = cycle;
    while (true) {
      top->eval();
      bool accepted = top->cmd_ready_o;
      if (accepted) {
        entry.issue_cycle = cycle;
        pending.push_back(entry);
        if (cmd.op == kLoadMod) {
          modulus_words[cmd.context] = cmd.words;
        }
        step();
        break;
      }
      step();
      if (cycle - start > kCommandTimeout) {
        fail("watchdog: command not accepted");
        break;
      }
    }
    top->cmd_valid_i = 0;
    commands++;
  }

  bool drain() {
    uint64_t start = cycle;
    while (!pending.empty() || !top->idle_o) {
      step();
      if (cycle - start > kCommandTimeout) {
        fail("watchdog: unit not idle");
        return false;
      }
    }
    return true;
  }

  // ===========================================================================
  // Operands
  // ===========================================================================

  Words random_words(int count) {
    Words words(count);
    for (auto &word : words) word = rng();
    return words;
  }

  Bn random_below(const BIGNUM *bound, int s) {
    Bn value = bn_from_words(random_words(s));
    BN_CTX *bn_ctx = BN_CTX_new();
    BN_nnmod(value.get(), value.get(), bound, bn_ctx);
    BN_CTX_free(bn_ctx);
    return value;
  }

  // Moduli of s words: random with the top bit set, all-ones words, a short
  // one that leaves 2N inside s words, and one with all-ones low words
  Bn make_modulus(int kind, int s) {
    Words words = random_words(s);
    switch (kind) {
      case 0:
        words[s - 1] |= 1ull << 63;
        break;
      case 1:
        for (auto &word : words) word = ~0ull;
        break;
      case 2:
        words[s - 1] = (words[s - 1] >> 40) | 1;
        break;
      default:
        for (int i = 0; i < s - 1; i++) words[i] = ~0ull;
        words[s - 1] |= 1ull << 63;
        break;
    }
    words[0] |= 1;
    return bn_from_words(words);
  }

  // Edge operands below N
  std::vector<Bn> edge_operands(const BIGNUM *n, int s) {
    std::vector<Bn> values;
    Bn one = bn_new();
    BN_one(one.get());
    values.push_back(bn_new());
    BN_zero(values.back().get());
    values.push_back(bn_copy(one.get()));
    Bn top = bn_new();
    BN_sub(top.get(), n, one.get());
    values.push_back(bn_copy(top.get()));
    Bn half = bn_new();
    BN_rshift1(half.get(), n);
    values.push_back(bn_copy(half.get()));
    Words alternate(s, 0);
    for (int i = 0; i < s; i += 2) alternate[i] = ~0ull;
    Bn pattern = bn_from_words(alternate);
    BN_CTX *bn_ctx = BN_CTX_new();
    BN_nnmod(pattern.get(), pattern.get(), n, bn_ctx);
    BN_CTX_free(bn_ctx);
    values.push_back(std::move(pattern));
    values.push_back(random_below(n, s));
    values.push_back(random_below(n, s));
    return values;
  }

  // Plain operands for the non-modular commands: all-ones words included
  std::vector<Words> plain_operands(int s) {
    std::vector<Words> values;
    values.push_back(Words(s, 0));
    Words one(s, 0);
    one[0] = 1;
    values.push_back(one);
    values.push_back(Words(s, ~0ull));
    Words high(s, 0);
    high[s - 1] = 1ull << 63;
    values.push_back(high);
    Words alternate(s, 0);
    for (int i = 1; i < s; i += 2) alternate[i] = ~0ull;
    values.push_back(alternate);
    values.push_back(random_words(s));
    Words near = values.back();
    near[0] ^= 1;
    values.push_back(near);
    return values;
  }
};

// =============================================================================
// Test passes
// =============================================================================

struct Slots {
  int next = 0;
  int take() {
    int slot = kFirstSlot + (next % kSlots) * kSlotWords;
    next++;
    return slot;
  }
};

void load_modulus(Bench &bench, int context, const BIGNUM *n, int s) {
  bench.write_words(kModRegion[context], bn_to_words(n, s));
  bench.modulus[context] = bn_copy(n);
  Command cmd;
  cmd.op = kLoadMod;
  cmd.context = context;
  cmd.words = s;
  cmd.src_a = kModRegion[context];
  bench.issue(cmd);
}

// Place operands and issue one command, back to back with the previous ones
void run_command(Bench &bench, Slots &slots, int op, int context, int s, const Words &a,
                 const Words &b, const Words &c, bool in_place) {
  Command cmd;
  cmd.op = op;
  cmd.context = context;
  cmd.words = s;
  // Sources start on any word, destinations on a four-word boundary
  cmd.src_a = slots.take();
  cmd.src_b = slots.take() + int(bench.rng() % 4);
  cmd.src_c = slots.take() + int(bench.rng() % 4);
  cmd.dest = in_place ? cmd.src_a : slots.take();
  if (!in_place) cmd.src_a += int(bench.rng() % 4);
  cmd.select = (bench.rng() & 1) != 0;
  cmd.imm_index = int(bench.rng() % uint64_t(s));
  cmd.imm_value = (bench.rng() & 1) ? 1 : bench.rng();
  bench.write_words(cmd.src_a, a);
  bench.write_words(cmd.src_b, b);
  bench.write_words(cmd.src_c, c);
  if (!in_place) bench.write_words(cmd.dest, bench.random_words(s));
  bench.issue(cmd);
}

bool is_modular(int op) {
  return op == kAdd || op == kSub || op == kAddSub || op == kSubSub || op == kHalve;
}

// Every command at every size with edge operands, back to back, with and
// without lanes denied by a higher-priority requester
void sweep(Bench &bench) {
  Slots slots;
  for (int s = kMinWords; s <= kMaxWords; s++) {
    int kind = s % 4;
    Bn n0 = bench.make_modulus(kind, s);
    Bn n1 = bench.make_modulus((kind + 1) % 4, s);
    bench.deny_rate = (s % 2) ? 0.3 : 0.0;
    load_modulus(bench, 0, n0.get(), s);
    load_modulus(bench, 1, n1.get(), s);
    for (int context = 0; context < 2; context++) {
      const BIGNUM *n = bench.modulus[context].get();
      std::vector<Bn> edges = bench.edge_operands(n, s);
      std::vector<Words> edge_words;
      for (auto &edge : edges) edge_words.push_back(bn_to_words(edge.get(), s));
      std::vector<Words> plain = bench.plain_operands(s);
      size_t count = edge_words.size();
      for (int op = kAdd; op <= kCopy; op++) {
        const std::vector<Words> &pool = is_modular(op) ? edge_words : plain;
        size_t size = pool.size();
        if (op == kAddSub || op == kSubSub) {
          for (size_t i = 0; i < count; i++) {
            for (size_t j = 0; j < count; j++) {
              size_t k = (i * 3 + j * 5 + size_t(s)) % count;
              run_command(bench, slots, op, context, s, pool[i], pool[j], pool[k], false);
              run_command(bench, slots, op, context, s, pool[i], pool[j], pool[j], (i + j) % 3 == 0);
            }
          }
        } else {
          for (size_t i = 0; i < size; i++) {
            for (size_t j = 0; j < size; j++) {
              if (op == kImm && j > 1) break;
              run_command(bench, slots, op, context, s, pool[i], pool[j], pool[(i + j) % size],
                          (i + j) % 4 == 0);
            }
          }
        }
        if (!bench.failure.empty()) return;
      }
    }
    bench.drain();
    if (!bench.failure.empty()) return;
  }
}

// Latency of an isolated command, with every lane granted, must not depend
// on the operand values
void latency(Bench &bench) {
  Slots slots;
  bench.deny_rate = 0.0;
  bench.drain();
  for (int s : {3, 4, 5, 8, 9, 16, 17, 33, 64}) {
    Bn n = bench.make_modulus(0, s);
    load_modulus(bench, 0, n.get(), s);
    bench.drain();
    std::vector<Bn> edges = bench.edge_operands(n.get(), s);
    for (int op = kAdd; op <= kCopy; op++) {
      std::map<uint64_t, int> seen;
      for (size_t i = 0; i < edges.size(); i++) {
        Words a = bn_to_words(edges[i].get(), s);
        Words b = bn_to_words(edges[(i + 3) % edges.size()].get(), s);
        Words c = bn_to_words(edges[(i + 5) % edges.size()].get(), s);
        run_command(bench, slots, op, 0, s, a, b, c, false);
        bench.drain();
        seen[bench.last_latency]++;
      }
      if (seen.size() != 1) {
        bench.fail(std::string("latency of ") + op_name(op) + " at s = " + std::to_string(s) +
                   " depends on the operands");
      }
      uint64_t cycles = seen.begin()->first;
      if (s == 4) {
        printf("MEASURE pri_malu L_a s=4 %-8s %llu cycles (budget %d)%s\n", op_name(op),
               (unsigned long long)cycles, kLatencyBudget,
               cycles > uint64_t(kLatencyBudget) ? " over budget" : "");
      } else if ((s == 16 || s == 64) && (op == kAddSub || op == kHalve || op == kCopy)) {
        printf("MEASURE pri_malu s=%d %-8s %llu cycles\n", s, op_name(op),
               (unsigned long long)cycles);
      }
    }
  }
}

// Holds halt for at least four cycles and until the unit is idle
void halt_until_idle(Bench &bench) {
  bench.halting = true;
  bench.top->halt_i = 1;
  int waited = 0;
  while (!bench.top->idle_o || waited < 4) {
    bench.step();
    if (++waited > kHaltIdleCycles) {
      bench.fail("not idle within " + std::to_string(kHaltIdleCycles) + " cycles of halt");
      break;
    }
  }
  bench.top->halt_i = 0;
  bench.step();
  bench.halting = false;
}

// Halt in the middle of a stream: no done for dropped commands, idle soon
// after, and the unit works again once the modulus is reloaded
void halt(Bench &bench) {
  Slots slots;
  for (int s : {4, 17, 64}) {
    for (int delay : {0, 1, 2, 3, 5, 8, 13}) {
      bench.deny_rate = 0.2;
      Bn n = bench.make_modulus(0, s);
      load_modulus(bench, 0, n.get(), s);
      bench.drain();
      std::vector<Bn> edges = bench.edge_operands(n.get(), s);
      Words a = bn_to_words(edges[5].get(), s);
      Words b = bn_to_words(edges[6].get(), s);
      run_command(bench, slots, kAddSub, 0, s, a, b, a, false);
      for (int i = 0; i < delay; i++) bench.step();
      bench.pending.clear();
      halt_until_idle(bench);
      for (int i = 0; i < 4; i++) bench.step();
      load_modulus(bench, 0, n.get(), s);
      run_command(bench, slots, kSub, 0, s, a, b, a, false);
      bench.drain();
      if (!bench.failure.empty()) return;
    }
  }
}

// A halt zeroizes both modulus copies: a halving on either context without
// a reload must behave as if N were zero
void zeroize(Bench &bench) {
  Slots slots;
  for (int s : {4, 9, 64}) {
    bench.deny_rate = 0.2;
    Bn n0 = bench.make_modulus(0, s);
    Bn n1 = bench.make_modulus(3, s);
    load_modulus(bench, 0, n0.get(), s);
    load_modulus(bench, 1, n1.get(), s);
    Words odd = bench.random_words(s);
    odd[0] |= 1;
    odd[s - 1] >>= 1;
    run_command(bench, slots, kHalve, 0, s, odd, odd, odd, false);
    bench.drain();
    halt_until_idle(bench);
    for (int context = 0; context < 2; context++) {
      BN_zero(bench.modulus[context].get());
      run_command(bench, slots, kHalve, context, s, odd, odd, odd, false);
    }
    bench.drain();
    if (!bench.failure.empty()) return;
  }
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  uint64_t seed = kDefaultSeed;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6), nullptr, 0);
  }
  printf("pri_malu testbench, seed 0x%llx\n", (unsigned long long)seed);

  Bench bench(context.get(), seed);
  bench.reset();
  sweep(bench);
  if (bench.failure.empty()) latency(bench);
  if (bench.failure.empty()) halt(bench);
  if (bench.failure.empty()) zeroize(bench);
  if (bench.failure.empty()) bench.drain();

  printf("%d commands, %d checks, %llu cycles\n", bench.commands, bench.checks,
         (unsigned long long)bench.cycle);
  if (!bench.failure.empty()) {
    printf("FAIL test-pri_malu: %s\n", bench.failure.c_str());
    return 1;
  }
  printf("PASS test-pri_malu\n");
  return 0;
}
