// =============================================================================
// tb_pri_recode.cpp : scanner, fill and entropy pool testbench
// =============================================================================

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vpri_recode.h"
#include "recode_ref.h"
#include "verilated.h"

namespace {

using recode_ref::Token;
using recode_ref::Window;
using BnPtr = std::unique_ptr<BIGNUM, decltype(&BN_free)>;

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDefaultSeed = 20261220;
constexpr unsigned kOpmemWords = 2048;
constexpr unsigned kReadLatency = 2;
constexpr unsigned kPoolWords = 32;

// Status codes
constexpr unsigned kStOk = 0x00;
constexpr unsigned kStEntropy = 0x44;
constexpr unsigned kStAborted = 0x45;

// Packed field positions (first struct member is the most significant)
constexpr unsigned kReqBits = 78;  // valid, write, addr[10:0], wdata[63:0], wparity
constexpr unsigned kRspBits = 67;  // rvalid, rdata[63:0], parity_error, secret

// Watchdog bounds in cycles
constexpr uint64_t kScanBasePerWord = 600;
constexpr uint64_t kScanBase = 2000;
constexpr uint64_t kHaltToIdle = 4;
constexpr uint64_t kFillPerWord = 40;
constexpr uint64_t kFillBase = 200;
constexpr uint64_t kCancelToDone = 3;

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& what) : std::runtime_error(what) {}
};

std::string format(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
std::string format(const char* fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(buffer, sizeof(buffer), fmt, args);
  va_end(args);
  return buffer;
}

#define CHECK(cond, ...)                                  \
  do {                                                    \
    if (!(cond)) throw TestFailure(format(__VA_ARGS__));  \
  } while (0)

// =============================================================================
// Wide port access
// =============================================================================

template <typename Wide>
uint64_t get_field(const Wide& wide, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned index = lsb + bit;
    if ((wide[index / 32] >> (index % 32)) & 1u) value |= uint64_t(1) << bit;
  }
  return value;
}

template <typename Wide>
void set_field(Wide& wide, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned index = lsb + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1u) {
      wide[index / 32] |= mask;
    } else {
      wide[index / 32] &= ~mask;
    }
  }
}

struct Request {
  bool valid;
  bool write;
  unsigned addr;
  uint64_t wdata;
};

template <typename Wide>
Request lane_request(const Wide& port, unsigned lane) {
  unsigned base = lane * kReqBits;
  return {get_field(port, base + 77, 1) != 0, get_field(port, base + 76, 1) != 0,
          unsigned(get_field(port, base + 65, 11)), get_field(port, base + 1, 64)};
}

template <typename Wide>
void set_lane_response(Wide& port, unsigned lane, bool rvalid, uint64_t rdata) {
  unsigned base = lane * kRspBits;
  set_field(port, base + 66, 1, rvalid);
  set_field(port, base + 2, 64, rdata);
  set_field(port, base + 1, 1, 0);
  set_field(port, base + 0, 1, 0);
}

uint32_t pack_scan(unsigned addr, unsigned bits, unsigned width, bool signed_digits) {
  return (uint32_t(addr) << 17) | (uint32_t(bits) << 4) | (uint32_t(width) << 1) |
         uint32_t(signed_digits);
}

Token unpack_token(uint32_t raw) {
  return {(raw >> 8) & 0x1fff, (raw >> 2) & 0x3f, ((raw >> 1) & 1) != 0, (raw & 1) != 0};
}

// =============================================================================
// Bench
// =============================================================================

