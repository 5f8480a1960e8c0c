// =============================================================================
// tb_ecc.cpp : point sequencer testbench against OpenSSL EC arithmetic
// =============================================================================

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_ecc.h"
#include "Vtb_ecc__Dpi.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr int kLanes = 4;
constexpr int kWindowWords = 1024;
constexpr int kNumConsts = 9;
constexpr int kRegConst = 15;
constexpr int kExpBits = 521;
constexpr int kCurveSlots = 16;
constexpr uint64_t kSweepTimeout = 2000;
constexpr uint64_t kPortTimeout = 200;       // cycles for one row of the load port
constexpr uint64_t kWriterTimeout = 1000;    // constant writer, request to done
constexpr uint64_t kJobTimeout = 400000;     // engine, start to done
constexpr uint64_t kHaltTimeout = 400;       // halt to every unit idle
constexpr uint64_t kDefaultSeed = 0x65636331;

enum Status : uint8_t {
  kOk = 0x00,
  kPointOffCurve = 0x17,
  kPointInfinity = 0x18,
  kBadCurve = 0x24,
};

enum Entry : uint8_t { kValidate = 0, kDouble = 1, kAdd = 2, kAffine = 3 };

enum Const { kP, kN, kA, kB, kGx, kGy, kC, kR2, kOne };

enum Curve { kP256 = 0, kP384 = 1, kP521 = 2, kX25519 = 3 };

using Words = std::vector<uint64_t>;

// =============================================================================
// BIGNUM helpers
// =============================================================================

struct BnDeleter {
  void operator()(BIGNUM *bn) const { BN_free(bn); }
};
struct GroupDeleter {
  void operator()(EC_GROUP *group) const { EC_GROUP_free(group); }
};
struct PointDeleter {
  void operator()(EC_POINT *point) const { EC_POINT_free(point); }
};
struct CtxDeleter {
  void operator()(BN_CTX *ctx) const { BN_CTX_free(ctx); }
};
using Bn = std::unique_ptr<BIGNUM, BnDeleter>;
using Group = std::unique_ptr<EC_GROUP, GroupDeleter>;
using Point = std::unique_ptr<EC_POINT, PointDeleter>;

std::unique_ptr<BN_CTX, CtxDeleter> g_ctx(BN_CTX_new());

Bn bn_new() { return Bn(BN_new()); }
Bn bn_copy(const BIGNUM *bn) { return Bn(BN_dup(bn)); }
Bn bn_word(uint64_t value) {
  Bn bn = bn_new();
  BN_set_word(bn.get(), value);
  return bn;
}

Bn bn_from_words(const Words &words) {
  std::vector<unsigned char> bytes(words.size() * 8);
  for (size_t i = 0; i < words.size(); i++) {
    for (int b = 0; b < 8; b++) bytes[i * 8 + b] = uint8_t(words[i] >> (8 * b));
  }
  return Bn(BN_lebin2bn(bytes.data(), int(bytes.size()), nullptr));
}

Words bn_to_words(const BIGNUM *bn, int count) {
  std::vector<unsigned char> bytes(size_t(count) * 8, 0);
  BN_bn2lebinpad(bn, bytes.data(), int(bytes.size()));
  Words words(count, 0);
  for (int i = 0; i < count; i++) {
    for (int b = 0; b < 8; b++) words[i] |= uint64_t(bytes[i * 8 + b]) << (8 * b);
  }
  return words;
}

Bn bn_from_hex(const char *hex) {
  BIGNUM *bn = nullptr;
  BN_hex2bn(&bn, hex);
  return Bn(bn);
}

std::string bn_hex(const BIGNUM *bn) {
  char *text = BN_bn2hex(bn);
  std::string result(text);
  OPENSSL_free(text);
  return result;
}

Bn mod_mul(const BIGNUM *a, const BIGNUM *b, const BIGNUM *p) {
  Bn r = bn_new();
  BN_mod_mul(r.get(), a, b, p, g_ctx.get());
  return r;
}

Bn mod_sqr(const BIGNUM *a, const BIGNUM *p) { return mod_mul(a, a, p); }

// Seeded randomness, so every run repeats from its printed seed
std::mt19937_64 g_rng;

Bn bn_random_below(const BIGNUM *limit) {
  int bytes = BN_num_bytes(limit) + 8;
  std::vector<unsigned char> buffer(bytes);
  for (auto &byte : buffer) byte = uint8_t(g_rng());
  Bn value(BN_bin2bn(buffer.data(), bytes, nullptr));
  BN_mod(value.get(), value.get(), limit, g_ctx.get());
  return value;
}

Bn bn_random_nonzero_below(const BIGNUM *limit) {
  Bn bound = bn_copy(limit);
  BN_sub_word(bound.get(), 1);
  Bn value = bn_random_below(bound.get());
  BN_add_word(value.get(), 1);
  return value;
}

// =============================================================================
// Failures
// =============================================================================

std::vector<std::string> g_failures;
bool g_trace = false;
int g_checks = 0;

void check(bool condition, const std::string &what) {
  g_checks++;
  if (!condition) {
    g_failures.push_back(what);
    std::printf("ERROR %s\n", what.c_str());
  }
}

// =============================================================================
// Curve models
// =============================================================================

