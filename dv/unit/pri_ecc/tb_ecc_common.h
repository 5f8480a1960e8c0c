// =============================================================================
// tb_ecc_common.h : shared harness of the point sequencer testbenches
// =============================================================================

// Holds the DPI table reads as well, so each bench includes it from exactly
// one file.

#ifndef TB_ECC_COMMON_H
#define TB_ECC_COMMON_H

#include <openssl/bn.h>
#include <openssl/ec.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_ecc.h"
#include "Vtb_ecc__Dpi.h"
#include "verilated.h"

namespace ecc_tb {

// =============================================================================
// Constants
// =============================================================================

constexpr int kLanes = 4;
constexpr int kWindowWords = 1024;
constexpr int kNumConsts = 13;
constexpr int kRegConst = 15;
constexpr int kFirstTableReg = 32;
constexpr int kRandomOffset = 992;
constexpr int kCurveSlots = 16;
constexpr uint64_t kSweepTimeout = 2000;
constexpr uint64_t kPortTimeout = 5000;    // cycles for one row of the load port
constexpr uint64_t kWriterTimeout = 1000;  // constant writer, request to done

enum Status : uint8_t {
  kOk = 0x00,
  kSigInvalid = 0x01,
  kSignRetry = 0x02,
  kOperandRange = 0x13,
  kScalarRange = 0x15,
  kSigRange = 0x16,
  kPointOffCurve = 0x17,
  kPointInfinity = 0x18,
  kX25519Zero = 0x19,
  kBadOpcode = 0x1e,
  kBadCurve = 0x24,
};

enum Entry : uint8_t {
  kValidate = 0,
  kDouble = 1,
  kAdd = 2,
  kAffine = 3,
  kSign = 4,
  kVerify = 5,
  kEcdh = 6,
  kX25519Job = 7
};

enum Const { kP, kN, kA, kB, kGx, kGy, kC, kR2, kOne, kR2n, kOnen, kPm2, kNm2 };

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

inline std::unique_ptr<BN_CTX, CtxDeleter> g_ctx(BN_CTX_new());

// Seeded randomness, so every run repeats from its printed seed
inline std::mt19937_64 g_rng;
inline bool g_trace = false;

inline Bn bn_new() { return Bn(BN_new()); }
inline Bn bn_copy(const BIGNUM *bn) { return Bn(BN_dup(bn)); }

inline Bn bn_word(uint64_t value) {
  Bn bn = bn_new();
  BN_set_word(bn.get(), value);
  return bn;
}

inline Bn bn_from_words(const Words &words) {
  std::vector<unsigned char> bytes(words.size() * 8);
  for (size_t i = 0; i < words.size(); i++) {
    for (int b = 0; b < 8; b++) bytes[i * 8 + b] = uint8_t(words[i] >> (8 * b));
  }
  return Bn(BN_lebin2bn(bytes.data(), int(bytes.size()), nullptr));
}

inline Words bn_to_words(const BIGNUM *bn, int count) {
  std::vector<unsigned char> bytes(size_t(count) * 8, 0);
  BN_bn2lebinpad(bn, bytes.data(), int(bytes.size()));
  Words words(count, 0);
  for (int i = 0; i < count; i++) {
    for (int b = 0; b < 8; b++) words[i] |= uint64_t(bytes[i * 8 + b]) << (8 * b);
  }
  return words;
}

inline Bn bn_from_hex(const char *hex) {
  BIGNUM *bn = nullptr;
  BN_hex2bn(&bn, hex);
  return Bn(bn);
}

inline std::string bn_hex(const BIGNUM *bn) {
  char *text = BN_bn2hex(bn);
  std::string result(text);
  OPENSSL_free(text);
  return result;
}

inline Bn mod_mul(const BIGNUM *a, const BIGNUM *b, const BIGNUM *m) {
  Bn r = bn_new();
  BN_mod_mul(r.get(), a, b, m, g_ctx.get());
  return r;
}

inline Bn mod_sqr(const BIGNUM *a, const BIGNUM *m) { return mod_mul(a, a, m); }

inline Bn mod_inverse(const BIGNUM *a, const BIGNUM *m) {
  return Bn(BN_mod_inverse(nullptr, a, m, g_ctx.get()));
}

inline Bn bn_random_below(const BIGNUM *limit) {
  int bytes = BN_num_bytes(limit) + 8;
  std::vector<unsigned char> buffer(bytes);
  for (auto &byte : buffer) byte = uint8_t(g_rng());
  Bn value(BN_bin2bn(buffer.data(), bytes, nullptr));
  BN_mod(value.get(), value.get(), limit, g_ctx.get());
  return value;
}

inline Bn bn_random_nonzero_below(const BIGNUM *limit) {
  Bn bound = bn_copy(limit);
  BN_sub_word(bound.get(), 1);
  Bn value = bn_random_below(bound.get());
  BN_add_word(value.get(), 1);
  return value;
}

inline Words random_words(int count) {
  Words words(count);
  for (auto &word : words) word = g_rng();
  return words;
}

// =============================================================================
// Failures
// =============================================================================

inline std::vector<std::string> g_failures;
inline int g_checks = 0;

inline void check(bool condition, const std::string &what) {
  g_checks++;
  if (!condition) {
    g_failures.push_back(what);
    std::printf("ERROR %s\n", what.c_str());
  }
}

// =============================================================================
// Window layout
// =============================================================================

inline int words_of_bits(int bits) { return std::max(3, (bits + 63) / 64); }
inline int pad4(int words) { return (words + 3) & ~3; }

inline int reg_address(int window, int words, int reg) {
  return window * kWindowWords + reg * pad4(words);
}

// Table entries (M(w) + 1) / 2 per point, M(w) = 1, 5, 9, 21, 41
inline int table_entries(int width) {
  static const int entries[7] = {0, 0, 1, 3, 5, 11, 21};
  return entries[width];
}

// Largest width whose two tables end at or below word 992 (section 9.4)
inline int curve_width_limit(int words) {
  int limit = 2;
  for (int width = 2; width <= 6; width++) {
    if ((kFirstTableReg + 6 * table_entries(width)) * pad4(words) <= kRandomOffset) limit = width;
  }
  return limit;
}

// =============================================================================
// Curve models
// =============================================================================

struct CurveModel {
  std::string name;
  int number = 0;  // curve field of the job
  Group group;
  Bn p, a, b, n, gx, gy;
  bool has_generator = false;
  int words = 0;
  int octets = 0;  // L
  int max_width = 0;
  bool a_minus3 = false;  // flag given to the engine
  std::vector<Words> consts;
};

// Constants as the window holds them, computed from the group's own values
inline void derive_constants(CurveModel &model) {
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
  Bn r2n = bn_new(), r_modn = bn_new(), nm2 = bn_new();
  BN_zero(r2n.get());
  BN_zero(r_modn.get());
  BN_zero(nm2.get());
  Bn pm2 = bn_copy(model.p.get());
  BN_sub_word(pm2.get(), 2);
  if (model.has_generator) {
    BN_mod(r_modn.get(), r.get(), model.n.get(), g_ctx.get());
    r2n = mod_sqr(r_modn.get(), model.n.get());
    BN_copy(nm2.get(), model.n.get());
    BN_sub_word(nm2.get(), 2);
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
      r2n.get(),
      r_modn.get(),
      pm2.get(),
      nm2.get(),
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

inline CurveModel named_curve(const char *name, int nid, int number) {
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
  model.octets = (BN_num_bits(model.p.get()) + 7) / 8;
  model.max_width = curve_width_limit(model.words);
  return model;
}

// =============================================================================
// Testbench table contents
// =============================================================================

struct TableCurve {
  bool known = false;
  bool weierstrass = false;
  bool a_minus3 = false;
  int words = 0;
  int ladder_top = 0;
  std::vector<Words> consts;
};

inline TableCurve g_table[kCurveSlots];

inline void table_load(const CurveModel &model, bool a_minus3) {
  for (auto &entry : g_table) entry = TableCurve();
  TableCurve &entry = g_table[model.number];
  entry.known = true;
  entry.weierstrass = true;
  entry.a_minus3 = a_minus3;
  entry.words = model.words;
  entry.ladder_top = model.has_generator ? BN_num_bits(model.n.get()) + 64 : 0;
  entry.consts = model.consts;
}

// =============================================================================
// Harness
// =============================================================================

inline uint64_t wide_get(const VlWide<8> &wide, int lane) {
  return uint64_t(wide[2 * lane]) | (uint64_t(wide[2 * lane + 1]) << 32);
}

inline void wide_set(VlWide<8> &wide, int lane, uint64_t value) {
  wide[2 * lane] = uint32_t(value);
  wide[2 * lane + 1] = uint32_t(value >> 32);
}

// One event of the ladder schedule: a product accepted on slot ('a'),
// launched ('s') or selecting its last row ('l'), an ALU command accepted
// ('u') or started ('v'), or a ladder bit taken ('b')
struct ScheduleEvent {
  uint64_t cycle;
  char kind;
  int slot;
};

struct RunResult {
  bool finished = false;
  uint8_t status = 0xff;
  bool range_checked = false;
  bool range_ok = false;
  bool verify_checked = false;
  bool verify_ok = false;
  uint64_t cycles = 0;
  int products = 0;
  int alu_commands = 0;
  int services = 0;
};

// The load-side port, the constant writer and the job loop. A bench answers
// the blind port and the inversion service in its own tick() and
// job_cycle().
class EccHarness {
 public:
  EccHarness(VerilatedContext *context, uint64_t job_timeout)
      : top_(new Vtb_ecc(context)), job_timeout_(job_timeout) {}
  virtual ~EccHarness() = default;

  virtual void tick() {
    settle();
    rise();
  }

  void settle() {
    top_->clk_i = 0;
    top_->eval();
  }

  bool reset(unsigned owner_map) {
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
    top_->owner_map_i = owner_map;
    top_->blind_ready_i = 1;
    top_->blind_done_valid_i = 0;
    top_->svc_ready_i = 1;
    top_->svc_done_valid_i = 0;
    for (int i = 0; i < 4; i++) tick();
    top_->rst_ni = 1;
    for (uint64_t wait = 0; wait < kSweepTimeout; wait++) {
      tick();
      if (top_->sweep_done_o) return true;
    }
    return false;
  }

  Vtb_ecc *top() { return top_.get(); }

  void record_schedule(bool on) {
    recording_ = on;
    if (on) schedule_.clear();
  }
  const std::vector<ScheduleEvent> &schedule() const { return schedule_; }
  uint64_t cycle() const { return cycle_; }
  int services() const { return services_; }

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

  // Any address: lane b of the port must address bank b, so whole rows are
  // read and the words cut out
  bool read_span(int addr, int count, Words &out) {
    int base = addr & ~(kLanes - 1);
    Words rows;
    bool ok = read_words(base, addr - base + count, rows);
    out.assign(rows.begin() + (addr - base), rows.end());
    return ok;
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

  // A job from start to done, or to halt_after cycles when that is set
  RunResult run(int entry, int curve, int words, int window, int halt_after = -1) {
    RunResult result;
    top_->entry_i = entry;
    top_->job_curve_i = curve;
    top_->job_words_i = words;
    top_->job_window_i = window;
    top_->compute_active_i = 1;
    top_->start_i = 1;
    uint64_t start = cycle_;
    int products = products_, alu_commands = alu_commands_, services = services_;
    tick();
    top_->start_i = 0;
    while (cycle_ - start < job_timeout_) {
      settle();
      if (int64_t(cycle_ - start - 1) == halt_after) break;
      if (top_->done_valid_o) {
        result.finished = true;
        result.status = top_->done_status_o;
        result.range_checked = top_->done_range_checked_o;
        result.range_ok = top_->done_range_ok_o;
        result.verify_checked = top_->done_verify_checked_o;
        result.verify_ok = top_->done_verify_ok_o;
        result.cycles = cycle_ - start;
        tick();
        break;
      }
      job_cycle(window);
    }
    result.products = products_ - products;
    result.alu_commands = alu_commands_ - alu_commands;
    result.services = services_ - services;
    if (halt_after < 0) top_->compute_active_i = 0;
    return result;
  }

 protected:
  struct ServiceRequest {
    int mod_id, words, src, dest, modulus, one, exponent, scratch;
  };

  // One cycle of a running job, after its done output was sampled low
  virtual void job_cycle(int window) = 0;

  // Rising edge and the checks of the engine's alarm outputs
  void rise() {
    top_->clk_i = 1;
    top_->eval();
    cycle_++;
    products_ += top_->mont_issue_o;
    alu_commands_ += top_->malu_issue_o;
    if (recording_) {
      if (top_->mont_issue_o) schedule_.push_back({cycle_, 'a', int(top_->mont_issue_slot_o)});
      for (int slot = 0; slot < 4; slot++) {
        if ((top_->mont_launch_o >> slot) & 1) schedule_.push_back({cycle_, 's', slot});
        if ((top_->mont_last_o >> slot) & 1) schedule_.push_back({cycle_, 'l', slot});
      }
      if (top_->malu_issue_o) schedule_.push_back({cycle_, 'u', -1});
      if (top_->malu_start_o) schedule_.push_back({cycle_, 'v', -1});
      if (top_->ladder_bit_o) schedule_.push_back({cycle_, 'b', -1});
    }
    top_->contextp()->time(cycle_);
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

  ServiceRequest service_request() const {
    return {int(top_->svc_mod_id_o),   int(top_->svc_words_o),     int(top_->svc_src_o),
            int(top_->svc_dest_o),     int(top_->svc_modulus_o),   int(top_->svc_one_o),
            int(top_->svc_exponent_o), int(top_->svc_scratch_o)};
  }

  // dest = (x R^-1)^(m-2) R mod m with OpenSSL, through the load-side port,
  // with junk written over the four scratch registers. Returns the bits of m.
  int answer_service(const ServiceRequest &request) {
    Words src, modulus, one, exponent;
    read_span(request.src, request.words, src);
    read_span(request.modulus, request.words, modulus);
    read_span(request.one, request.words, one);
    read_span(request.exponent, request.words, exponent);
    Bn m = bn_from_words(modulus), x = bn_from_words(src);
    Bn r = bn_new();
    BN_lshift(r.get(), BN_value_one(), 64 * request.words);
    BN_mod(r.get(), r.get(), m.get(), g_ctx.get());
    Bn m_minus_2 = bn_copy(m.get());
    BN_sub_word(m_minus_2.get(), 2);
    check(BN_cmp(bn_from_words(one).get(), r.get()) == 0, "service: one is not R mod m");
    check(BN_cmp(bn_from_words(exponent).get(), m_minus_2.get()) == 0,
          "service: exponent is not m - 2");
    check(BN_cmp(x.get(), m.get()) < 0, "service: source not below m");
    check(request.mod_id == 2 || request.mod_id == 3, "service: modulus identifier");
    Bn r_inv = mod_inverse(r.get(), m.get());
    Bn plain = mod_mul(x.get(), r_inv.get(), m.get());
    Bn power = bn_new();
    BN_mod_exp(power.get(), plain.get(), m_minus_2.get(), m.get(), g_ctx.get());
    Bn dest = mod_mul(power.get(), r.get(), m.get());
    int pad = pad4(request.words);
    for (int reg = 0; reg < 4; reg++) write_words(request.scratch + reg * pad, random_words(pad));
    check(write_words(request.dest, bn_to_words(dest.get(), request.words)),
          "service write timed out");
    services_++;
    return BN_num_bits(m.get());
  }

  std::unique_ptr<Vtb_ecc> top_;
  uint64_t cycle_ = 0;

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

  uint64_t job_timeout_;
  bool state_reported_ = false;
  bool fault_reported_ = false;
  int products_ = 0;
  int alu_commands_ = 0;
  int services_ = 0;
  bool recording_ = false;
  std::vector<ScheduleEvent> schedule_;
};

}  // namespace ecc_tb

// =============================================================================
// DPI reads of the testbench table
// =============================================================================

// The epoch argument only forces the simulator to call again after a reload
extern "C" int tb_table_info(int curve, int field, int epoch) {
  (void)epoch;
  if (curve < 0 || curve >= ecc_tb::kCurveSlots) return 0;
  const ecc_tb::TableCurve &entry = ecc_tb::g_table[curve];
  switch (field) {
    case 0: return entry.known;
    case 1: return entry.weierstrass;
    case 2: return entry.a_minus3;
    case 3: return entry.words;
    default: return entry.ladder_top;
  }
}

extern "C" unsigned long long tb_table_word(int curve, int index, int word, int epoch) {
  (void)epoch;
  if (curve < 0 || curve >= ecc_tb::kCurveSlots) return 0;
  const ecc_tb::TableCurve &entry = ecc_tb::g_table[curve];
  if (index < 0 || index >= int(entry.consts.size())) return 0;
  const ecc_tb::Words &value = entry.consts[index];
  return (word >= 0 && word < int(value.size())) ? value[word] : 0;
}

#endif