struct PoolWord {
  uint64_t data;
  bool fail;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed)
      : context_(context), dut_(new Vpri_recode(context)), rng_(seed), opmem_(kOpmemWords, 0) {}

  ~Bench() { dut_->final(); }

  Vpri_recode& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }
  std::mt19937_64& rng() { return rng_; }
  std::vector<uint64_t>& opmem() { return opmem_; }
  std::deque<PoolWord>& pool_model() { return pool_model_; }
  std::vector<Token>& tokens() { return tokens_; }
  std::vector<unsigned>& fill_done() { return fill_done_; }
  std::vector<std::pair<unsigned, uint64_t>>& fill_writes() { return fill_writes_; }

  // Traffic settings
  double scan_grant = 1.0;
  double fill_grant = 1.0;
  double token_ready = 1.0;
  double ent_offer = 0.0;
  double ent_fail = 0.0;
  bool engine_ready = true;
  bool halt = false;
  bool blind_active = false;  // the compute port also carries blinding writes
  unsigned read_low = 0;
  unsigned read_high = kOpmemWords - 1;
  uint64_t scan_reads = 0;

  bool chance(double probability) {
    if (probability >= 1.0) return true;
    if (probability <= 0.0) return false;
    return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
  }

  void reset() {
    dut_->rst_ni = 0;
    dut_->clk_i = 0;
    clear_inputs();
    dut_->eval();
    for (int i = 0; i < 4; ++i) {
      dut_->clk_i = 1;
      dut_->eval();
      CHECK(!dut_->ent_ready_o, "ent_ready_o high during reset");
      dut_->clk_i = 0;
      dut_->eval();
    }
    dut_->rst_ni = 1;
    dut_->eval();
  }

  void clear_inputs() {
    dut_->engine_ready_i = 0;
    dut_->ent_valid_i = 0;
    dut_->ent_data_i = 0;
    dut_->ent_health_fail_i = 0;
    dut_->fill_valid_i = 0;
    dut_->fill_i = 0;
    dut_->fill_cancel_i = 0;
    dut_->fill_opmem_gnt_i = 0;
    dut_->scan_valid_i = 0;
    dut_->scan_req_i = 0;
    dut_->token_ready_i = 0;
    dut_->scan_opmem_gnt_i = 0;
    dut_->blind_valid_i = 0;
    dut_->blind_req_i = 0;
    dut_->halt_i = 0;
    for (auto& word : response_) word = Pending{};
    for (unsigned i = 0; i < 9; ++i) dut_->scan_opmem_rsp_i[i] = 0;
    for (unsigned i = 0; i < 9; ++i) dut_->fill_opmem_rsp_i[i] = 0;
  }

  // One clock cycle with every port model
  void step() {
    // Read data granted kReadLatency cycles ago
    Pending& due = response_[cycle_ % response_.size()];
    for (unsigned lane = 0; lane < 4; ++lane) {
      set_lane_response(dut_->scan_opmem_rsp_i, lane, due.valid[lane], due.data[lane]);
    }
    due = Pending{};

    // Entropy source holds a refused word
    if (!ent_holding_) {
      ent_valid_ = chance(ent_offer);
      ent_word_ = rng_();
      ent_word_fail_ = chance(ent_fail);
    }
    dut_->ent_valid_i = ent_valid_;
    dut_->ent_data_i = ent_word_;
    dut_->ent_health_fail_i = ent_word_fail_;
    dut_->engine_ready_i = engine_ready;
    dut_->halt_i = halt;
    dut_->token_ready_i = chance(token_ready);
    dut_->scan_opmem_gnt_i = 0;
    dut_->fill_opmem_gnt_i = 0;
    dut_->eval();

    // Grants
    unsigned scan_grant_mask = 0;
    unsigned fill_grant_mask = 0;
    unsigned scan_lanes = 0;
    for (unsigned lane = 0; lane < 4; ++lane) {
      Request scan = lane_request(dut_->scan_opmem_req_o, lane);
      if (scan.valid) {
        ++scan_lanes;
        CHECK(scan_lanes == 1, "scanner requested more than one read in a cycle");
        CHECK((scan.addr & 3) == lane, "scan read on lane %u addresses bank %u", lane,
              scan.addr & 3);
        CHECK(blind_active || !scan.write, "scanner wrote operand memory at %u", scan.addr);
        CHECK(!halt, "scanner requested a read while halted");
        CHECK(blind_active || (scan.addr >= read_low && scan.addr <= read_high),
              "scanner read %u outside the exponent %u..%u", scan.addr, read_low, read_high);
        if (chance(scan_grant)) scan_grant_mask |= 1u << lane;
      }
      Request fill = lane_request(dut_->fill_opmem_req_o, lane);
      if (fill.valid) {
        CHECK((fill.addr & 3) == lane, "fill write on lane %u addresses bank %u", lane,
              fill.addr & 3);
        CHECK(fill.write, "fill issued a read");
        if (chance(fill_grant)) fill_grant_mask |= 1u << lane;
      }
    }
    dut_->scan_opmem_gnt_i = scan_grant_mask;
    dut_->fill_opmem_gnt_i = fill_grant_mask;
    dut_->eval();

    // Values seen at the clock edge
    Pending& later = response_[(cycle_ + kReadLatency) % response_.size()];
    for (unsigned lane = 0; lane < 4; ++lane) {
      if (scan_grant_mask & (1u << lane)) {
        Request scan = lane_request(dut_->scan_opmem_req_o, lane);
        if (scan.write) {
          opmem_[scan.addr] = scan.wdata;
        } else {
          later.valid[lane] = true;
          later.data[lane] = opmem_[scan.addr];
          ++scan_reads;
        }
      }
      if (fill_grant_mask & (1u << lane)) {
        Request fill = lane_request(dut_->fill_opmem_req_o, lane);
        CHECK(!pool_model_.empty(), "fill wrote while the pool model is empty");
        CHECK(fill.wdata == pool_model_.front().data,
              "fill wrote %016llx to %u, oldest pool word is %016llx",
              (unsigned long long)fill.wdata, fill.addr,
              (unsigned long long)pool_model_.front().data);
        fill_fail_seen_ = fill_fail_seen_ || pool_model_.front().fail;
        pool_model_.pop_front();
        opmem_[fill.addr] = fill.wdata;
        fill_writes_.push_back({fill.addr, fill.wdata});
      }
    }
    if (dut_->token_valid_o && dut_->token_ready_i) {
      tokens_.push_back(unpack_token(dut_->token_o));
    }
    bool accepted = ent_valid_ && dut_->ent_ready_o;
    if (accepted) pool_model_.push_back({ent_word_, ent_word_fail_});
    ent_holding_ = ent_valid_ && !dut_->ent_ready_o;
    if ((dut_->fill_done_o >> 8) & 1) fill_done_.push_back(dut_->fill_done_o & 0xff);
    check_state_copy();

    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    ++cycle_;
    CHECK(!context_->gotError(), "assertion failed in the design");

    // Level and ready follow the pool model after the edge
    CHECK(dut_->pool_level_o == pool_model_.size(), "pool level %u, model holds %zu",
          unsigned(dut_->pool_level_o), pool_model_.size());
  }

  void check_state_copy() {
    uint64_t raw = dut_->state_chk_o;
    uint32_t value = uint32_t(raw >> 32);
    uint32_t value_n = uint32_t(raw);
    CHECK(value == uint32_t(~value_n), "state copy mismatch: value %08x value_n %08x", value,
          value_n);
  }

  bool fill_fail_seen() const { return fill_fail_seen_; }
  void clear_fill_fail_seen() { fill_fail_seen_ = false; }

 private:
  struct Pending {
    std::array<bool, 4> valid{};
    std::array<uint64_t, 4> data{};
  };

  VerilatedContext* context_;
  std::unique_ptr<Vpri_recode> dut_;
  std::mt19937_64 rng_;
  std::vector<uint64_t> opmem_;
  std::array<Pending, kReadLatency + 1> response_{};
  uint64_t cycle_ = 0;

  bool ent_holding_ = false;
  bool ent_valid_ = false;
  uint64_t ent_word_ = 0;
  bool ent_word_fail_ = false;
  std::deque<PoolWord> pool_model_;
  bool fill_fail_seen_ = false;

  std::vector<Token> tokens_;
  std::vector<unsigned> fill_done_;
  std::vector<std::pair<unsigned, uint64_t>> fill_writes_;
};

// =============================================================================
// Exponents
// =============================================================================

enum class Pattern { Uniform, Sparse, Dense, Runs, AllOnes };

const char* pattern_name(Pattern pattern) {
  switch (pattern) {
    case Pattern::Uniform: return "uniform";
    case Pattern::Sparse: return "sparse";
    case Pattern::Dense: return "dense";
    case Pattern::Runs: return "runs";
    case Pattern::AllOnes: return "all-ones";
  }
  return "?";
}

// Bits of an exponent of exactly `bits` bits, least significant first
std::vector<int> make_exponent(std::mt19937_64& rng, unsigned bits, Pattern pattern) {
  std::vector<int> value(bits, 0);
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  int run_bit = 0;
  unsigned run_left = 0;
  for (unsigned i = 0; i < bits; ++i) {
    switch (pattern) {
      case Pattern::Uniform: value[i] = int(rng() & 1); break;
      case Pattern::Sparse: value[i] = uniform(rng) < 0.1; break;
      case Pattern::Dense: value[i] = uniform(rng) < 0.9; break;
      case Pattern::AllOnes: value[i] = 1; break;
      case Pattern::Runs:
        if (run_left == 0) {
          run_bit ^= 1;
          run_left = 1 + unsigned(rng() % 24);
        }
        value[i] = run_bit;
        --run_left;
        break;
    }
  }
  value[bits - 1] = 1;
  return value;
}