struct CurveModel {
  std::string name;
  int number = 0;        // curve field of the job
  Group group;
  Bn p, a, b, n, gx, gy;
  bool has_generator = false;
  int words = 0;
  bool a_minus3 = false;  // flag given to the engine
  std::vector<Words> consts;
};

int words_of_bits(int bits) { return std::max(3, (bits + 63) / 64); }
int pad4(int words) { return (words + 3) & ~3; }

// Constants as the window holds them, computed from the group's own values
void derive_constants(CurveModel &model) {
  model.words = words_of_bits(BN_num_bits(model.p.get()));
  Bn r = bn_new();
  BN_lshift(r.get(), BN_value_one(), 64 * model.words);
  Bn r_mod = bn_new();
  BN_mod(r_mod.get(), r.get(), model.p.get(), g_ctx.get());
  Bn r2 = mod_sqr(r_mod.get(), model.p.get());
  Bn zero = bn_new();
  BN_zero(zero.get());
  Bn c = bn_new();
  BN_zero(c.get());
  if (model.has_generator) {
    int t = BN_num_bits(model.n.get());
    Bn top = bn_new();
    BN_lshift(top.get(), BN_value_one(), t + 65);
    BN_add(top.get(), top.get(), model.n.get());
    BN_sub_word(top.get(), 1);
    BN_div(c.get(), nullptr, top.get(), model.n.get(), g_ctx.get());
  }
  const BIGNUM *values[kNumConsts] = {
      model.p.get(),
      model.has_generator ? model.n.get() : zero.get(),
      nullptr,
      nullptr,
      nullptr,
      nullptr,
      c.get(),
      r2.get(),
      r_mod.get(),
  };
  Bn a_mont = mod_mul(model.a.get(), r_mod.get(), model.p.get());
  Bn b_mont = mod_mul(model.b.get(), r_mod.get(), model.p.get());
  Bn gx_mont = model.has_generator ? mod_mul(model.gx.get(), r_mod.get(), model.p.get())
                                   : bn_copy(zero.get());
  Bn gy_mont = model.has_generator ? mod_mul(model.gy.get(), r_mod.get(), model.p.get())
                                   : bn_copy(zero.get());
  values[kA] = a_mont.get();
  values[kB] = b_mont.get();
  values[kGx] = gx_mont.get();
  values[kGy] = gy_mont.get();
  model.consts.clear();
  for (const BIGNUM *value : values) model.consts.push_back(bn_to_words(value, pad4(model.words)));
}

CurveModel named_curve(const char *name, int nid, int number) {
  CurveModel model;
  model.name = name;
  model.number = number;
  model.group.reset(EC_GROUP_new_by_curve_name(nid));
  model.p = bn_new();
  model.a = bn_new();
  model.b = bn_new();
  model.n = bn_new();
  model.gx = bn_new();
  model.gy = bn_new();
  EC_GROUP_get_curve(model.group.get(), model.p.get(), model.a.get(), model.b.get(), g_ctx.get());
  EC_GROUP_get_order(model.group.get(), model.n.get(), g_ctx.get());
  EC_POINT_get_affine_coordinates(model.group.get(), EC_GROUP_get0_generator(model.group.get()),
                                  model.gx.get(), model.gy.get(), g_ctx.get());
  model.has_generator = true;
  Bn minus3 = bn_copy(model.p.get());
  BN_sub_word(minus3.get(), 3);
  model.a_minus3 = BN_cmp(minus3.get(), model.a.get()) == 0;
  derive_constants(model);
  return model;
}

// Short Weierstrass curve over the P-256 prime with a and b read from a
// test-case file
CurveModel custom_curve(const std::string &path) {
  std::ifstream file(path);
  std::string line, key, value;
  Bn a, b;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    fields >> key >> value;
    if (key == "a") a = bn_from_hex(value.c_str());
    if (key == "b") b = bn_from_hex(value.c_str());
  }
  CurveModel model;
  model.name = "P-256 prime, a and b from " + path.substr(path.find_last_of('/') + 1);
  model.number = kP256;
  if (!a || !b) {
    check(false, "custom curve: no a or b in " + path);
    return model;
  }
  Group reference(EC_GROUP_new_by_curve_name(NID_X9_62_prime256v1));
  model.p = bn_new();
  EC_GROUP_get_curve(reference.get(), model.p.get(), nullptr, nullptr, g_ctx.get());
  model.a = std::move(a);
  model.b = std::move(b);

  // 4a^3 + 27b^2 must not vanish
  Bn a3 = mod_mul(mod_sqr(model.a.get(), model.p.get()).get(), model.a.get(), model.p.get());
  Bn b2 = mod_sqr(model.b.get(), model.p.get());
  Bn disc = bn_new();
  Bn four = bn_word(4), twenty_seven = bn_word(27);
  Bn left = mod_mul(four.get(), a3.get(), model.p.get());
  Bn right = mod_mul(twenty_seven.get(), b2.get(), model.p.get());
  BN_mod_add(disc.get(), left.get(), right.get(), model.p.get(), g_ctx.get());
  check(!BN_is_zero(disc.get()), "custom curve is singular");

  model.group.reset(
      EC_GROUP_new_curve_GFp(model.p.get(), model.a.get(), model.b.get(), g_ctx.get()));
  check(model.group != nullptr, "custom curve: EC_GROUP_new_curve_GFp failed");
  model.has_generator = false;
  Bn minus3 = bn_copy(model.p.get());
  BN_sub_word(minus3.get(), 3);
  check(BN_cmp(minus3.get(), model.a.get()) != 0, "custom curve has a = -3");
  model.a_minus3 = false;
  derive_constants(model);
  return model;
}

