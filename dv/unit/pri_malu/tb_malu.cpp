// =============================================================================
// tb_malu.cpp : pri_malu unit testbench against OpenSSL BIGNUM
// =============================================================================

#include <openssl/bn.h>

#include <algorithm>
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
  int owner = 0;
  int seq = 0;
  bool chain[3] = {false, false, false};
  bool pick[3] = {false, false, false};
  uint8_t candidate[3][2] = {};
};

// Tags as chain_tag_t packs them: owner, producer, sequence number
constexpr int kProducerAlu = 4;
constexpr int kStoreWords = 16;
constexpr uint8_t kStatusSlotOwner = 0x4b;
constexpr uint8_t kStatusParity = 0x42;

uint8_t make_tag(int owner, int producer, int seq) {
  return uint8_t((owner << 7) | (producer << 4) | (seq & 15));
}
int tag_producer(uint8_t tag) { return (tag >> 4) & 7; }
int tag_seq(uint8_t tag) { return tag & 15; }
int tag_owner(uint8_t tag) { return tag >> 7; }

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

// A product of the array as the ALU sees it: a tag that runs, is selected
// in its last cycle and is then readable from the slot's store
struct ArraySlot {
  bool stored_valid = false;
  uint8_t stored_tag = 0;
  Words stored;
  bool running = false;
  uint8_t running_tag = 0;
  uint64_t last_at = 0;
  Words next;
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
  // Chain state
  ArraySlot slot[4];
  std::map<uint8_t, Words> alu_value;      // every ALU result by tag
  std::map<uint8_t, uint64_t> alu_last;    // cycle of its last select
  uint64_t first_array_read = 0;           // cycle of the first array row read
  bool expect_fault = false;
  uint8_t fault_status = 0;
  int faults = 0;
  uint64_t halt_cycle = 0;
  bool corrupt_row = false;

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

  template <std::size_t N>
  static void set_wide(VlWide<N> &wide, int word, uint64_t value) {
    wide[2 * word] = uint32_t(value);
    wide[2 * word + 1] = uint32_t(value >> 32);
  }
  static int parity(uint64_t word) { return __builtin_parityll(word); }

  // The array's status as registers show it in this cycle
  void drive_array() {
    top->mont_last_i = 0;
    top->mont_stored_valid_i = 0;
    top->mont_running_valid_i = 0;
    top->mont_waiting_valid_i = 0;
    top->mont_stored_tag_i = 0;
    top->mont_running_tag_i = 0;
    top->mont_waiting_tag_i = 0;
    for (int k = 0; k < 4; k++) {
      const ArraySlot &model = slot[k];
      if (model.stored_valid) {
        top->mont_stored_valid_i |= 1u << k;
        top->mont_stored_tag_i |= uint32_t(model.stored_tag) << (8 * k);
      }
      if (model.running) {
        top->mont_running_valid_i |= 1u << k;
        top->mont_running_tag_i |= uint32_t(model.running_tag) << (8 * k);
        if (cycle == model.last_at) top->mont_last_i |= 1u << k;
      }
    }
  }

  // Rows of the array's stores, answered in the cycle of the request from
  // what the stores held at the start of the cycle
  void answer_array_reads() {
    for (int j = 0; j < 3; j++) {
      if (!((top->mont_read_valid_o >> j) & 1)) continue;
      int k = (top->mont_read_store_o >> (2 * j)) & 3;
      int row = (top->mont_read_row_o >> (4 * j)) & 15;
      if (!slot[k].stored_valid) {
        fail("chained read of slot " + std::to_string(k) + " before its result is stored");
        continue;
      }
      if (first_array_read == 0) first_array_read = cycle;
      for (int b = 0; b < kLanes; b++) {
        uint64_t word = 0;
        size_t index = size_t(row * kLanes + b);
        if (index < slot[k].stored.size()) word = slot[k].stored[index];
        int bit = parity(word);
        if (corrupt_row && row == 0 && b == 0) bit ^= 1;
        set_wide(top->mont_row_data_i, j * kLanes + b, word);
        if (bit) {
          top->mont_row_parity_i |= 1u << (j * kLanes + b);
        } else {
          top->mont_row_parity_i &= ~(1u << (j * kLanes + b));
        }
      }
    }
  }