BnPtr to_bignum(const std::vector<int>& bits) {
  BnPtr number(BN_new(), &BN_free);
  BN_zero(number.get());
  for (size_t i = 0; i < bits.size(); ++i) {
    if (bits[i]) BN_set_bit(number.get(), int(i));
  }
  return number;
}

std::string bits_text(const std::vector<int>& bits) {
  std::string text;
  for (size_t i = bits.size(); i-- > 0;) text += char('0' + bits[i]);
  return text.size() > 80 ? text.substr(0, 80) + "..." : text;
}

// =============================================================================
// Scan runs
// =============================================================================

struct ScanResult {
  std::vector<Token> tokens;
  uint64_t cycles;
};

// Runs one scan of `bits` (least significant first) placed at addr. Words
// above the exponent are filled with noise, which the scanner must ignore.
ScanResult run_scan(Bench& bench, const std::vector<int>& bits, unsigned addr, unsigned width,
                    bool signed_digits) {
  auto& dut = bench.dut();
  unsigned words = unsigned((bits.size() + 63) / 64);
  for (unsigned w = 0; w < words + 1 && addr + w < kOpmemWords; ++w) {
    bench.opmem()[addr + w] = bench.rng()();
  }
  for (unsigned w = 0; w < words; ++w) {
    uint64_t word = bench.opmem()[addr + w];
    for (unsigned b = 0; b < 64; ++b) {
      unsigned index = w * 64 + b;
      if (index < bits.size()) {
        word = (word & ~(uint64_t(1) << b)) | (uint64_t(bits[index]) << b);
      }
    }
    bench.opmem()[addr + w] = word;
  }
  bench.read_low = addr;
  bench.read_high = addr + words - 1;

  CHECK(dut.idle_o, "scanner not idle before a scan");
  bench.tokens().clear();
  dut.scan_req_i = pack_scan(addr, unsigned(bits.size()), width, signed_digits);
  dut.scan_valid_i = 1;
  uint64_t start = bench.cycle();
  uint64_t limit = kScanBase + kScanBasePerWord * (words + 1);
  bool accepted = false;
  while (true) {
    bool ready = dut.scan_ready_o;
    bench.step();
    if (!accepted && ready) {
      accepted = true;
      dut.scan_valid_i = 0;
    }
    if (accepted && !bench.tokens().empty() && bench.tokens().back().last) break;
    CHECK(bench.cycle() - start < limit, "scan of %zu bits did not finish within %llu cycles",
          bits.size(), (unsigned long long)limit);
    if (accepted) CHECK(!dut.idle_o, "scanner idle before its last token");
  }
  uint64_t cycles = bench.cycle() - start;

  // The scanner is idle again once the last token is taken
  for (int i = 0; i < 2; ++i) bench.step();
  CHECK(dut.idle_o, "scanner not idle after the last token");
  CHECK(!dut.token_valid_o, "token valid after the last token");
  return {bench.tokens(), cycles};
}

std::string token_list(const std::vector<Token>& tokens, size_t limit = 8) {
  std::string text;
  for (size_t i = 0; i < tokens.size() && i < limit; ++i) {
    text += recode_ref::describe(tokens[i]);
    text += ' ';
  }
  if (tokens.size() > limit) text += "...";
  return text;
}

// Checks a token stream against the exponent and the reference partition
void check_scan(const std::vector<int>& bits, unsigned width, bool signed_digits,
                const std::vector<Token>& tokens, BN_CTX* ctx) {
  BnPtr exponent = to_bignum(bits);
  std::vector<int> digits =
      signed_digits ? recode_ref::csd_digits(exponent.get()) : recode_ref::binary_digits(exponent.get());
  std::vector<Window> expected = recode_ref::partition(digits, width);
  std::vector<Token> expected_tokens = recode_ref::tokens_of(expected);
  std::string context = format("%zu bits, width %u, %s, exponent %s", bits.size(), width,
                               signed_digits ? "signed" : "binary", bits_text(bits).c_str());

  // Stream rules
  CHECK(!tokens.empty(), "no tokens: %s", context.c_str());
  CHECK(tokens.front().shift == 0 && tokens.front().digit != 0,
        "first token %s: %s", recode_ref::describe(tokens.front()).c_str(), context.c_str());
  for (size_t i = 0; i < tokens.size(); ++i) {
    const Token& token = tokens[i];
    bool final_token = (i + 1 == tokens.size());
    CHECK(token.last == final_token, "token %zu last flag wrong: %s", i, context.c_str());
    CHECK(token.digit != 0 || final_token, "token %zu has digit 0: %s", i, context.c_str());
    CHECK(token.digit == 0 || (token.digit & 1), "token %zu digit %u even: %s", i, token.digit,
          context.c_str());
    CHECK(token.digit < (1u << width), "token %zu digit %u above width: %s", i, token.digit,
          context.c_str());
    CHECK(signed_digits || !token.negative, "negative token in binary mode: %s", context.c_str());
    CHECK(i == 0 || token.shift > 0, "token %zu has shift 0: %s", i, context.c_str());
  }

  // Value of the stream
  BnPtr value(BN_new(), &BN_free);
  recode_ref::evaluate(tokens, value.get(), ctx);
  CHECK(BN_cmp(value.get(), exponent.get()) == 0, "tokens evaluate to %d-bit value, not the exponent: %s",
        BN_num_bits(value.get()), context.c_str());

  // Partition against the reference
  std::vector<Window> seen = recode_ref::windows_of(tokens);
  CHECK(seen.size() == expected.size(), "%zu windows, reference has %zu: %s", seen.size(),
        expected.size(), context.c_str());
  for (size_t i = 0; i < seen.size(); ++i) {
    CHECK(seen[i] == expected[i], "window %zu at %u value %d, reference at %u value %d: %s", i,
          seen[i].start, seen[i].value, expected[i].start, expected[i].value, context.c_str());
  }
  CHECK(tokens == expected_tokens, "token stream differs from the reference: got %s want %s: %s",
        token_list(tokens).c_str(), token_list(expected_tokens).c_str(), context.c_str());
}

std::vector<int> from_text(const std::string& text) {
  std::vector<int> bits;
  for (size_t i = text.size(); i-- > 0;) bits.push_back(text[i] == '1');
  while (!bits.empty() && bits.back() == 0) bits.pop_back();
  return bits;
}

// =============================================================================
// Tests: scanner
// =============================================================================

// Examples of section 3 of "A New Modified CMM Modular Exponentiation
// Algorithm". The available text of the paper has lost the bars over
// negative digits and does not keep the digit order of its windows, so the
// partitions below follow from the rule of that section applied to the
// canonical recodings ('-' is a digit of -1). They agree with the counts the
// paper states: four nonzero signed digits for each exponent, three nonzero
// windows for the first at d = 3, and two nonzero windows around a
// seven-digit zero window for the second at d = 4.
struct PaperCase {
  const char* exponent;
  unsigned width;
  const char* partition;
};