Point random_point(const CurveModel &model) {
  Point point(EC_POINT_new(model.group.get()));
  if (model.has_generator) {
    Bn k = bn_random_nonzero_below(model.n.get());
    EC_POINT_mul(model.group.get(), point.get(), k.get(), nullptr, nullptr, g_ctx.get());
    return point;
  }
  for (int attempt = 0; attempt < 200; attempt++) {
    Bn x = bn_random_below(model.p.get());
    if (EC_POINT_set_compressed_coordinates(model.group.get(), point.get(), x.get(),
                                            int(g_rng() & 1), g_ctx.get()) == 1) {
      return point;
    }
  }
  check(false, model.name + ": no point found");
  return point;
}

struct Affine {
  Bn x, y;
};

Affine affine_of(const CurveModel &model, const EC_POINT *point) {
  Affine result{bn_new(), bn_new()};
  EC_POINT_get_affine_coordinates(model.group.get(), point, result.x.get(), result.y.get(),
                                  g_ctx.get());
  return result;
}

struct Jacobian {
  Bn x, y, z;
};

// Random Z, or Z = 0 with random X and Y for the point at infinity
Jacobian jacobian_of(const CurveModel &model, const EC_POINT *point) {
  if (EC_POINT_is_at_infinity(model.group.get(), point)) {
    Bn zero = bn_new();
    BN_zero(zero.get());
    return {bn_random_below(model.p.get()), bn_random_below(model.p.get()), std::move(zero)};
  }
  Affine affine = affine_of(model, point);
  Bn z = bn_random_nonzero_below(model.p.get());
  Bn z2 = mod_sqr(z.get(), model.p.get());
  Bn z3 = mod_mul(z2.get(), z.get(), model.p.get());
  return {mod_mul(affine.x.get(), z2.get(), model.p.get()),
          mod_mul(affine.y.get(), z3.get(), model.p.get()), std::move(z)};
}

// =============================================================================
// Testbench table contents
// =============================================================================

struct TableCurve {
  bool known = false;
  bool weierstrass = false;
  bool a_minus3 = false;
  int words = 0;
  int exp_top = 0;
  Words p_minus_2;
  std::vector<Words> consts;
};

TableCurve g_table[kCurveSlots];

void table_load(const CurveModel &model, bool a_minus3) {
  for (auto &entry : g_table) entry = TableCurve();
  TableCurve &entry = g_table[model.number];
  entry.known = true;
  entry.weierstrass = true;
  entry.a_minus3 = a_minus3;
  entry.words = model.words;
  Bn exponent = bn_copy(model.p.get());
  BN_sub_word(exponent.get(), 2);
  entry.exp_top = BN_num_bits(exponent.get()) - 1;
  entry.p_minus_2 = bn_to_words(exponent.get(), (kExpBits + 63) / 64);
  entry.consts = model.consts;
}

}  // namespace

// DPI reads of the testbench table. The epoch argument only forces the
// simulator to call again after a reload.
extern "C" int tb_table_info(int curve, int field, int epoch) {
  (void)epoch;
  if (curve < 0 || curve >= kCurveSlots) return 0;
  const TableCurve &entry = g_table[curve];
  switch (field) {
    case 0: return entry.known;
    case 1: return entry.weierstrass;
    case 2: return entry.a_minus3;
    case 3: return entry.words;
    default: return entry.exp_top;
  }
}

extern "C" int tb_table_exp_bit(int curve, int index, int epoch) {
  (void)epoch;
  if (curve < 0 || curve >= kCurveSlots || index < 0 || index >= kExpBits) return 0;
  const TableCurve &entry = g_table[curve];
  if (entry.p_minus_2.empty()) return 0;
  return int((entry.p_minus_2[index / 64] >> (index % 64)) & 1);
}

extern "C" unsigned long long tb_table_word(int curve, int index, int word, int epoch) {
  (void)epoch;
  if (curve < 0 || curve >= kCurveSlots) return 0;
  const TableCurve &entry = g_table[curve];
  if (index < 0 || index >= int(entry.consts.size())) return 0;
  const Words &value = entry.consts[index];
  return (word >= 0 && word < int(value.size())) ? value[word] : 0;
}

namespace {

// =============================================================================
// Harness
// =============================================================================

uint64_t wide_get(const VlWide<8> &wide, int lane) {
  return uint64_t(wide[2 * lane]) | (uint64_t(wide[2 * lane + 1]) << 32);
}

void wide_set(VlWide<8> &wide, int lane, uint64_t value) {
  wide[2 * lane] = uint32_t(value);
  wide[2 * lane + 1] = uint32_t(value >> 32);
}

struct RunResult {
  bool finished = false;
  uint8_t status = 0xff;
  bool range_checked = false;
  bool range_ok = false;
  uint64_t cycles = 0;
  int products = 0;
  int alu_commands = 0;
};

class Harness {
 public:
  explicit Harness(VerilatedContext *context) : top_(new Vtb_ecc(context)) {}