  void clock_array() {
    for (auto &model : slot) {
      if (model.running && cycle == model.last_at) {
        model.running = false;
        model.stored_valid = true;
        model.stored_tag = model.running_tag;
        model.stored = model.next;
      }
    }
  }

  // A product of the given tag and value whose last row is selected after
  // delay cycles; the slot's previous result is gone from then
  void produce(int k, uint8_t tag, const Words &value, int delay) {
    slot[k].running = true;
    slot[k].running_tag = tag;
    slot[k].last_at = cycle + uint64_t(delay);
    slot[k].next = value;
  }

  // One clock cycle: present read data, settle, grant, perform, clock
  void step() {
    drive_array();
    top->rvalid_i = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      if (pipe_valid[kReadLatency - 1][lane]) top->rvalid_i |= 1u << lane;
      set_word(top->rdata_i, lane, pipe_data[kReadLatency - 1][lane]);
    }
    top->gnt_i = 0;
    top->eval();
    answer_array_reads();
    top->eval();
    if (top->chain_last_o) alu_last[uint8_t(top->chain_last_tag_o)] = cycle;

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
      if (halting && cycle > halt_cycle && ((top->req_write_o >> lane) & 1)) {
        fail("write request after the halt cycle");
      }
      int addr = int((top->req_addr_o >> (11 * lane)) & 0x7ff);
      if (!((grant >> lane) & 1)) continue;
      if ((addr & 3) != lane) fail("lane " + std::to_string(lane) + " addressed another bank");
      if ((top->req_write_o >> lane) & 1) {
        check_write(addr);
        if (int((top->req_wparity_o >> lane) & 1) != parity(get_word(top->req_wdata_o, lane))) {
          fail("write to " + std::to_string(addr) + " carries bad parity");
        }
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
    clock_array();
    cycle++;
    if (top->fault_valid_o) {
      faults++;
      fault_status = uint8_t(top->fault_status_o);
      if (!expect_fault) {
        char text[80];
        snprintf(text, sizeof text, "unexpected fault, status 0x%02x in cycle %llu", fault_status,
                 (unsigned long long)cycle);
        fail(text);
      }
    }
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
    if (int(top->done_owner_o) != cmd.owner) fail(where + " done carries another owner");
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
    top->clear_i = 0;
    top->job_start_i = 0;
    top->store_read_valid_i = 0;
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
  Words source_words(const Command &cmd, int index, int addr) {
    int s = cmd.words;
    if (!cmd.chain[index]) return read_words(addr, s);
    uint8_t tag = cmd.candidate[index][cmd.pick[index] ? 1 : 0];
    Words value;
    if (tag_producer(tag) == kProducerAlu) {
      value = alu_value[tag];
    } else {
      const ArraySlot &model = slot[tag_producer(tag) & 3];
      value = (model.running && model.running_tag == tag) ? model.next : model.stored;
    }
    value.resize(size_t(s), 0);
    return value;
  }

  Expected reference(const Command &cmd) {
    Expected entry;
    entry.cmd = cmd;
    int s = cmd.words;
    Bn a = bn_from_words(source_words(cmd, 0, cmd.src_a));
    Bn b = bn_from_words(source_words(cmd, 1, cmd.src_b));
    Bn c = bn_from_words(source_words(cmd, 2, cmd.src_c));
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
    if (entry.writes) {
      entry.result = bn_to_words(result.get(), s);
      alu_value[make_tag(cmd.owner, kProducerAlu, cmd.seq)] = entry.result;
    }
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
    top->cmd_owner_i = cmd.owner;
    top->cmd_seq_i = cmd.seq;
    top->cmd_chain_i = 0;
    top->cmd_pick_i = 0;
    top->cmd_cand_i = 0;
    for (int j = 0; j < 3; j++) {
      top->cmd_chain_i |= uint32_t(cmd.chain[j]) << j;
      top->cmd_pick_i |= uint32_t(cmd.pick[j]) << j;
      for (int i = 0; i < 2; i++) {
        top->cmd_cand_i |= uint64_t(cmd.candidate[j][i]) << (16 * j + 8 * i);
      }
    }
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
  bench.halt_cycle = bench.cycle;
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

// Halt in every cycle of one command, and of two commands back to back,
// from acceptance to the cycle after the done pulse. A halt that rises just
// after the final group has arrived meets the final row in the carry stage,
// where the halt holds back its push.
void halt_every_cycle(Bench &bench) {
  Slots slots;
  bench.deny_rate = 0.0;
  for (int s : {3, 4, 5, 7}) {
    for (int op : {kAdd, kSub, kHalve, kCopy}) {
      for (int commands : {1, 2}) {
        Bn n = bench.make_modulus(0, s);
        load_modulus(bench, 0, n.get(), s);
        bench.drain();
        std::vector<Bn> edges = bench.edge_operands(n.get(), s);
        Words a = bn_to_words(edges[5].get(), s);
        Words b = bn_to_words(edges[6].get(), s);

        uint64_t start = bench.cycle;
        for (int i = 0; i < commands; i++) run_command(bench, slots, op, 0, s, a, b, a, false);
        bench.drain();
        uint64_t span = bench.cycle - start;

        for (uint64_t delay = 0; delay <= span; delay++) {
          load_modulus(bench, 0, n.get(), s);
          bench.drain();
          for (int i = 0; i < commands; i++) run_command(bench, slots, op, 0, s, a, b, a, false);
          for (uint64_t i = 0; i < delay; i++) bench.step();
          bench.pending.clear();
          halt_until_idle(bench);

          // Working again after the modulus reload
          load_modulus(bench, 0, n.get(), s);
          run_command(bench, slots, op, 0, s, a, b, a, false);
          bench.drain();
          bench.checks++;
          if (!bench.failure.empty()) {
            bench.failure += std::string(", halt ") + std::to_string(delay) + " cycles after " +
                             std::to_string(commands) + " x " + op_name(op) + " at s = " +
                             std::to_string(s);
            return;
          }
        }
      }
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


// =============================================================================
// Chained sources
// =============================================================================

constexpr int kChainOwner = 1;

int groups_of(int s) { return (s + kLanes - 1) / kLanes; }

bool stores_result(int op) { return op != kLoadMod && op != kCmp && op != kZero; }

// Values below N that an array product leaves in its store
Words array_value(Bench &bench, int s) {
  return bn_to_words(bench.random_below(bench.modulus[0].get(), s).get(), s);
}

// A source that names tag (both candidates) or tag and other with a pick
void name(Command &cmd, int index, uint8_t tag, uint8_t other, bool pick) {
  cmd.chain[index] = true;
  cmd.candidate[index][0] = tag;
  cmd.candidate[index][1] = other;
  cmd.pick[index] = pick;
}

Command chained_command(Slots &slots, int op, int s, int seq) {
  Command cmd;
  cmd.op = op;
  cmd.words = s;
  cmd.owner = kChainOwner;
  cmd.seq = seq & 15;
  cmd.src_a = slots.take();
  cmd.src_b = slots.take();
  cmd.src_c = slots.take();
  cmd.dest = slots.take();
  return cmd;
}

// Array products leave their result in the slot's store: no slot selects a
// new result while a command names its old one
void settle_array(Bench &bench) {
  for (int i = 0; i < 200; i++) {
    bool running = false;
    for (auto &model : bench.slot) running = running || model.running;
    if (!running) return;
    bench.step();
  }
  bench.fail("array model never settles");
}

// The store port of the array: every live entry holds its result, words
// beyond s zero, with good parity
void check_store_port(Bench &bench, int s) {
  for (int index = 0; index < 4; index++) {
    if (!((bench.top->chain_stored_valid_o >> index) & 1)) continue;
    uint8_t tag = uint8_t(bench.top->chain_stored_tag_o >> (8 * index));
    if (tag_owner(tag) != (index >> 1) || (tag_seq(tag) & 1) != (index & 1)) {
      bench.fail("stored tag reported under another index");
      return;
    }
    const Words &value = bench.alu_value[tag];
    for (int row = 0; row < groups_of(s); row++) {
      bench.top->store_read_valid_i = 1;
      bench.top->store_read_store_i = uint32_t(index);
      bench.top->store_read_row_i = uint32_t(row);
      bench.top->eval();
      for (int b = 0; b < kLanes; b++) {
        int word = row * kLanes + b;
        uint64_t expected = word < s ? value[size_t(word)] : 0;
        uint64_t seen = Bench::get_word(bench.top->store_row_data_o, b);
        int bit = (bench.top->store_row_parity_o >> b) & 1;
        if (seen != expected || bit != Bench::parity(seen)) {
          char text[120];
          snprintf(text, sizeof text, "store entry %d row %d word %d is %016llx, expected %016llx",
                   index, row, b, (unsigned long long)seen, (unsigned long long)expected);
          bench.fail(text);
        }
      }
      bench.checks++;
      bench.step();
    }
    bench.top->store_read_valid_i = 0;
  }
}

// L_a inside a chain: an ALU command on an array product, then one on that
// ALU result, each with every source chained
void chain_latency(Bench &bench) {
  Slots slots;
  int seq = 0;
  bench.deny_rate = 0.0;
  for (int s : {3, 4, 6, 9, 12, 16}) {
    Bn n = bench.make_modulus(0, s);
    load_modulus(bench, 0, n.get(), s);
    bench.drain();
    for (int op : {kAdd, kSub, kAddSub, kSubSub, kHalve, kCopy}) {
      int g = groups_of(s);
      uint8_t product = make_tag(kChainOwner, 1, op);
      bench.produce(1, product, array_value(bench, s), 30);
      int base = seq;
      seq += 4;
      Command first = chained_command(slots, op, s, base);
      for (int j = 0; j < 3; j++) name(first, j, product, product, false);
      bench.issue(first);
      Command second = chained_command(slots, op, s, base + 1);
      uint8_t result = make_tag(kChainOwner, kProducerAlu, base);
      for (int j = 0; j < 3; j++) name(second, j, result, result, false);
      bench.issue(second);
      bench.drain();
      uint8_t second_result = make_tag(kChainOwner, kProducerAlu, base + 1);
      uint64_t from_array = bench.alu_last[result] - bench.slot[1].last_at;
      uint64_t from_alu = bench.alu_last[second_result] - bench.alu_last[result];

      // The same pair again with b of the consumer in operand memory
      uint8_t other_product = make_tag(kChainOwner, 2, op);
      bench.produce(2, other_product, array_value(bench, s), 30);
      Command third = chained_command(slots, op, s, base + 2);
      for (int j = 0; j < 3; j++) name(third, j, other_product, other_product, false);
      bench.issue(third);
      Command fourth = chained_command(slots, op, s, base + 3);
      uint8_t third_result = make_tag(kChainOwner, kProducerAlu, base + 2);
      name(fourth, 0, third_result, third_result, false);
      name(fourth, 2, third_result, third_result, false);
      bench.write_words(fourth.src_b, array_value(bench, s));
      bench.issue(fourth);
      bench.drain();
      uint64_t with_memory =
          bench.alu_last[make_tag(kChainOwner, kProducerAlu, base + 3)] - bench.alu_last[third_result];
      // Montgomery Array, section 11.4: 2 cycles for one group and 2G for
      // G > 1, for the four modular forms. An array result adds the cycle
      // in which its store takes the last row.
      bool specified = op != kHalve && op != kCopy;
      uint64_t expected = uint64_t(g > 1 ? 2 * g : 2);
      if (!specified) expected = from_alu;
      if (from_alu != expected) {
        bench.fail(std::string("chained L_a of ") + op_name(op) + " at s = " + std::to_string(s) +
                   " from an ALU result is " + std::to_string(from_alu) + ", expected " +
                   std::to_string(expected));
      }
      if (specified && from_array != expected + 1) {
        bench.fail(std::string("chained L_a of ") + op_name(op) + " at s = " + std::to_string(s) +
                   " from an array result is " + std::to_string(from_array) + ", expected " +
                   std::to_string(expected + 1));
      }
      if (s == 4 || s == 9) {
        printf("MEASURE pri_malu chained L_a s=%d %-8s %llu cycles from the ALU, %llu from the "
               "array, %llu with b in memory (budget %d at s = 4)\n",
               s, op_name(op), (unsigned long long)from_alu, (unsigned long long)from_array,
               (unsigned long long)with_memory, kLatencyBudget);
      }
      if (!bench.failure.empty()) return;
    }
  }
}

// A chain of dependent commands offered as fast as the unit takes them:
// every link keeps the L_a of a consumer that was already waiting
void chain_run(Bench &bench) {
  Slots slots;
  int seq = 3;
  bench.deny_rate = 0.0;
  for (int s : {4, 9}) {
    Bn n = bench.make_modulus(0, s);
    load_modulus(bench, 0, n.get(), s);
    bench.drain();
    int g = groups_of(s);
    uint8_t product = make_tag(kChainOwner, 3, 9 + s);
    bench.produce(3, product, array_value(bench, s), 20);
    std::vector<uint8_t> tags;
    uint8_t previous = product;
    for (int i = 0; i < 12; i++) {
      static const int ops[] = {kAdd, kSubSub, kSub, kAddSub};
      Command cmd = chained_command(slots, ops[i % 4], s, seq);
      for (int j = 0; j < 3; j++) name(cmd, j, previous, previous, false);
      bench.issue(cmd);
      previous = make_tag(kChainOwner, kProducerAlu, seq);
      tags.push_back(previous);
      seq++;
    }
    bench.drain();
    uint64_t expected = uint64_t(g > 1 ? 2 * g : 2);
    uint64_t longest = 0;
    for (size_t i = 1; i < tags.size(); i++) {
      uint64_t link = bench.alu_last[tags[i]] - bench.alu_last[tags[i - 1]];
      longest = std::max(longest, link);
      if (link != expected) {
        bench.fail("link " + std::to_string(i) + " of a chain at s = " + std::to_string(s) +
                   " takes " + std::to_string(link) + " cycles, expected " +
                   std::to_string(expected));
      }
    }
    printf("MEASURE pri_malu chained L_a s=%d at most %llu cycles a link in a chain of %zu\n", s,
           (unsigned long long)longest, tags.size());
    bench.checks++;
    if (!bench.failure.empty()) return;
  }
}

// Random chains: every source from memory, the previous ALU result, the one
// before it or an array product, with two candidates and a pick
void chain_random(Bench &bench) {
  Slots slots;
  int seq = 0;
  for (int round = 0; round < 60 && bench.failure.empty(); round++) {
    static const int sizes[] = {3, 4, 5, 8, 9, 12, 13, 16};
    int s = sizes[bench.rng() % 8];
    bench.deny_rate = (round % 3 == 0) ? 0.3 : 0.0;
    Bn n = bench.make_modulus(int(bench.rng() % 4), s);
    load_modulus(bench, 0, n.get(), s);
    seq++;
    uint8_t products[4];
    for (int k = 0; k < 4; k++) {
      // A new tag never equals the one the slot still holds
      products[k] = make_tag(kChainOwner, k, tag_seq(bench.slot[k].stored_tag) + 1 +
                                                 int(bench.rng() % 15));
      bench.produce(k, products[k], array_value(bench, s), 4 + int(bench.rng() % 60));
    }
    std::vector<uint8_t> results;  // ALU results by sequence, latest last
    for (int i = 0; i < 24 && bench.failure.empty(); i++) {
      static const int ops[] = {kAdd, kSub, kAddSub, kSubSub, kHalve, kSelect, kCopy, kCmp};
      int op = ops[bench.rng() % 8];
      Command cmd = chained_command(slots, op, s, seq);
      cmd.select = (bench.rng() & 1) != 0;
      Words a = array_value(bench, s), b = array_value(bench, s), c = array_value(bench, s);
      bench.write_words(cmd.src_a, a);
      bench.write_words(cmd.src_b, b);
      bench.write_words(cmd.src_c, c);
      bench.write_words(cmd.dest, bench.random_words(s));
      for (int j = 0; j < 3; j++) {
        std::vector<uint8_t> live;
        for (int k = 0; k < 4; k++) live.push_back(products[k]);
        size_t count = results.size();
        if (count > 0 && results[count - 1] != 0xff) live.push_back(results[count - 1]);
        // The result two back shares the entry that this command overwrites
        // from its first selected row, so only a one-group command reads it
        if (count > 1 && results[count - 2] != 0xff && groups_of(s) == 1) {
          live.push_back(results[count - 2]);
        }
        int choice = int(bench.rng() % (live.size() + 2));
        if (choice >= int(live.size())) continue;
        uint8_t other = live[bench.rng() % live.size()];
        name(cmd, j, live[size_t(choice)], other, (bench.rng() & 1) != 0);
        if (cmd.pick[j]) std::swap(cmd.candidate[j][0], cmd.candidate[j][1]);
      }
      bench.issue(cmd);
      // A command without a result takes a number but leaves the store
      results.push_back(stores_result(op) ? make_tag(kChainOwner, kProducerAlu, seq) : 0xff);
      seq++;
    }
    bench.drain();
    settle_array(bench);
    check_store_port(bench, s);
  }
}

// Faults of chained sources: a tag that names nothing, an ALU candidate on
// a command above 16 words, a stored word with bad parity
void chain_faults(Bench &bench) {
  Slots slots;
  bench.deny_rate = 0.0;
  struct Case {
    int s;
    int kind;
    uint8_t status;
  };
  const Case cases[] = {{4, 0, kStatusSlotOwner}, {9, 0, kStatusSlotOwner},
                        {17, 1, kStatusSlotOwner}, {16, 2, 0},
                        {4, 3, kStatusParity},     {4, 4, kStatusSlotOwner}};
  for (const Case &item : cases) {
    Bn n = bench.make_modulus(0, item.s);
    load_modulus(bench, 0, n.get(), item.s);
    bench.drain();
    Command producer = chained_command(slots, kCopy, item.s, 0);
    bench.write_words(producer.src_a, array_value(bench, item.s));
    bench.issue(producer);
    bench.drain();
    uint8_t stored = make_tag(kChainOwner, kProducerAlu, 0);
    uint8_t product = make_tag(kChainOwner, 2, 5);
    bench.produce(2, product, array_value(bench, item.s), 3);
    settle_array(bench);
    Command cmd = chained_command(slots, kAdd, item.s, 1);
    switch (item.kind) {
      case 0:  // an ALU result never issued
        name(cmd, 0, make_tag(kChainOwner, kProducerAlu, 9), make_tag(kChainOwner, kProducerAlu, 9),
             false);
        break;
      case 1:  // ALU candidate above 16 words
      case 2:  // and at 16 words, taken
        name(cmd, 1, stored, stored, false);
        break;
      case 3:  // a flipped bit in a row of the array's store
        name(cmd, 0, product, product, false);
        break;
      default:  // the other owner's result
        name(cmd, 0, make_tag(1 - kChainOwner, 2, 5), product, true);
        break;
    }
    bench.expect_fault = item.status != 0;
    bench.corrupt_row = item.kind == 3;
    bench.faults = 0;
    bench.issue(cmd);
    if (item.status == 0) {
      bench.drain();
    } else {
      Expected dropped = bench.pending.back();
      for (int i = 0; i < 12; i++) bench.step();
      bool done_seen = bench.pending.empty() || bench.pending.back().cmd.seq != dropped.cmd.seq;
      if (bench.faults != 1 || bench.fault_status != item.status) {
        char text[120];
        snprintf(text, sizeof text, "fault case %d at s = %d: %d faults, status 0x%02x, expected 0x%02x",
                 item.kind, item.s, bench.faults, bench.fault_status, item.status);
        bench.fail(text);
      }
      if (item.kind != 3 && done_seen) bench.fail("a dropped command pulsed its done");
      bench.pending.clear();
      halt_until_idle(bench);
    }
    bench.expect_fault = false;
    bench.corrupt_row = false;
    bench.checks++;
    if (!bench.failure.empty()) return;
  }
}

// CLEAR with a command waiting on a running product and one on a stored
// result: both go without a fault and without a done, and the store empties
void chain_clear(Bench &bench) {
  Slots slots;
  bench.deny_rate = 0.0;
  int s = 4;
  Bn n = bench.make_modulus(0, s);
  load_modulus(bench, 0, n.get(), s);
  Command producer = chained_command(slots, kCopy, s, 2);
  bench.write_words(producer.src_a, array_value(bench, s));
  bench.issue(producer);
  bench.drain();
  uint8_t stored = make_tag(kChainOwner, kProducerAlu, 2);
  uint8_t product = make_tag(kChainOwner, 0, 7);
  bench.produce(0, product, array_value(bench, s), 40);
  Command first = chained_command(slots, kAdd, s, 3);
  name(first, 0, product, product, false);
  name(first, 1, stored, stored, false);
  bench.issue(first);
  Command second = chained_command(slots, kSub, s, 4);
  name(second, 0, stored, stored, false);
  name(second, 1, product, product, false);
  bench.issue(second);
  for (int i = 0; i < 3; i++) bench.step();
  if (!bench.top->chain_running_valid_o || !bench.top->chain_waiting_valid_o) {
    bench.fail("waiting commands not shown in the chain status");
  }
  bench.top->clear_i = 1;
  bench.step();
  bench.top->clear_i = 0;
  bench.pending.clear();
  for (int i = 0; i < 60; i++) bench.step();
  if (bench.top->chain_running_valid_o || bench.top->chain_waiting_valid_o ||
      bench.top->chain_stored_valid_o || !bench.top->idle_o) {
    bench.fail("CLEAR left a command or a stored result");
  }
  bench.checks++;
  Command after = chained_command(slots, kSub, s, 0);
  bench.write_words(after.src_a, array_value(bench, s));
  bench.write_words(after.src_b, array_value(bench, s));
  bench.issue(after);
  bench.drain();

  // The start of a job empties the store the same way
  if (!bench.top->chain_stored_valid_o) bench.fail("no result stored before the job start");
  bench.top->job_start_i = 1;
  bench.step();
  bench.top->job_start_i = 0;
  bench.step();
  if (bench.top->chain_stored_valid_o) bench.fail("a job start left a stored result");
  bench.checks++;
}

// A halt with write-backs queued: none is written after the halt cycle
void chain_halt(Bench &bench) {
  Slots slots;
  int s = 16;
  for (int delay : {2, 4, 6, 9}) {
    bench.deny_rate = 0.0;
    Bn n = bench.make_modulus(0, s);
    load_modulus(bench, 0, n.get(), s);
    bench.drain();
    bench.deny_rate = 0.7;
    for (int i = 0; i < 2; i++) {
      Command cmd = chained_command(slots, kCopy, s, i);
      bench.write_words(cmd.src_a, array_value(bench, s));
      bench.issue(cmd);
    }
    for (int i = 0; i < delay; i++) bench.step();
    bench.pending.clear();
    halt_until_idle(bench);
    if (bench.top->chain_stored_valid_o) bench.fail("halt left a stored result");
    if (!bench.failure.empty()) return;
  }
}

// Issue interval: chained one-group commands on a stored product launch in
// consecutive cycles, and commands of three groups every five cycles
void chain_interval(Bench &bench) {
  Slots slots;
  bench.deny_rate = 0.0;
  for (int s : {4, 9}) {
    Bn n = bench.make_modulus(0, s);
    load_modulus(bench, 0, n.get(), s);
    bench.drain();
    uint8_t product = make_tag(kChainOwner, 3, s);
    bench.produce(3, product, array_value(bench, s), 20);
    std::vector<uint64_t> reads;
    for (int i = 0; i < 2; i++) {
      Command cmd = chained_command(slots, kAdd, s, i);
      name(cmd, 0, product, product, false);
      name(cmd, 1, product, product, false);
      bench.issue(cmd);
    }
    uint64_t start = bench.cycle;
    while (!bench.pending.empty() && bench.cycle - start < 200) {
      if (bench.top->mont_read_valid_o & 1) {
        if ((bench.top->mont_read_row_o & 15) == 0) reads.push_back(bench.cycle);
      }
      bench.step();
    }
    bench.drain();
    int groups = 2 * groups_of(s) - 1;
    // The second command also reads row 0 in its second pass
    uint64_t gap = reads.size() >= 2 ? reads.back() - reads.front() : 0;
    uint64_t expected = s <= 4 ? 1 : uint64_t(groups + groups_of(s));
    printf("MEASURE pri_malu chained issue interval s=%d %llu cycles\n", s,
           (unsigned long long)(s <= 4 ? gap : uint64_t(groups)));
    if (gap != expected) {
      bench.fail("chained commands at s = " + std::to_string(s) + " launched " +
                 std::to_string(gap) + " cycles apart");
    }
    bench.checks++;
  }
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  uint64_t seed = kDefaultSeed;
  bool chain_only = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6), nullptr, 0);
    if (arg == "+chain") chain_only = true;
  }
  printf("pri_malu testbench, seed 0x%llx\n", (unsigned long long)seed);

  Bench bench(context.get(), seed);
  bench.reset();
  if (!chain_only) {
    sweep(bench);
    if (bench.failure.empty()) latency(bench);
    if (bench.failure.empty()) halt(bench);
    if (bench.failure.empty()) halt_every_cycle(bench);
    if (bench.failure.empty()) zeroize(bench);
  }
  if (bench.failure.empty()) chain_latency(bench);
  if (bench.failure.empty()) chain_run(bench);
  if (bench.failure.empty()) chain_random(bench);
  if (bench.failure.empty()) chain_faults(bench);
  if (bench.failure.empty()) chain_clear(bench);
  if (bench.failure.empty()) chain_halt(bench);
  if (bench.failure.empty()) chain_interval(bench);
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