const PaperCase kPaperCases[] = {
    {"011111110011111110", 3, "(1)(000000)(-01)(0000)(00-)(0)"},
    {"011111110011111110", 4, "(1)(00000)(0-01)(000)(000-)(0)"},
    {"01011111111001", 3, "(10-)(00000)(00-)(001)"},
    {"01011111111001", 4, "(10-)(0000000)(-001)"},
};

void test_paper_examples(Bench& bench, BN_CTX* ctx) {
  for (const PaperCase& paper : kPaperCases) {
    std::vector<int> bits = from_text(paper.exponent);
    ScanResult result = run_scan(bench, bits, 0x040, paper.width, true);
    check_scan(bits, paper.width, true, result.tokens, ctx);

    std::vector<Window> windows = recode_ref::windows_of(result.tokens);
    unsigned length = unsigned(bits.size()) + 1;
    std::string text = recode_ref::render(windows, paper.width, length, true);
    CHECK(text == paper.partition, "%s at d = %u partitioned as %s, expected %s", paper.exponent,
          paper.width, text.c_str(), paper.partition);

    unsigned nonzero = 0;
    for (char digit : text) nonzero += (digit == '1' || digit == '-');
    CHECK(nonzero == 4, "%s recoded to %u nonzero digits, expected 4", paper.exponent, nonzero);
  }
  std::printf("paper examples: %zu partitions match\n", sizeof(kPaperCases) / sizeof(kPaperCases[0]));
}

const unsigned kEdgeLengths[] = {1,   2,   3,   5,   6,   7,    63,   64,   65,   127,
                                 128, 129, 191, 192, 193, 4031, 4032, 4033, 4095, 4096};

void test_random_scans(Bench& bench, BN_CTX* ctx, unsigned random_per_setting) {
  unsigned scans = 0;
  bench.scan_grant = 0.7;
  bench.token_ready = 0.6;
  for (unsigned width = 2; width <= 6; ++width) {
    for (int mode = 0; mode < 2; ++mode) {
      bool signed_digits = (mode == 1);
      std::vector<std::pair<unsigned, Pattern>> runs;
      for (unsigned length : kEdgeLengths) {
        runs.push_back({length, Pattern::AllOnes});
        runs.push_back({length, Pattern::Uniform});
      }
      for (unsigned i = 0; i < random_per_setting; ++i) {
        unsigned length = 1 + unsigned(bench.rng()() % 4096);
        Pattern pattern = Pattern(bench.rng()() % 4);
        runs.push_back({length, pattern});
      }
      for (auto [length, pattern] : runs) {
        std::vector<int> bits = make_exponent(bench.rng(), length, pattern);
        unsigned words = (length + 63) / 64;
        unsigned window_base = (bench.rng()() & 1) ? 1024 : 0;
        unsigned addr = window_base + unsigned(bench.rng()() % (1024 - words - 1));
        ScanResult result = run_scan(bench, bits, addr, width, signed_digits);
        try {
          check_scan(bits, width, signed_digits, result.tokens, ctx);
        } catch (const TestFailure& failure) {
          throw TestFailure(format("%s (pattern %s, addr %u)", failure.what(),
                                   pattern_name(pattern), addr));
        }
        ++scans;
      }
    }
  }
  bench.scan_grant = 1.0;
  bench.token_ready = 1.0;
  std::printf("random scans: %u checked at widths 2..6, binary and signed\n", scans);
}

// Width outside 2..6 is clamped by the scanner
void test_width_clamp(Bench& bench, BN_CTX* ctx) {
  std::vector<int> bits = make_exponent(bench.rng(), 300, Pattern::Uniform);
  ScanResult low = run_scan(bench, bits, 0x100, 1, false);
  check_scan(bits, 2, false, low.tokens, ctx);
  ScanResult high = run_scan(bench, bits, 0x100, 7, true);
  check_scan(bits, 6, true, high.tokens, ctx);
  std::printf("width clamp: 1 runs as 2, 7 runs as 6\n");
}

void test_halt(Bench& bench, BN_CTX* ctx) {
  auto& dut = bench.dut();
  for (unsigned trial = 0; trial < 40; ++trial) {
    unsigned length = 1 + unsigned(bench.rng()() % 4096);
    std::vector<int> bits = make_exponent(bench.rng(), length, Pattern::Uniform);
    unsigned words = (length + 63) / 64;
    unsigned addr = unsigned(bench.rng()() % (1024 - words - 1));
    for (unsigned w = 0; w < words; ++w) bench.opmem()[addr + w] = bench.rng()();
    bench.read_low = addr;
    bench.read_high = addr + words - 1;
    bench.scan_grant = 0.7;
    bench.token_ready = 0.3;

    dut.scan_req_i = pack_scan(addr, length, 2 + unsigned(trial % 5), trial & 1);
    dut.scan_valid_i = 1;
    CHECK(dut.scan_ready_o, "scanner not ready before halt trial %u", trial);
    bench.step();
    dut.scan_valid_i = 0;
    uint64_t run = 1 + bench.rng()() % (200 + 100 * words);
    for (uint64_t i = 0; i < run && !dut.idle_o; ++i) bench.step();

    bench.halt = true;
    uint64_t halted = bench.cycle();
    while (!dut.idle_o) {
      bench.step();
      CHECK(bench.cycle() - halted <= kHaltToIdle, "scanner not idle %llu cycles after halt",
            (unsigned long long)kHaltToIdle);
      CHECK(!dut.token_valid_o, "token valid while halted");
    }
    for (int i = 0; i < 3; ++i) {
      bench.step();
      CHECK(dut.idle_o && !dut.token_valid_o && !dut.scan_ready_o,
            "scanner left idle or offered ready while halted");
    }
    bench.halt = false;
    bench.step();
  }

  // A normal scan after the halts
  bench.scan_grant = 1.0;
  bench.token_ready = 1.0;
  std::vector<int> bits = make_exponent(bench.rng(), 1500, Pattern::Runs);
  ScanResult result = run_scan(bench, bits, 0x200, 5, true);
  check_scan(bits, 5, true, result.tokens, ctx);
  std::printf("halt: 40 scans halted, idle within %llu cycles, next scan correct\n",
              (unsigned long long)kHaltToIdle);
}