  void tick() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    cycle_++;
    context_time_++;
    top_->contextp()->time(context_time_);
    if (top_->rst_ni) {
      if (!top_->state_ok_o && !state_reported_) {
        state_reported_ = true;
        check(false, "complement state copy differs at cycle " + std::to_string(cycle_));
      }
      if (top_->fault_o && !fault_reported_) {
        fault_reported_ = true;
        check(false, "array or operand-memory fault at cycle " + std::to_string(cycle_));
      }
    }
  }

  void settle() {
    top_->clk_i = 0;
    top_->eval();
  }

  bool reset() {
    top_->rst_ni = 0;
    top_->start_i = 0;
    top_->halt_i = 0;
    top_->compute_active_i = 0;
    top_->const_valid_i = 0;
    top_->const_cancel_i = 0;
    top_->dma_valid_i = 0;
    top_->table_select_i = 0;
    top_->table_epoch_i = 0;
    top_->trace_i = g_trace;
    top_->owner_map_i = 0xf;
    for (int i = 0; i < 4; i++) tick();
    top_->rst_ni = 1;
    for (uint64_t wait = 0; wait < kSweepTimeout; wait++) {
      tick();
      if (top_->sweep_done_o) return true;
    }
    return false;
  }

  Vtb_ecc *top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }

  // Load-side writes, one four-word row at a time
  bool write_words(int addr, const Words &words) {
    for (size_t row = 0; row < words.size(); row += kLanes) {
      unsigned pending = 0;
      for (int lane = 0; lane < kLanes; lane++) {
        if (row + lane < words.size()) pending |= 1u << lane;
      }
      uint64_t wait = 0;
      while (pending) {
        set_port(addr + int(row), pending, true, words, row);
        settle();
        unsigned granted = top_->dma_gnt_o & pending;
        tick();
        pending &= ~granted;
        if (++wait > kPortTimeout) return false;
      }
    }
    top_->dma_valid_i = 0;
    return true;
  }

  bool read_words(int addr, int count, Words &out) {
    out.assign(count, 0);
    for (int row = 0; row < count; row += kLanes) {
      unsigned pending = 0;
      for (int lane = 0; lane < kLanes; lane++) {
        if (row + lane < count) pending |= 1u << lane;
      }
      unsigned wanted = pending, got = 0;
      uint64_t wait = 0;
      while (got != wanted) {
        set_port(addr + row, pending, false, out, size_t(row));
        settle();
        unsigned granted = top_->dma_gnt_o & pending;
        tick();
        pending &= ~granted;
        for (int lane = 0; lane < kLanes; lane++) {
          if (((top_->dma_rvalid_o >> lane) & 1) && ((wanted >> lane) & 1)) {
            out[row + lane] = wide_get(top_->dma_rdata_o, lane);
            got |= 1u << lane;
          }
        }
        if (++wait > kPortTimeout) return false;
      }
      top_->dma_valid_i = 0;
    }
    return true;
  }

  bool write_constants(int curve, int dest, uint8_t &status) {
    top_->const_curve_i = curve;
    top_->const_dest_i = dest;
    top_->const_valid_i = 1;
    settle();
    uint64_t wait = 0;
    while (!top_->const_ready_o) {
      tick();
      settle();
      if (++wait > kWriterTimeout) return false;
    }
    tick();
    top_->const_valid_i = 0;
    for (wait = 0; wait < kWriterTimeout; wait++) {
      settle();
      if (top_->const_done_valid_o) {
        status = top_->const_done_status_o;
        tick();
        return true;
      }
      tick();
    }
    return false;
  }

  RunResult run(int entry, int curve, int words, int window, int halt_after = -1) {
    RunResult result;
    top_->entry_i = entry;
    top_->job_curve_i = curve;
    top_->job_words_i = words;
    top_->job_window_i = window;
    top_->compute_active_i = 1;
    top_->start_i = 1;
    uint64_t start = cycle_;
    tick();
    top_->start_i = 0;
    for (uint64_t wait = 0; wait < kJobTimeout; wait++) {
      settle();
      if (int64_t(wait) == halt_after) break;
      if (top_->done_valid_o) {
        result.finished = true;
        result.status = top_->done_status_o;
        result.range_checked = top_->done_range_checked_o;
        result.range_ok = top_->done_range_ok_o;
        result.cycles = cycle_ - start;
        tick();
        break;
      }
      result.products += top_->mont_issue_o;
      result.alu_commands += top_->malu_issue_o;
      tick();
    }
    if (halt_after < 0) top_->compute_active_i = 0;
    return result;
  }

  // Holds halt until every unit is idle; reports whether a done pulse leaked
  bool halt(bool &done_seen) {
    done_seen = false;
    top_->halt_i = 1;
    for (uint64_t wait = 0; wait < kHaltTimeout; wait++) {
      settle();
      done_seen |= top_->done_valid_o;
      tick();
      if (top_->idle_o == 0x7) {
        top_->halt_i = 0;
        top_->compute_active_i = 0;
        tick();
        return true;
      }
    }
    top_->halt_i = 0;
    return false;
  }

 private:
  void set_port(int addr, unsigned lanes, bool write, const Words &words, size_t row) {
    top_->dma_valid_i = lanes;
    top_->dma_write_i = write ? lanes : 0;
    uint64_t addrs = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      addrs |= uint64_t((addr + lane) & 0x7ff) << (11 * lane);
      uint64_t value = (write && row + lane < words.size()) ? words[row + lane] : 0;
      wide_set(top_->dma_wdata_i, lane, value);
    }
    top_->dma_addr_i = addrs;
  }

  std::unique_ptr<Vtb_ecc> top_;
  uint64_t cycle_ = 0;
  uint64_t context_time_ = 0;
  bool state_reported_ = false;
  bool fault_reported_ = false;
};