void measure_scans(Bench& bench, BN_CTX* ctx) {
  bench.scan_grant = 1.0;
  bench.token_ready = 1.0;
  struct Case {
    const char* name;
    unsigned bits;
    unsigned width;
    bool signed_digits;
    Pattern pattern;
  };
  const Case cases[] = {
      {"scan_cycles_e65537_w4_binary", 17, 4, false, Pattern::AllOnes},
      {"scan_cycles_2048_w5_binary", 2048, 5, false, Pattern::Uniform},
      {"scan_cycles_4096_w5_binary", 4096, 5, false, Pattern::Uniform},
      {"scan_cycles_4096_w5_signed", 4096, 5, true, Pattern::Uniform},
      {"scan_cycles_521_w5_signed", 521, 5, true, Pattern::Uniform},
  };
  for (const Case& item : cases) {
    std::vector<int> bits = make_exponent(bench.rng(), item.bits, item.pattern);
    if (item.bits == 17) bits = from_text("10000000000000001");
    ScanResult result = run_scan(bench, bits, 0x080, item.width, item.signed_digits);
    check_scan(bits, item.width, item.signed_digits, result.tokens, ctx);
    std::printf("MEASURE %s %llu\n", item.name, (unsigned long long)result.cycles);
  }
}

// =============================================================================
// Tests: entropy pool and fill
// =============================================================================

void settle_pool(Bench& bench, size_t level) {
  uint64_t start = bench.cycle();
  while (bench.pool_model().size() < level) {
    bench.step();
    CHECK(bench.cycle() - start < 20 * level + 100, "pool did not reach %zu words", level);
  }
}

void test_entropy_port(Bench& bench) {
  auto& dut = bench.dut();

  // Ready stays low until the engine is ready
  bench.engine_ready = false;
  bench.ent_offer = 1.0;
  for (int i = 0; i < 10; ++i) {
    bench.step();
    CHECK(!dut.ent_ready_o, "ent_ready_o high before engine_ready_i");
  }
  CHECK(bench.pool_model().empty(), "pool took words before engine_ready_i");

  // Fills to exactly 32 words and then refuses
  bench.engine_ready = true;
  for (int i = 0; i < 60; ++i) bench.step();
  CHECK(bench.pool_model().size() == kPoolWords, "pool holds %zu words, expected %u",
        bench.pool_model().size(), kPoolWords);
  CHECK(!dut.ent_ready_o, "ent_ready_o high with a full pool");
  CHECK(dut.pool_level_o == kPoolWords, "pool level %u with a full pool",
        unsigned(dut.pool_level_o));

  // Engine not ready closes the port again
  bench.engine_ready = false;
  bench.step();
  bench.step();
  CHECK(!dut.ent_ready_o, "ent_ready_o high after engine_ready_i fell");
  bench.engine_ready = true;
  bench.ent_offer = 0.0;
  bench.step();
  std::printf("entropy port: closed before engine ready, full at %u words\n", kPoolWords);
}

unsigned run_fill(Bench& bench, unsigned dest, unsigned count, int cancel_after = -1) {
  auto& dut = bench.dut();
  bench.fill_done().clear();
  bench.fill_writes().clear();
  bench.clear_fill_fail_seen();
  dut.fill_i = (dest << 6) | count;
  dut.fill_valid_i = 1;
  uint64_t start = bench.cycle();
  uint64_t limit = kFillBase + kFillPerWord * count;
  bool accepted = false;
  uint64_t cancel_cycle = 0;
  while (bench.fill_done().empty()) {
    bool ready = dut.fill_ready_o;
    if (accepted && cancel_after >= 0 && bench.cycle() - start >= uint64_t(cancel_after) &&
        !dut.fill_cancel_i) {
      dut.fill_cancel_i = 1;
      cancel_cycle = bench.cycle();
    }
    size_t writes_before = bench.fill_writes().size();
    bench.step();
    if (dut.fill_cancel_i) {
      CHECK(bench.fill_writes().size() == writes_before, "fill wrote while cancel was high");
    }
    if (!accepted && ready) {
      accepted = true;
      dut.fill_valid_i = 0;
    }
    if (dut.fill_cancel_i) {
      CHECK(bench.cycle() - cancel_cycle <= kCancelToDone, "no fill_done %llu cycles after cancel",
            (unsigned long long)kCancelToDone);
    }
    CHECK(bench.cycle() - start < limit, "fill of %u words did not finish within %llu cycles",
          count, (unsigned long long)limit);
  }
  dut.fill_cancel_i = 0;
  CHECK(bench.fill_done().size() == 1, "fill_done pulsed %zu times", bench.fill_done().size());
  bench.step();
  CHECK(bench.fill_done().size() == 1, "fill_done pulsed more than once");
  return bench.fill_done().front();
}

void test_fill(Bench& bench) {
  auto& dut = bench.dut();
  bench.fill_grant = 0.6;
  bench.ent_fail = 0.0;

  // Healthy words, random destinations and counts
  unsigned fills = 0;
  for (unsigned trial = 0; trial < 60; ++trial) {
    bench.ent_offer = 0.7;
    unsigned count = 1 + unsigned(bench.rng()() % 21);
    settle_pool(bench, count);
    bench.ent_offer = (trial % 3 == 0) ? 0.7 : 0.0;
    std::vector<PoolWord> oldest(bench.pool_model().begin(), bench.pool_model().begin() + count);
    unsigned dest = unsigned(bench.rng()() % (kOpmemWords - count));
    unsigned status = run_fill(bench, dest, count);
    CHECK(status == kStOk, "fill of %u healthy words ended with status %02x", count, status);
    CHECK(bench.fill_writes().size() == count, "fill wrote %zu words, asked %u",
          bench.fill_writes().size(), count);
    for (unsigned i = 0; i < count; ++i) {
      CHECK(bench.opmem()[dest + i] == oldest[i].data, "word %u of fill at %u is wrong", i, dest);
      CHECK(bench.fill_writes()[i].first == dest + i, "fill write %u went to %u", i,
            bench.fill_writes()[i].first);
    }
    ++fills;
  }

  // Count zero
  CHECK(run_fill(bench, 0x300, 0) == kStOk, "empty fill not OK");
  CHECK(bench.fill_writes().empty(), "empty fill wrote words");

  // Health flag inside and outside the copied words
  bench.ent_offer = 0.0;
  for (int i = 0; i < 40; ++i) bench.step();
  size_t held = bench.pool_model().size();
  if (held > 0) CHECK(run_fill(bench, 0x400, unsigned(held)) == kStOk, "draining fill failed");
  unsigned flagged = 0;
  for (unsigned trial = 0; trial < 30; ++trial) {
    bench.ent_offer = 1.0;
    bench.ent_fail = 0.15;
    settle_pool(bench, 12);
    bench.ent_offer = 0.0;
    bench.ent_fail = 0.0;
    for (int i = 0; i < 4; ++i) bench.step();
    unsigned count = 1 + unsigned(bench.rng()() % 12);
    bool expect_fail = false;
    for (unsigned i = 0; i < count; ++i) expect_fail = expect_fail || bench.pool_model()[i].fail;
    unsigned status = run_fill(bench, 0x500, count);
    CHECK(status == (expect_fail ? kStEntropy : kStOk),
          "fill of %u words with health flag %d ended with status %02x", count, expect_fail,
          status);
    flagged += expect_fail;
    size_t rest = bench.pool_model().size();
    if (rest > 0) {
      bool rest_fail = false;
      for (const PoolWord& word : bench.pool_model()) rest_fail = rest_fail || word.fail;
      unsigned rest_status = run_fill(bench, 0x600, unsigned(rest));
      CHECK(rest_status == (rest_fail ? kStEntropy : kStOk),
            "fill of the remaining %zu words ended with %02x", rest, rest_status);
    }
  }
  CHECK(flagged > 0 && flagged < 30, "health test drew %u flagged fills of 30", flagged);

  // Cancel while waiting for words and while writing
  bench.ent_offer = 0.0;
  for (unsigned trial = 0; trial < 20; ++trial) {
    unsigned count = 20;
    size_t before = bench.pool_model().size();
    unsigned status = run_fill(bench, 0x700, count, int(bench.rng()() % 6));
    CHECK(status == kStAborted, "cancelled fill ended with %02x", status);
    CHECK(bench.pool_model().size() + bench.fill_writes().size() == before,
          "cancelled fill lost pool words");
    bench.ent_offer = 1.0;
    settle_pool(bench, 8);
    bench.ent_offer = 0.0;
  }
  // Cancel of a fill that has every word
  bench.ent_offer = 1.0;
  settle_pool(bench, 30);
  bench.ent_offer = 0.0;
  bench.fill_grant = 0.2;
  unsigned status = run_fill(bench, 0x780, 30, 4);
  CHECK(status == kStAborted, "cancelled full fill ended with %02x", status);
  CHECK(bench.fill_writes().size() < 30, "cancelled fill wrote every word");
  bench.fill_grant = 1.0;
  CHECK(dut.fill_ready_o, "fill not ready after cancel");
  std::printf("fill: %u healthy fills, %u of 30 with a flagged word, 21 cancels\n", fills,
              flagged);
}

// A fill on the load side while a scan runs on the compute side
// =============================================================================
// Blinding and exponent reads
// =============================================================================

uint64_t bn_word(const BIGNUM* value, unsigned index) {
  std::vector<unsigned char> bytes(8 * (index + 1) + 8 * 130, 0);
  BN_bn2lebinpad(value, bytes.data(), int(bytes.size()));
  uint64_t word = 0;
  for (unsigned b = 0; b < 8; ++b) word |= uint64_t(bytes[8 * index + b]) << (8 * b);
  return word;
}

// Seeded random value of words 64-bit words
void bn_random_words(Bench& bench, BIGNUM* value, unsigned words, bool top, bool odd) {
  BN_zero(value);
  for (unsigned i = words; i-- > 0;) {
    BN_lshift(value, value, 64);
    uint64_t word = bench.rng()();
    if (top && i == words - 1) word |= 1ull << 63;
    if (odd && i == 0) word |= 1;
    BN_add_word(value, word);
  }
}

// Blind request fields, low bits first: dest, constant, random, modulus,
// exponent (11 bits each), words (7), scalar (1), operation (1)
uint64_t blind_request(unsigned op, unsigned words, unsigned exponent, unsigned modulus,
                       unsigned random, unsigned dest, bool scalar = false,
                       unsigned constant = 0) {
  return uint64_t(dest) | (uint64_t(constant) << 11) | (uint64_t(random) << 22) |
         (uint64_t(modulus) << 33) | (uint64_t(exponent) << 44) | (uint64_t(words) << 55) |
         (uint64_t(scalar) << 62) | (uint64_t(op) << 63);
}

// Runs one request with the port refusing grants at random, and returns the
// word a read answers
uint64_t run_blind(Bench& bench, uint64_t request, unsigned limit, uint64_t* cycles = nullptr) {
  auto& dut = bench.dut();
  bench.blind_active = true;
  dut.blind_req_i = request;
  dut.blind_valid_i = 1;
  uint64_t start = bench.cycle();
  bool accepted = false;
  uint64_t data = 0;
  while (true) {
    bool ready = dut.blind_ready_o;
    bench.step();
    if (!accepted && ready) {
      accepted = true;
      dut.blind_valid_i = 0;
    }
    if (dut.blind_done_o[2] & 1) {
      data = uint64_t(dut.blind_done_o[0]) | (uint64_t(dut.blind_done_o[1]) << 32);
      break;
    }
    CHECK(bench.cycle() - start < limit, "blinding request not done within %u cycles", limit);
  }
  if (cycles) *cycles = bench.cycle() - start;
  bench.step();
  CHECK(!(dut.blind_done_o[2] & 1), "blind done pulsed twice");
  bench.blind_active = false;
  return data;
}