// =============================================================================
// Shipped table
// =============================================================================

void check_shipped_curve(Harness &h, int number, const std::string &name, bool weierstrass,
                         bool a_minus3, int words, const BIGNUM *p,
                         const std::vector<Words> &consts) {
  Vtb_ecc *top = h.top();
  top->check_curve_i = number;
  Bn exponent = bn_copy(p);
  BN_sub_word(exponent.get(), 2);
  top->check_exp_index_i = 0;
  h.settle();
  check(top->check_known_o == 1, name + ": table does not know the curve");
  check(top->check_weierstrass_o == weierstrass, name + ": weierstrass flag");
  check(top->check_a_minus3_o == a_minus3, name + ": a = -3 flag");
  check(top->check_words_o == words, name + ": words");
  check(top->check_exp_top_o == BN_num_bits(exponent.get()) - 1, name + ": top bit of p - 2");
  int mismatched = 0;
  for (int bit = 0; bit < kExpBits; bit++) {
    top->check_exp_index_i = bit;
    h.settle();
    if (top->check_exp_bit_o != BN_is_bit_set(exponent.get(), bit)) mismatched++;
  }
  check(mismatched == 0, name + ": bits of p - 2 differ in " + std::to_string(mismatched));
  for (int index = 0; index < kNumConsts; index++) {
    for (int row = 0; row < 3; row++) {
      top->check_const_i = index;
      top->check_row_i = row;
      h.settle();
      for (int lane = 0; lane < kLanes; lane++) {
        int word = row * kLanes + lane;
        uint64_t expected = word < int(consts[index].size()) ? consts[index][word] : 0;
        check(wide_get(top->check_row_o, lane) == expected,
              name + ": constant " + std::to_string(index) + " word " + std::to_string(word));
      }
    }
  }
}

void check_shipped_table(Harness &h, const std::vector<CurveModel *> &named) {
  for (CurveModel *model : named) {
    check_shipped_curve(h, model->number, model->name + " table", true, true, model->words,
                        model->p.get(), model->consts);
  }

  // Curve25519: p = 2^255 - 19, a24 = 121665, base u = 9 (RFC 7748)
  Bn p = bn_new();
  BN_lshift(p.get(), BN_value_one(), 255);
  BN_sub_word(p.get(), 19);
  int words = 4;
  Bn r = bn_new();
  BN_lshift(r.get(), BN_value_one(), 64 * words);
  BN_mod(r.get(), r.get(), p.get(), g_ctx.get());
  Bn a24 = bn_word(121665), u = bn_word(9);
  Bn zero = bn_new();
  BN_zero(zero.get());
  Bn a24_mont = mod_mul(a24.get(), r.get(), p.get());
  Bn u_mont = mod_mul(u.get(), r.get(), p.get());
  Bn r2 = mod_sqr(r.get(), p.get());
  const BIGNUM *values[kNumConsts] = {p.get(),    zero.get(), a24_mont.get(), zero.get(), u_mont.get(),
                                      zero.get(), zero.get(), r2.get(),       r.get()};
  std::vector<Words> consts;
  for (const BIGNUM *value : values) consts.push_back(bn_to_words(value, pad4(words)));
  check_shipped_curve(h, kX25519, "Curve25519 table", false, false, words, p.get(), consts);

  h.top()->check_curve_i = 7;
  h.settle();
  check(h.top()->check_known_o == 0, "table knows curve 7");
}

// =============================================================================
// Programs
// =============================================================================

struct Config {
  CurveModel *model;
  bool shipped_table;   // else the testbench table with the model's constants
  bool a_minus3;        // flag given to the engine
  unsigned owner_map;   // bit k set: slot k belongs to the point sequencer
  int window;
  std::string label;
};

int reg_addr(const Config &config, int reg) {
  return config.window * kWindowWords + reg * pad4(config.model->words);
}

bool load_reg(Harness &h, const Config &config, int reg, const BIGNUM *value) {
  int words = pad4(config.model->words);
  Words data = bn_to_words(value, words);
  bool fits = BN_num_bits(value) <= 64 * config.model->words;
  check(fits, config.label + ": test value wider than the field");
  return h.write_words(reg_addr(config, reg), data);
}

Bn read_reg(Harness &h, const Config &config, int reg) {
  Words data;
  bool ok = h.read_words(reg_addr(config, reg), config.model->words, data);
  check(ok, config.label + ": read of register " + std::to_string(reg) + " timed out");
  return bn_from_words(data);
}

bool run_checked(Harness &h, const Config &config, int entry, const std::string &what,
                 uint8_t expected_status, RunResult &result) {
  result = h.run(entry, config.model->number, config.model->words, config.window);
  check(result.finished, config.label + " " + what + ": no done within " +
                             std::to_string(kJobTimeout) + " cycles");
  if (!result.finished) return false;
  char text[96];
  std::snprintf(text, sizeof text, ": status 0x%02x, expected 0x%02x", result.status,
                expected_status);
  check(result.status == expected_status, config.label + " " + what + text);
  return result.status == expected_status;
}

void compare_coordinates(Harness &h, const Config &config, const std::string &what,
                         const EC_POINT *expected);

// Every register of the job, printed after a mismatch
void dump_registers(Harness &h, const Config &config) {
  for (int reg = 0; reg < kRegConst; reg++) {
    std::printf("    r%-2d %s\n", reg, bn_hex(read_reg(h, config, reg).get()).c_str());
  }
}

// The engine's Jacobian result against OpenSSL's point
void compare_point(Harness &h, const Config &config, const std::string &what,
                   const EC_POINT *expected) {
  size_t failures = g_failures.size();
  compare_coordinates(h, config, what, expected);
  if (g_failures.size() != failures) dump_registers(h, config);
}

void compare_coordinates(Harness &h, const Config &config, const std::string &what,
                         const EC_POINT *expected) {
  const CurveModel &model = *config.model;
  Bn x = read_reg(h, config, 0), y = read_reg(h, config, 1), z = read_reg(h, config, 2);
  bool below = BN_cmp(x.get(), model.p.get()) < 0 && BN_cmp(y.get(), model.p.get()) < 0 &&
               BN_cmp(z.get(), model.p.get()) < 0;
  check(below, config.label + " " + what + ": coordinate not below p");
  if (EC_POINT_is_at_infinity(model.group.get(), expected)) {
    check(BN_is_zero(z.get()), config.label + " " + what + ": expected infinity, Z = " +
                                   bn_hex(z.get()));
    return;
  }
  if (BN_is_zero(z.get())) {
    check(false, config.label + " " + what + ": result at infinity");
    return;
  }
  Bn z_inv(BN_mod_inverse(nullptr, z.get(), model.p.get(), g_ctx.get()));
  Bn z_inv2 = mod_sqr(z_inv.get(), model.p.get());
  Bn z_inv3 = mod_mul(z_inv2.get(), z_inv.get(), model.p.get());
  Bn ax = mod_mul(x.get(), z_inv2.get(), model.p.get());
  Bn ay = mod_mul(y.get(), z_inv3.get(), model.p.get());
  Affine want = affine_of(model, expected);
  check(BN_cmp(ax.get(), want.x.get()) == 0,
        config.label + " " + what + ": x " + bn_hex(ax.get()) + " expected " + bn_hex(want.x.get()));
  check(BN_cmp(ay.get(), want.y.get()) == 0,
        config.label + " " + what + ": y " + bn_hex(ay.get()) + " expected " + bn_hex(want.y.get()));
}

void check_range_flags(const Config &config, const std::string &what, const RunResult &result) {
  check(result.range_checked && result.range_ok, config.label + " " + what + ": range flags");
}

void test_double(Harness &h, const Config &config, const EC_POINT *point, const std::string &what,
                 uint64_t *cycles) {
  const CurveModel &model = *config.model;
  Jacobian in = jacobian_of(model, point);
  load_reg(h, config, 0, in.x.get());
  load_reg(h, config, 1, in.y.get());
  load_reg(h, config, 2, in.z.get());
  RunResult result;
  if (!run_checked(h, config, kDouble, what, kOk, result)) return;
  check_range_flags(config, what, result);
  Point expected(EC_POINT_new(model.group.get()));
  EC_POINT_dbl(model.group.get(), expected.get(), point, g_ctx.get());
  compare_point(h, config, what, expected.get());
  if (cycles) {
    *cycles = result.cycles;
    std::printf("  %s: %llu cycles, %d products, %d ALU commands\n", what.c_str(),
                (unsigned long long)result.cycles, result.products, result.alu_commands);
  }
}

void test_add(Harness &h, const Config &config, const EC_POINT *first, const EC_POINT *second,
              const std::string &what, uint64_t *cycles) {
  const CurveModel &model = *config.model;
  Jacobian a = jacobian_of(model, first), b = jacobian_of(model, second);
  std::string inputs = "    P " + bn_hex(a.x.get()) + " " + bn_hex(a.y.get()) + " " +
                       bn_hex(a.z.get()) + "\n    Q " + bn_hex(b.x.get()) + " " +
                       bn_hex(b.y.get()) + " " + bn_hex(b.z.get()) + "\n";
  load_reg(h, config, 0, a.x.get());
  load_reg(h, config, 1, a.y.get());
  load_reg(h, config, 2, a.z.get());
  load_reg(h, config, 3, b.x.get());
  load_reg(h, config, 4, b.y.get());
  load_reg(h, config, 5, b.z.get());
  RunResult result;
  if (!run_checked(h, config, kAdd, what, kOk, result)) return;
  check_range_flags(config, what, result);
  Point expected(EC_POINT_new(model.group.get()));
  EC_POINT_add(model.group.get(), expected.get(), first, second, g_ctx.get());
  size_t failures = g_failures.size();
  compare_point(h, config, what, expected.get());
  if (g_failures.size() != failures) std::printf("%s", inputs.c_str());
  if (cycles) {
    *cycles = result.cycles;
    std::printf("  %s: %llu cycles, %d products, %d ALU commands\n", what.c_str(),
                (unsigned long long)result.cycles, result.products, result.alu_commands);
  }
}