void test_blind(Bench& bench, BN_CTX* ctx) {
  bench.scan_grant = 0.6;
  unsigned cases = 0;
  const unsigned sizes[] = {3, 8, 9, 16, 17, 32, 33, 64};
  const uint64_t randoms[] = {0, ~0ull, 1, 0};
  for (unsigned trial = 0; trial < 16; ++trial) {
    unsigned words = sizes[trial % 8];
    uint64_t random = trial < 4 ? randoms[trial] : bench.rng()();
    unsigned exponent = 0, modulus = 80, rand_addr = 997, dest = 160;
    BIGNUM* d = BN_new();
    BIGNUM* m = BN_new();
    bn_random_words(bench, d, words, false, false);
    bn_random_words(bench, m, words, true, true);
    if (trial == 1) BN_set_bit(d, int(64 * words) - 1);
    if (trial == 2) {
      // All-ones operands carry through every word
      BN_zero(d);
      BN_set_bit(d, int(64 * words));
      BN_sub_word(d, 1);
      BN_copy(m, d);
    }
    for (unsigned i = 0; i < words; ++i) {
      bench.opmem()[exponent + i] = bn_word(d, i);
      bench.opmem()[modulus + i] = bn_word(m, i);
    }
    // Words above the operands must not be read as part of them
    for (unsigned i = words; i < words + 4; ++i) {
      bench.opmem()[exponent + i] = bench.rng()();
      bench.opmem()[modulus + i] = bench.rng()();
    }
    for (unsigned i = 0; i < words + 2; ++i) bench.opmem()[dest + i] = bench.rng()();
    bench.opmem()[rand_addr] = random;
    run_blind(bench, blind_request(0, words, exponent, modulus, rand_addr, dest),
              40 * (words + 4));

    BIGNUM* expected = BN_new();
    BIGNUM* product = BN_new();
    BIGNUM* r = BN_new();
    BN_copy(product, m);
    BN_sub_word(product, 1);
    BN_set_word(r, random);
    BN_mul(product, product, r, ctx);
    BN_add(expected, d, product);
    for (unsigned i = 0; i < words + 2; ++i) {
      CHECK(bench.opmem()[dest + i] == bn_word(expected, i),
            "blinded word %u of %u: %016llx, expected %016llx (r %016llx)", i, words,
            (unsigned long long)bench.opmem()[dest + i],
            (unsigned long long)bn_word(expected, i), (unsigned long long)random);
    }

    // A read returns the word as it stands
    unsigned index = unsigned(bench.rng()() % (words + 2));
    uint64_t word = run_blind(bench, blind_request(1, 0, dest + index, 0, 0, 0), 40);
    CHECK(word == bench.opmem()[dest + index], "read of word %u returned %016llx", index,
          (unsigned long long)word);
    BN_free(d);
    BN_free(m);
    BN_free(expected);
    BN_free(product);
    BN_free(r);
    ++cases;
  }
  bench.scan_grant = 1.0;
  std::printf("blinding: %u exponents of 3 to 64 words and their word reads\n", cases);

  // Cycle count of exponent blinding with every grant given
  for (unsigned words : {16u, 32u}) {
    bench.opmem()[997] = bench.rng()();
    uint64_t cycles = 0;
    run_blind(bench, blind_request(0, words, 0, 80, 997, 160), 40 * (words + 4), &cycles);
    std::printf("MEASURE blind_cycles_%u %llu\n", words, (unsigned long long)cycles);
  }
}

// =============================================================================
// Scalar blinding
// =============================================================================

// Multiplier of the scalar blinding: r with bit 0 replaced by the inverse of
// bit 0 of c, plus c, which is always odd
void blind_multiple(BIGNUM* factor, uint64_t random, const BIGNUM* c) {
  uint64_t low = (random & ~1ull) | (BN_is_odd(c) ? 0ull : 1ull);
  BN_set_word(factor, low);
  BN_add(factor, factor, c);
}

// a' = a + (r + c) n over words + 3 words, with c = ceil(2^(t + 65) / n)
void test_scalar_blind(Bench& bench, BN_CTX* ctx) {
  const int curves[] = {NID_X9_62_prime256v1, NID_secp384r1, NID_secp521r1};
  unsigned cases = 0;
  const unsigned exponent = 0, modulus = 80, rand_addr = 997, constant = 300, dest = 160;
  for (int nid : curves) {
    EC_GROUP* group = EC_GROUP_new_by_curve_name(nid);
    BIGNUM* n = BN_dup(EC_GROUP_get0_order(group));
    EC_GROUP_free(group);
    unsigned t = unsigned(BN_num_bits(n));
    unsigned words = (t + 63) / 64;
    BIGNUM* c = BN_new();
    BIGNUM* rem = BN_new();
    BIGNUM* limit = BN_new();
    BN_zero(limit);
    BN_set_bit(limit, int(t + 65));
    BN_div(c, rem, limit, n, ctx);
    if (!BN_is_zero(rem)) BN_add_word(c, 1);
    CHECK(BN_num_bits(c) <= 128, "c does not fit two words");

    std::vector<uint64_t> cycle_counts;
    unsigned even_sums = 0, odd_sums = 0;
    for (unsigned trial = 0; trial < 9; ++trial) {
      bench.scan_grant = trial < 4 ? 1.0 : 0.6;
      BIGNUM* a = BN_new();
      if (trial == 0 || trial == 1 || trial == 5) {
        BN_copy(a, n);
        BN_sub_word(a, 1);
      } else if (trial == 2) {
        BN_zero(a);
      } else {
        bn_random_words(bench, a, words, false, false);
        BN_nnmod(a, a, n, ctx);
      }
      uint64_t random = trial == 0 ? 0 : (trial == 1 || trial == 2) ? ~0ull : bench.rng()();
      // Trials 7 and 8 give r + c even and odd before bit 0 is replaced
      if (trial == 7) random = (random & ~1ull) | (BN_is_odd(c) ? 1ull : 0ull);
      if (trial == 8) random = (random & ~1ull) | (BN_is_odd(c) ? 0ull : 1ull);
      if (((random ^ bn_word(c, 0)) & 1) == 0) {
        ++even_sums;
      } else {
        ++odd_sums;
      }
      for (unsigned i = 0; i < words; ++i) {
        bench.opmem()[exponent + i] = bn_word(a, i);
        bench.opmem()[modulus + i] = bn_word(n, i);
      }
      // Words above the operands must not be read as part of them
      for (unsigned i = words; i < words + 4; ++i) {
        bench.opmem()[exponent + i] = bench.rng()();
        bench.opmem()[modulus + i] = bench.rng()();
      }
      for (unsigned i = 0; i < words + 4; ++i) bench.opmem()[dest + i] = bench.rng()();
      uint64_t guard = bench.opmem()[dest + words + 3];
      bench.opmem()[rand_addr] = random;
      bench.opmem()[constant] = bn_word(c, 0);
      bench.opmem()[constant + 1] = bn_word(c, 1);
      uint64_t cycles = 0;
      run_blind(bench,
                blind_request(0, words, exponent, modulus, rand_addr, dest, true, constant),
                200 * (words + 6), &cycles);
      if (bench.scan_grant >= 1.0) cycle_counts.push_back(cycles);

      BIGNUM* expected = BN_new();
      BIGNUM* factor = BN_new();
      blind_multiple(factor, random, c);
      CHECK(BN_is_odd(factor), "reference r + c is even");
      BN_mul(expected, factor, n, ctx);
      BN_add(expected, expected, a);
      CHECK(unsigned(BN_num_bits(expected)) == t + 66,
            "reference a' has its top bit at %d, not t + 65", BN_num_bits(expected) - 1);
      for (unsigned i = 0; i < words + 3; ++i) {
        CHECK(bench.opmem()[dest + i] == bn_word(expected, i),
              "scalar blinded word %u of %u: %016llx, expected %016llx (r %016llx)", i, words + 3,
              (unsigned long long)bench.opmem()[dest + i],
              (unsigned long long)bn_word(expected, i), (unsigned long long)random);
      }
      CHECK(bench.opmem()[dest + words + 3] == guard, "scalar blinding wrote past words + 3");
      BN_free(a);
      BN_free(expected);
      BN_free(factor);
      ++cases;
    }
    CHECK(even_sums > 0 && odd_sums > 0, "scalar blinding at %u words: %u even and %u odd r + c",
          words, even_sums, odd_sums);
    for (uint64_t count : cycle_counts) {
      CHECK(count == cycle_counts.front(), "scalar blinding at %u words took %llu and %llu cycles",
            words, (unsigned long long)cycle_counts.front(), (unsigned long long)count);
    }
    std::printf("MEASURE scalar_blind_cycles_%u %llu\n", words,
                (unsigned long long)cycle_counts.front());
    BN_free(n);
    BN_free(c);
    BN_free(rem);
    BN_free(limit);
  }
  bench.scan_grant = 1.0;

  // A constant of two full words carries t = r + c into its third word, which
  // the curve constants never do
  for (unsigned words : {4u, 6u, 9u}) {
    BIGNUM* n = BN_new();
    BIGNUM* a = BN_new();
    BIGNUM* c = BN_new();
    bn_random_words(bench, n, words, true, true);
    bn_random_words(bench, a, words, false, false);
    BN_nnmod(a, a, n, ctx);
    BN_zero(c);
    BN_set_bit(c, 128);
    BN_sub_word(c, 1 + (bench.rng()() & 0xffff));
    uint64_t random = ~0ull - (bench.rng()() & 0xff);
    for (unsigned i = 0; i < words; ++i) {
      bench.opmem()[exponent + i] = bn_word(a, i);
      bench.opmem()[modulus + i] = bn_word(n, i);
    }
    for (unsigned i = 0; i < words + 4; ++i) bench.opmem()[dest + i] = bench.rng()();
    bench.opmem()[rand_addr] = random;
    bench.opmem()[constant] = bn_word(c, 0);
    bench.opmem()[constant + 1] = bn_word(c, 1);
    run_blind(bench, blind_request(0, words, exponent, modulus, rand_addr, dest, true, constant),
              200 * (words + 6));
    BIGNUM* expected = BN_new();
    blind_multiple(expected, random, c);
    CHECK(BN_num_bits(expected) == 129, "r + c does not reach its third word");
    BN_mul(expected, expected, n, ctx);
    BN_add(expected, expected, a);
    for (unsigned i = 0; i < words + 3; ++i) {
      CHECK(bench.opmem()[dest + i] == bn_word(expected, i),
            "blinded word %u of %u with a full constant: %016llx, expected %016llx", i, words + 3,
            (unsigned long long)bench.opmem()[dest + i],
            (unsigned long long)bn_word(expected, i));
    }
    BN_free(n);
    BN_free(a);
    BN_free(c);
    BN_free(expected);
    ++cases;
  }
  std::printf("scalar blinding: %u scalars on the P-256, P-384 and P-521 orders and on random "
              "moduli with a full constant\n",
              cases);
}