// Reference decision: a coordinate not below p is off the curve, (0, 0) is
// the encoding of infinity, and OpenSSL decides the curve equation
uint8_t reference_validate(const CurveModel &model, const BIGNUM *x, const BIGNUM *y) {
  if (BN_cmp(x, model.p.get()) >= 0 || BN_cmp(y, model.p.get()) >= 0) return kPointOffCurve;
  if (BN_is_zero(x) && BN_is_zero(y)) return kPointInfinity;
  Point point(EC_POINT_new(model.group.get()));
  bool set = EC_POINT_set_affine_coordinates(model.group.get(), point.get(), x, y, g_ctx.get()) == 1;
  bool on = set && EC_POINT_is_on_curve(model.group.get(), point.get(), g_ctx.get()) == 1;
  return on ? kOk : kPointOffCurve;
}

void test_validate(Harness &h, const Config &config, const BIGNUM *x, const BIGNUM *y,
                   const std::string &what) {
  load_reg(h, config, 0, x);
  load_reg(h, config, 1, y);
  RunResult result;
  run_checked(h, config, kValidate, what, reference_validate(*config.model, x, y), result);
}

void test_affine(Harness &h, const Config &config, const EC_POINT *point, const std::string &what) {
  const CurveModel &model = *config.model;
  Jacobian in = jacobian_of(model, point);
  load_reg(h, config, 0, in.x.get());
  load_reg(h, config, 1, in.y.get());
  load_reg(h, config, 2, in.z.get());
  bool infinity = EC_POINT_is_at_infinity(model.group.get(), point);
  RunResult result;
  if (!run_checked(h, config, kAffine, what, infinity ? kPointInfinity : kOk, result)) return;
  check_range_flags(config, what, result);
  if (infinity) return;
  Affine want = affine_of(model, point);
  Bn x = read_reg(h, config, 0), y = read_reg(h, config, 1);
  check(BN_cmp(x.get(), want.x.get()) == 0, config.label + " " + what + ": x " + bn_hex(x.get()));
  check(BN_cmp(y.get(), want.y.get()) == 0, config.label + " " + what + ": y " + bn_hex(y.get()));
  std::printf("  %s: %llu cycles\n", what.c_str(), (unsigned long long)result.cycles);
}

void run_config(Harness &h, Config &config, uint32_t epoch, uint64_t *double_cycles,
                uint64_t *add_cycles) {
  CurveModel &model = *config.model;
  std::printf("config %s\n", config.label.c_str());
  h.top()->table_select_i = config.shipped_table ? 0 : 1;
  h.top()->owner_map_i = config.owner_map;
  if (!config.shipped_table) table_load(model, config.a_minus3);
  h.top()->table_epoch_i = epoch;

  // Constants into the window, then read back
  uint8_t status = 0xff;
  int dest = reg_addr(config, kRegConst);
  bool done = h.write_constants(model.number, dest, status);
  check(done, config.label + ": constant writer did not finish");
  check(status == kOk, config.label + ": constant writer status");
  Words window;
  h.read_words(dest, kNumConsts * pad4(model.words), window);
  for (int index = 0; index < kNumConsts; index++) {
    for (int word = 0; word < pad4(model.words); word++) {
      check(window[index * pad4(model.words) + word] == model.consts[index][word],
            config.label + ": window constant " + std::to_string(index) + " word " +
                std::to_string(word));
    }
  }

  // Validation
  Point valid = random_point(model);
  Affine va = affine_of(model, valid.get());
  Bn y_off = bn_copy(va.y.get());
  BN_mod_add(y_off.get(), y_off.get(), BN_value_one(), model.p.get(), g_ctx.get());
  Bn x_big = bn_copy(model.p.get());
  Bn y_big = bn_copy(model.p.get());
  BN_add_word(y_big.get(), 1);
  Bn zero = bn_new();
  BN_zero(zero.get());
  Bn x_zero_y = bn_random_nonzero_below(model.p.get());
  test_validate(h, config, va.x.get(), va.y.get(), "validate on-curve point");
  test_validate(h, config, va.x.get(), y_off.get(), "validate y + 1");
  test_validate(h, config, x_big.get(), va.y.get(), "validate x = p");
  test_validate(h, config, va.x.get(), y_big.get(), "validate y = p + 1");
  test_validate(h, config, zero.get(), zero.get(), "validate (0, 0)");
  test_validate(h, config, zero.get(), x_zero_y.get(), "validate (0, y)");

  // Doubling
  Point infinity(EC_POINT_new(model.group.get()));
  EC_POINT_set_to_infinity(model.group.get(), infinity.get());
  Point p1 = random_point(model);
  Point p2 = random_point(model);
  test_double(h, config, p1.get(), "double", double_cycles);
  test_double(h, config, p2.get(), "double second point", nullptr);
  test_double(h, config, infinity.get(), "double infinity", nullptr);

  // Addition and its exceptional cases
  Point neg(EC_POINT_dup(p1.get(), model.group.get()));
  EC_POINT_invert(model.group.get(), neg.get(), g_ctx.get());
  test_add(h, config, p1.get(), p2.get(), "add", add_cycles);
  test_add(h, config, p1.get(), p1.get(), "add P + P", nullptr);
  test_add(h, config, p1.get(), neg.get(), "add P + (-P)", nullptr);
  test_add(h, config, infinity.get(), p2.get(), "add infinity + Q", nullptr);
  test_add(h, config, p1.get(), infinity.get(), "add P + infinity", nullptr);
  test_add(h, config, infinity.get(), infinity.get(), "add infinity + infinity", nullptr);

  // Affine conversion does not read a, so it runs with the shipped tables
  // only. The inversion takes the same steps for Z = 0, which is run once.
  if (config.shipped_table) test_affine(h, config, p2.get(), "affine");
  if (config.shipped_table && model.number == kP256) {
    test_affine(h, config, infinity.get(), "affine infinity");
  }
}

// Halt in the middle of a doubling, then a clean doubling on the same units
void test_halt(Harness &h, CurveModel &p256) {
  Config config{&p256, true, true, 0xe, 0, "P-256 halt"};
  h.top()->table_select_i = 0;
  h.top()->owner_map_i = config.owner_map;
  uint8_t status = 0xff;
  check(h.write_constants(kP256, reg_addr(config, kRegConst), status) && status == kOk,
        "halt test: constant writer");
  Point point = random_point(p256);
  Jacobian in = jacobian_of(p256, point.get());
  load_reg(h, config, 0, in.x.get());
  load_reg(h, config, 1, in.y.get());
  load_reg(h, config, 2, in.z.get());
  RunResult partial = h.run(kDouble, kP256, p256.words, 0, 300);
  check(!partial.finished, "halt test: doubling finished before the halt");
  bool leaked = false;
  check(h.halt(leaked), "halt: units not idle within " + std::to_string(kHaltTimeout) + " cycles");
  check(!leaked, "halt: done pulsed for the halted job");
  test_double(h, config, point.get(), "double after halt", nullptr);
}

int finish(const std::string &name) {
  std::printf("checks %d, failures %zu\n", g_checks, g_failures.size());
  if (!g_failures.empty()) {
    std::printf("FAIL %s: %s\n", name.c_str(), g_failures.front().c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}

std::string case_path(const char *argv0_dir, const char *name) {
  return std::string(argv0_dir) + "/" + name;
}

}  // namespace

// =============================================================================
// Main
// =============================================================================

int main(int argc, char **argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  uint64_t seed = kDefaultSeed;
  std::string cases_dir = "cases";
  bool halt_only = false;
  std::string only;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "+halt") halt_only = true;
    if (arg.rfind("+only=", 0) == 0) only = arg.substr(6);
    if (arg == "+trace") g_trace = true;
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg.rfind("+cases=", 0) == 0) cases_dir = arg.substr(7);
  }
  std::printf("tb_ecc seed %llu\n", (unsigned long long)seed);
  g_rng.seed(seed);

  const std::string name = halt_only ? "test-pri_ecc-halt" : "test-pri_ecc";
  Harness h(context.get());
  if (!h.reset()) {
    std::printf("FAIL %s: operand memory sweep did not finish\n", name.c_str());
    return 1;
  }

  CurveModel p256 = named_curve("P-256", NID_X9_62_prime256v1, kP256);
  CurveModel p384 = named_curve("P-384", NID_secp384r1, kP384);
  CurveModel p521 = named_curve("P-521", NID_secp521r1, kP521);
  if (halt_only) {
    test_halt(h, p256);
    return finish(name);
  }
  CurveModel custom = custom_curve(case_path(cases_dir.c_str(), "pri_ecc_curve_general_a.txt"));
  check(p256.a_minus3 && p384.a_minus3 && p521.a_minus3, "NIST curves have a = -3");

  check_shipped_table(h, {&p256, &p384, &p521});

  // Slots 1 to 3 as in ECDSA_SIGN, all four, and one slot alone
  std::vector<Config> configs = {
      {&p256, true, true, 0xe, 0, "P-256"},
      {&p384, true, true, 0xf, 1, "P-384"},
      {&p521, true, true, 0xe, 0, "P-521"},
      {&p256, false, false, 0x4, 1, "P-256 general a"},
      {&p384, false, false, 0xe, 0, "P-384 general a"},
      {&p521, false, false, 0xf, 1, "P-521 general a"},
  };
  if (custom.group) configs.push_back({&custom, false, false, 0xe, 0, "general curve"});

  uint64_t double_cycles = 0, add_cycles = 0;
  uint32_t epoch = 1;
  for (Config &config : configs) {
    if (!only.empty() && config.label != only) continue;
    bool report = config.label == "P-256";
    run_config(h, config, epoch++, report ? &double_cycles : nullptr,
               report ? &add_cycles : nullptr);
  }

  // Curve checks at start: Curve25519 and an unknown curve have no
  // Weierstrass programs, and the writer refuses an unknown curve
  h.top()->table_select_i = 0;
  h.top()->owner_map_i = 0xe;
  RunResult result = h.run(kDouble, kX25519, 4, 0);
  check(result.finished && result.status == kBadCurve, "Curve25519 doubling not refused");
  result = h.run(kDouble, 7, 4, 0);
  check(result.finished && result.status == kBadCurve, "curve 7 doubling not refused");
  uint8_t status = 0;
  check(h.write_constants(7, 0, status) && status == kBadCurve, "writer accepted curve 7");

  std::printf("cycles P-256 doubling entry: %llu\n", (unsigned long long)double_cycles);
  std::printf("cycles P-256 addition entry: %llu\n", (unsigned long long)add_cycles);
  return finish(name);
}