void test_concurrent(Bench& bench, BN_CTX* ctx) {
  auto& dut = bench.dut();
  for (unsigned trial = 0; trial < 6; ++trial) {
    bench.ent_offer = 1.0;
    settle_pool(bench, 24);
    bench.ent_offer = 0.5;
    bench.fill_grant = 0.5;
    bench.scan_grant = 0.8;
    bench.token_ready = 0.7;

    unsigned length = 500 + unsigned(bench.rng()() % 3500);
    std::vector<int> bits = make_exponent(bench.rng(), length, Pattern::Uniform);
    unsigned words = (length + 63) / 64;
    unsigned addr = 1024 + unsigned(bench.rng()() % (1024 - words - 1));
    for (unsigned w = 0; w < words; ++w) {
      uint64_t word = 0;
      for (unsigned b = 0; b < 64 && w * 64 + b < length; ++b) {
        word |= uint64_t(bits[w * 64 + b]) << b;
      }
      bench.opmem()[addr + w] = word;
    }
    bench.read_low = addr;
    bench.read_high = addr + words - 1;
    std::vector<PoolWord> oldest(bench.pool_model().begin(), bench.pool_model().begin() + 20);

    bench.tokens().clear();
    bench.fill_done().clear();
    bench.fill_writes().clear();
    CHECK(dut.scan_ready_o && dut.fill_ready_o, "units not ready for the concurrent trial");
    dut.scan_req_i = pack_scan(addr, length, 4, trial & 1);
    dut.scan_valid_i = 1;
    dut.fill_i = (0x010u << 6) | 20u;
    dut.fill_valid_i = 1;
    bench.step();
    dut.scan_valid_i = 0;
    dut.fill_valid_i = 0;
    uint64_t start = bench.cycle();
    uint64_t limit = kScanBase + kScanBasePerWord * (words + 1);
    while (bench.tokens().empty() || !bench.tokens().back().last || bench.fill_done().empty()) {
      bench.step();
      CHECK(bench.cycle() - start < limit, "concurrent scan and fill did not finish in %llu cycles",
            (unsigned long long)limit);
    }
    check_scan(bits, 4, trial & 1, bench.tokens(), ctx);
    CHECK(bench.fill_done().size() == 1 && bench.fill_done().front() == kStOk,
          "concurrent fill did not end OK");
    for (unsigned i = 0; i < 20; ++i) {
      CHECK(bench.opmem()[0x010 + i] == oldest[i].data, "concurrent fill word %u wrong", i);
    }
    for (int i = 0; i < 2; ++i) bench.step();
  }
  bench.ent_offer = 0.0;
  bench.fill_grant = 1.0;
  bench.scan_grant = 1.0;
  bench.token_ready = 1.0;
  std::printf("concurrent: 6 scans with a fill running beside them\n");
}

}  // namespace

// =============================================================================
// Main
// =============================================================================

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  uint64_t seed = kDefaultSeed;
  unsigned random_per_setting = 24;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+random=", 0) == 0) random_per_setting = unsigned(std::stoul(arg.substr(8)));
  }
  std::printf("seed %llu\n", (unsigned long long)seed);

  BN_CTX* ctx = BN_CTX_new();
  int result = 0;
  try {
    Bench bench(context.get(), seed);
    bench.reset();
    test_entropy_port(bench);
    test_paper_examples(bench, ctx);
    test_width_clamp(bench, ctx);
    test_random_scans(bench, ctx, random_per_setting);
    test_halt(bench, ctx);
    measure_scans(bench, ctx);
    test_fill(bench);
    test_concurrent(bench, ctx);
    test_blind(bench, ctx);
    test_scalar_blind(bench, ctx);
    std::printf("cycles %llu\n", (unsigned long long)bench.cycle());
    std::printf("PASS pri_recode\n");
  } catch (const std::exception& error) {
    std::printf("FAIL pri_recode: %s\n", error.what());
    result = 1;
  }
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  BN_CTX_free(ctx);
  return result;
}
