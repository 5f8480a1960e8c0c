// =============================================================================
// tb_ecc_verify.cpp : ECDSA_VERIFY program against OpenSSL ECDSA
// =============================================================================

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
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
constexpr int kNumConsts = 13;
constexpr int kRegConst = 15;
constexpr int kFirstTableReg = 32;
constexpr int kRandomOffset = 992;
constexpr int kCurveSlots = 16;
constexpr int kEntryVerify = 5;
constexpr unsigned kOwnerMap = 0xe;  // slots 1 to 3, slot 0 stays with the service
constexpr uint64_t kSweepTimeout = 2000;
constexpr uint64_t kPortTimeout = 5000;
constexpr uint64_t kWriterTimeout = 1000;
constexpr uint64_t kJobTimeout = 1500000;
constexpr uint64_t kDefaultSeed = 0x76657269;
constexpr uint64_t kTargetP256 = 110000;

// The service answers after the cycles that the inversion service of
// pri_mexp takes alone on the array (make test-pri_compute), so that cycle
// counts repeat and include its real latency
uint64_t service_latency(int modulus_bits, int mod_id) {
  bool modn = mod_id == 3;
  if (modulus_bits > 384) return modn ? 84515 : 87411;
  if (modulus_bits > 256) return modn ? 45063 : 44428;
  return modn ? 18292 : 17038;
}

enum Status : uint8_t {
  kOk = 0x00,
  kSigInvalid = 0x01,
  kOperandRange = 0x13,
  kSigRange = 0x16,
  kPointOffCurve = 0x17,
  kPointInfinity = 0x18,
};

enum Const { kP, kN, kA, kB, kGx, kGy, kC, kR2, kOne, kR2n, kOnen, kPm2, kNm2 };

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
std::mt19937_64 g_rng;
bool g_trace = false;
std::string g_only;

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

Bn mod_mul(const BIGNUM *a, const BIGNUM *b, const BIGNUM *m) {
  Bn r = bn_new();
  BN_mod_mul(r.get(), a, b, m, g_ctx.get());
  return r;
}

Bn mod_inverse(const BIGNUM *a, const BIGNUM *m) {
  return Bn(BN_mod_inverse(nullptr, a, m, g_ctx.get()));
}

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

std::vector<unsigned char> random_bytes(int count) {
  std::vector<unsigned char> bytes(count);
  for (auto &byte : bytes) byte = uint8_t(g_rng());
  return bytes;
}

// =============================================================================
// Failures
// =============================================================================

int g_failures = 0;

void check(bool condition, const std::string &what) {
  if (!condition) {
    g_failures++;
    std::printf("ERROR %s\n", what.c_str());
  }
}

// =============================================================================
// Curve models
// =============================================================================

struct CurveModel {
  std::string name;
  int number = 0;
  int nid = 0;
  Group group;
  Bn p, a, b, n, gx, gy;
  int words = 0;
  int octets = 0;  // L
  int max_width = 0;
  std::vector<Words> consts;
};

int pad4(int words) { return (words + 3) & ~3; }

// Table entries (M(w) + 1) / 2 per point, M(w) = 1, 5, 9, 21, 41
int table_entries(int width) {
  static const int entries[7] = {0, 0, 1, 3, 5, 11, 21};
  return entries[width];
}

// Largest width whose two tables end at or below word 992 (section 9.4)
int curve_width_limit(int words) {
  int limit = 2;
  for (int width = 2; width <= 6; width++) {
    if ((kFirstTableReg + 6 * table_entries(width)) * pad4(words) <= kRandomOffset) limit = width;
  }
  return limit;
}

CurveModel named_curve(const char *name, int nid, int number) {
  CurveModel model;
  model.name = name;
  model.number = number;
  model.nid = nid;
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
  int bits = BN_num_bits(model.p.get());
  model.words = std::max(3, (bits + 63) / 64);
  model.octets = (bits + 7) / 8;
  model.max_width = curve_width_limit(model.words);

  // Constants as the window holds them, from OpenSSL's group parameters
  Bn r = bn_new();
  BN_lshift(r.get(), BN_value_one(), 64 * model.words);
  Bn r_p = bn_new(), r_n = bn_new();
  BN_mod(r_p.get(), r.get(), model.p.get(), g_ctx.get());
  BN_mod(r_n.get(), r.get(), model.n.get(), g_ctx.get());
  Bn r2_p = mod_mul(r_p.get(), r_p.get(), model.p.get());
  Bn r2_n = mod_mul(r_n.get(), r_n.get(), model.n.get());
  Bn pm2 = bn_copy(model.p.get()), nm2 = bn_copy(model.n.get());
  BN_sub_word(pm2.get(), 2);
  BN_sub_word(nm2.get(), 2);
  int t = BN_num_bits(model.n.get());
  Bn c = bn_new();
  BN_lshift(c.get(), BN_value_one(), t + 65);
  BN_add(c.get(), c.get(), model.n.get());
  BN_sub_word(c.get(), 1);
  BN_div(c.get(), nullptr, c.get(), model.n.get(), g_ctx.get());
  Bn a_m = mod_mul(model.a.get(), r_p.get(), model.p.get());
  Bn b_m = mod_mul(model.b.get(), r_p.get(), model.p.get());
  Bn gx_m = mod_mul(model.gx.get(), r_p.get(), model.p.get());
  Bn gy_m = mod_mul(model.gy.get(), r_p.get(), model.p.get());
  const BIGNUM *values[kNumConsts] = {model.p.get(), model.n.get(), a_m.get(),  b_m.get(),
                                      gx_m.get(),    gy_m.get(),    c.get(),    r2_p.get(),
                                      r_p.get(),     r2_n.get(),    r_n.get(),  pm2.get(),
                                      nm2.get()};
  for (const BIGNUM *value : values) model.consts.push_back(bn_to_words(value, pad4(model.words)));
  return model;
}

// =============================================================================
// Testbench table contents
// =============================================================================

struct TableCurve {
  bool known = false;
  bool a_minus3 = false;
  int words = 0;
  int ladder_top = 0;
  std::vector<Words> consts;
};

TableCurve g_table[kCurveSlots];

void table_load(const CurveModel &model, bool a_minus3) {
  for (auto &entry : g_table) entry = TableCurve();
  TableCurve &entry = g_table[model.number];
  entry.known = true;
  entry.a_minus3 = a_minus3;
  entry.words = model.words;
  entry.ladder_top = BN_num_bits(model.n.get()) + 64;
  entry.consts = model.consts;
}

}  // namespace

extern "C" int tb_table_info(int curve, int field, int epoch) {
  (void)epoch;
  if (curve < 0 || curve >= kCurveSlots) return 0;
  const TableCurve &entry = g_table[curve];
  switch (field) {
    case 0: return entry.known;
    case 1: return entry.known;
    case 2: return entry.a_minus3;
    case 3: return entry.words;
    default: return entry.ladder_top;
  }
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
  uint64_t cycles = 0;
  int products = 0;
  int alu_commands = 0;
  int services = 0;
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
    products_ += top_->mont_issue_o;
    alu_commands_ += top_->malu_issue_o;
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
    top_->owner_map_i = kOwnerMap;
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

  bool write_constants(int curve, int dest) {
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
        bool ok = top_->const_done_status_o == kOk;
        tick();
        return ok;
      }
      tick();
    }
    return false;
  }

  RunResult run(int curve, int words, int window, int width) {
    RunResult result;
    top_->entry_i = kEntryVerify;
    top_->job_curve_i = curve;
    top_->job_words_i = words;
    top_->job_window_i = window;
    top_->job_width_i = width;
    top_->compute_active_i = 1;
    top_->start_i = 1;
    uint64_t start = cycle_;
    int products = products_, alu_commands = alu_commands_, services = services_;
    tick();
    top_->start_i = 0;
    while (cycle_ - start < kJobTimeout) {
      settle();
      if (top_->done_valid_o) {
        result.finished = true;
        result.status = top_->done_status_o;
        result.cycles = cycle_ - start;
        tick();
        break;
      }
      check(!top_->blind_valid_o, "ECDSA_VERIFY used the blind port");
      bool service_taken = top_->svc_valid_o && top_->svc_ready_i;
      ServiceRequest service = service_request();
      tick();
      if (service_taken) serve_service(service, window);
    }
    result.products = products_ - products;
    result.alu_commands = alu_commands_ - alu_commands;
    result.services = services_ - services;
    top_->compute_active_i = 0;
    return result;
  }

 private:
  struct ServiceRequest {
    int mod_id, words, src, dest, modulus, one, exponent, scratch;
  };

  ServiceRequest service_request() const {
    return {int(top_->svc_mod_id_o),   int(top_->svc_words_o),     int(top_->svc_src_o),
            int(top_->svc_dest_o),     int(top_->svc_modulus_o),   int(top_->svc_one_o),
            int(top_->svc_exponent_o), int(top_->svc_scratch_o)};
  }

  // dest = src^(m-2) in the Montgomery domain, from operand memory, with
  // junk written over the four scratch registers
  void serve_service(const ServiceRequest &request, int window) {
    uint64_t accepted = cycle_ - 1;
    top_->svc_ready_i = 0;
    Words src, modulus, one, exponent;
    read_words(request.src, request.words, src);
    read_words(request.modulus, request.words, modulus);
    read_words(request.one, request.words, one);
    read_words(request.exponent, request.words, exponent);
    Bn m = bn_from_words(modulus), x = bn_from_words(src);
    Bn r = bn_new();
    BN_lshift(r.get(), BN_value_one(), 64 * request.words);
    BN_mod(r.get(), r.get(), m.get(), g_ctx.get());
    Bn m_minus_2 = bn_copy(m.get());
    BN_sub_word(m_minus_2.get(), 2);
    check(request.mod_id == 2 || request.mod_id == 3, "service: modulus identifier");
    check(BN_cmp(bn_from_words(one).get(), r.get()) == 0, "service: one is not R mod m");
    check(BN_cmp(bn_from_words(exponent).get(), m_minus_2.get()) == 0,
          "service: exponent is not m - 2");
    check(BN_cmp(x.get(), m.get()) < 0, "service: source not below m");
    int pad = pad4(request.words);
    int window_base = window * kWindowWords;
    check(request.scratch + 4 * pad <= window_base + kFirstTableReg * pad,
          "service: scratch registers reach the tables");
    check(request.dest < request.scratch || request.dest >= request.scratch + 4 * pad,
          "service: dest overlaps scratch");
    check(request.src < request.scratch || request.src >= request.scratch + 4 * pad,
          "service: src overlaps scratch");
    check(request.src != request.dest, "service: src equals dest");
    Bn r_inv = mod_inverse(r.get(), m.get());
    Bn plain = mod_mul(x.get(), r_inv.get(), m.get());
    Bn power = bn_new();
    BN_mod_exp(power.get(), plain.get(), m_minus_2.get(), m.get(), g_ctx.get());
    Bn dest = mod_mul(power.get(), r.get(), m.get());
    for (int reg = 0; reg < 4; reg++) {
      Words junk(pad);
      for (auto &word : junk) word = g_rng();
      write_words(request.scratch + reg * pad, junk);
    }
    check(write_words(request.dest, bn_to_words(dest.get(), request.words)),
          "service write timed out");
    uint64_t latency = service_latency(BN_num_bits(m.get()), request.mod_id);
    check(cycle_ - accepted <= latency, "service model slower than its latency");
    while (cycle_ - accepted < latency) tick();
    top_->svc_done_valid_i = 1;
    top_->svc_done_status_i = 0;
    tick();
    top_->svc_done_valid_i = 0;
    top_->svc_ready_i = 1;
    services_++;
  }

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
  bool state_reported_ = false;
  bool fault_reported_ = false;
  int products_ = 0;
  int alu_commands_ = 0;
  int services_ = 0;
};

// =============================================================================
// Reference
// =============================================================================

struct Signature {
  Bn qx, qy;
  std::vector<unsigned char> digest;
  Bn r, s;
};

Signature copy_signature(const Signature &from) {
  return {bn_copy(from.qx.get()), bn_copy(from.qy.get()), from.digest, bn_copy(from.r.get()),
          bn_copy(from.s.get())};
}

// e as the load stage leaves it: the first L octets of a longer digest
Bn digest_value(const CurveModel &model, const std::vector<unsigned char> &digest) {
  int used = std::min(int(digest.size()), model.octets);
  return Bn(BN_bin2bn(digest.data(), used, nullptr));
}

// Expected status: the specified input checks in order, then OpenSSL's
// ECDSA verification
uint8_t expected_status(const CurveModel &model, const Signature &sig) {
  if (BN_is_zero(sig.r.get()) || BN_cmp(sig.r.get(), model.n.get()) >= 0) return kSigRange;
  if (BN_is_zero(sig.s.get()) || BN_cmp(sig.s.get(), model.n.get()) >= 0) return kSigRange;
  if (BN_cmp(sig.qx.get(), model.p.get()) >= 0 || BN_cmp(sig.qy.get(), model.p.get()) >= 0) {
    return kOperandRange;
  }
  if (BN_is_zero(sig.qx.get()) && BN_is_zero(sig.qy.get())) return kPointInfinity;
  Point q(EC_POINT_new(model.group.get()));
  if (EC_POINT_set_affine_coordinates(model.group.get(), q.get(), sig.qx.get(), sig.qy.get(),
                                      g_ctx.get()) != 1 ||
      EC_POINT_is_on_curve(model.group.get(), q.get(), g_ctx.get()) != 1) {
    return kPointOffCurve;
  }
  EC_KEY *key = EC_KEY_new();
  EC_KEY_set_group(key, model.group.get());
  EC_KEY_set_public_key(key, q.get());
  ECDSA_SIG *signature = ECDSA_SIG_new();
  ECDSA_SIG_set0(signature, BN_dup(sig.r.get()), BN_dup(sig.s.get()));
  int verdict = ECDSA_do_verify(sig.digest.data(), int(sig.digest.size()), signature, key);
  ECDSA_SIG_free(signature);
  EC_KEY_free(key);

  // OpenSSL reports an error rather than a mismatch when u1 G + u2 Q is the
  // point at infinity, so that case is confirmed with its own arithmetic
  if (verdict < 0) {
    Bn e = bn_new();
    int bits = std::min(int(sig.digest.size()) * 8, BN_num_bits(model.n.get()));
    BN_bin2bn(sig.digest.data(), int(sig.digest.size()), e.get());
    BN_rshift(e.get(), e.get(), int(sig.digest.size()) * 8 - bits);
    Bn w = mod_inverse(sig.s.get(), model.n.get());
    Bn u1 = mod_mul(e.get(), w.get(), model.n.get());
    Bn u2 = mod_mul(sig.r.get(), w.get(), model.n.get());
    Point x(EC_POINT_new(model.group.get()));
    EC_POINT_mul(model.group.get(), x.get(), u1.get(), q.get(), u2.get(), g_ctx.get());
    bool infinity = EC_POINT_is_at_infinity(model.group.get(), x.get()) == 1;
    check(infinity, "OpenSSL ECDSA_do_verify failed with u1 G + u2 Q not at infinity");
    return kSigInvalid;
  }
  return verdict == 1 ? kOk : kSigInvalid;
}

Point public_point(const CurveModel &model, const BIGNUM *d) {
  Point q(EC_POINT_new(model.group.get()));
  EC_POINT_mul(model.group.get(), q.get(), d, nullptr, nullptr, g_ctx.get());
  return q;
}

void set_public(const CurveModel &model, const EC_POINT *q, Signature &sig) {
  sig.qx = bn_new();
  sig.qy = bn_new();
  EC_POINT_get_affine_coordinates(model.group.get(), q, sig.qx.get(), sig.qy.get(), g_ctx.get());
}

// A signature by OpenSSL's ECDSA with a random key and digest
Signature openssl_signature(const CurveModel &model, int digest_octets) {
  Signature sig;
  EC_KEY *key = EC_KEY_new();
  EC_KEY_set_group(key, model.group.get());
  Bn d = bn_random_nonzero_below(model.n.get());
  EC_KEY_set_private_key(key, d.get());
  Point q = public_point(model, d.get());
  EC_KEY_set_public_key(key, q.get());
  set_public(model, q.get(), sig);
  sig.digest = random_bytes(digest_octets);
  ECDSA_SIG *signature = ECDSA_do_sign(sig.digest.data(), digest_octets, key);
  check(signature != nullptr, "OpenSSL ECDSA_do_sign failed");
  const BIGNUM *r = nullptr, *s = nullptr;
  ECDSA_SIG_get0(signature, &r, &s);
  sig.r = bn_copy(r);
  sig.s = bn_copy(s);
  ECDSA_SIG_free(signature);
  EC_KEY_free(key);
  return sig;
}

// A signature whose verification runs with chosen u1 and u2: X = u1 G + u2 Q,
// r = x(X) mod n, s = r / u2 and e = u1 s. With X at infinity r is drawn at
// random instead.
Signature chosen_signature(const CurveModel &model, const BIGNUM *d, const BIGNUM *u1,
                           const BIGNUM *u2) {
  Signature sig;
  Point q = public_point(model, d);
  set_public(model, q.get(), sig);
  Point x(EC_POINT_new(model.group.get()));
  EC_POINT_mul(model.group.get(), x.get(), u1, q.get(), u2, g_ctx.get());
  sig.r = bn_new();
  if (EC_POINT_is_at_infinity(model.group.get(), x.get())) {
    sig.r = bn_random_nonzero_below(model.n.get());
  } else {
    Bn xa = bn_new();
    EC_POINT_get_affine_coordinates(model.group.get(), x.get(), xa.get(), nullptr, g_ctx.get());
    BN_mod(sig.r.get(), xa.get(), model.n.get(), g_ctx.get());
  }
  Bn u2_inv = mod_inverse(u2, model.n.get());
  sig.s = mod_mul(sig.r.get(), u2_inv.get(), model.n.get());
  Bn e = mod_mul(u1, sig.s.get(), model.n.get());
  sig.digest.assign(model.octets, 0);
  BN_bn2binpad(e.get(), sig.digest.data(), model.octets);
  return sig;
}

// =============================================================================
// Jobs
// =============================================================================

struct Config {
  CurveModel *model;
  int window;
};

uint64_t g_best_p256 = 0;

int reg_addr(const CurveModel &model, int window, int reg) {
  return window * kWindowWords + reg * pad4(model.words);
}

// Reads the Jacobian table entry at register reg (Montgomery form) and
// returns its affine point, or null when Z is zero or it is off the curve
Point table_point(Harness &h, const CurveModel &model, int window, int reg) {
  // Words above the word count are not part of the value
  Words x, y, z;
  h.read_words(reg_addr(model, window, reg), model.words, x);
  h.read_words(reg_addr(model, window, reg + 1), model.words, y);
  h.read_words(reg_addr(model, window, reg + 2), model.words, z);
  Bn r = bn_new();
  BN_lshift(r.get(), BN_value_one(), 64 * model.words);
  Bn r_inv = mod_inverse(r.get(), model.p.get());
  Bn xp = mod_mul(bn_from_words(x).get(), r_inv.get(), model.p.get());
  Bn yp = mod_mul(bn_from_words(y).get(), r_inv.get(), model.p.get());
  Bn zp = mod_mul(bn_from_words(z).get(), r_inv.get(), model.p.get());
  if (BN_is_zero(zp.get())) return Point();
  Bn zi = mod_inverse(zp.get(), model.p.get());
  Bn zi2 = mod_mul(zi.get(), zi.get(), model.p.get());
  Bn zi3 = mod_mul(zi2.get(), zi.get(), model.p.get());
  Bn xa = mod_mul(xp.get(), zi2.get(), model.p.get());
  Bn ya = mod_mul(yp.get(), zi3.get(), model.p.get());
  Point point(EC_POINT_new(model.group.get()));
  if (EC_POINT_set_affine_coordinates(model.group.get(), point.get(), xa.get(), ya.get(),
                                      g_ctx.get()) != 1) {
    return Point();
  }
  return point;
}

// The last entry of each table must be (2E - 1) G and (2E - 1) Q for the
// clamped width, which shows the width the job used
void check_tables(Harness &h, const Config &config, const Signature &sig, int width,
                  const std::string &what) {
  const CurveModel &model = *config.model;
  int entries = table_entries(width);
  Bn multiple = bn_word(uint64_t(2 * entries - 1));
  Point q(EC_POINT_new(model.group.get()));
  EC_POINT_set_affine_coordinates(model.group.get(), q.get(), sig.qx.get(), sig.qy.get(),
                                  g_ctx.get());
  Point expect_g = public_point(model, multiple.get());
  Point expect_q(EC_POINT_new(model.group.get()));
  EC_POINT_mul(model.group.get(), expect_q.get(), nullptr, q.get(), multiple.get(), g_ctx.get());
  int last_g = kFirstTableReg + 3 * (entries - 1);
  int last_q = kFirstTableReg + 3 * entries + 3 * (entries - 1);
  Point got_g = table_point(h, model, config.window, last_g);
  Point got_q = table_point(h, model, config.window, last_q);
  check(got_g && EC_POINT_cmp(model.group.get(), got_g.get(), expect_g.get(), g_ctx.get()) == 0,
        what + ": last G table entry is not " + std::to_string(2 * entries - 1) + " G");
  check(got_q && EC_POINT_cmp(model.group.get(), got_q.get(), expect_q.get(), g_ctx.get()) == 0,
        what + ": last Q table entry is not " + std::to_string(2 * entries - 1) + " Q");
}

bool load_value(Harness &h, const Config &config, int reg, const BIGNUM *value) {
  const CurveModel &model = *config.model;
  return h.write_words(reg_addr(model, config.window, reg),
                       bn_to_words(value, pad4(model.words)));
}

// One verify job. The inputs take their registers as after the load stage,
// the random area holds a marker that must survive, and the status must
// equal the reference.
uint64_t run_verify(Harness &h, const Config &config, const Signature &sig, int width,
                    const std::string &what, bool tables = false) {
  if (!g_only.empty() && what.find(g_only) == std::string::npos) return 0;
  const CurveModel &model = *config.model;
  int base = config.window * kWindowWords;
  bool ok = h.write_constants(model.number, reg_addr(model, config.window, kRegConst));
  check(ok, what + ": constant writer");
  ok = load_value(h, config, 0, sig.qx.get()) && load_value(h, config, 1, sig.qy.get()) &&
       load_value(h, config, 2, digest_value(model, sig.digest).get()) &&
       load_value(h, config, 3, sig.r.get()) && load_value(h, config, 4, sig.s.get());
  check(ok, what + ": input load");
  Words marker(kWindowWords - kRandomOffset);
  for (auto &word : marker) word = g_rng();
  h.write_words(base + kRandomOffset, marker);

  uint8_t expected = expected_status(model, sig);
  RunResult result = h.run(model.number, model.words, config.window, width);
  check(result.finished, what + ": job did not finish within " + std::to_string(kJobTimeout) +
                             " cycles");
  if (!result.finished) return 0;
  char line[256];
  std::snprintf(line, sizeof line,
                "%s: status 0x%02x expected 0x%02x, %llu cycles, %d products, %d ALU commands",
                what.c_str(), result.status, expected, (unsigned long long)result.cycles,
                result.products, result.alu_commands);
  check(result.status == expected, line);
  std::printf("%s %s\n", result.status == expected ? "pass" : "FAIL", line);

  Words after;
  h.read_words(base + kRandomOffset, kWindowWords - kRandomOffset, after);
  check(after == marker, what + ": a word at or above window word 992 changed");
  int effective = std::min(std::max(width, 2), model.max_width);
  if (tables) check_tables(h, config, sig, effective, what);
  int expected_services = (expected == kOk || expected == kSigInvalid) ? 1 : 0;
  check(result.services == expected_services,
        what + ": " + std::to_string(result.services) + " service requests");
  return result.cycles;
}

// =============================================================================
// Cases
// =============================================================================

Bn ones(int low, int high) {
  Bn value = bn_new();
  BN_zero(value.get());
  for (int bit = low; bit <= high; bit++) BN_set_bit(value.get(), bit);
  return value;
}

// Valid OpenSSL signatures, and the first one with r, s, the digest or Q
// changed. The CI run takes the first key and changes only r.
void valid_and_tampered(Harness &h, const Config &config, int keys, int width, bool full) {
  const CurveModel &model = *config.model;
  const int digest_sizes[3] = {32, 48, 64};
  for (int key = 0; key < keys; key++) {
    int octets = digest_sizes[key % 3];
    std::string tag = model.name + " w" + std::to_string(width) + " key " + std::to_string(key);
    Signature sig = openssl_signature(model, octets);
    if (full || key != 0) {
      run_verify(h, config, sig, width, tag + " valid, digest " + std::to_string(octets));
    }
    if (key != 0) continue;

    Signature bad_r = copy_signature(sig);
    BN_add_word(bad_r.r.get(), 1);
    BN_mod(bad_r.r.get(), bad_r.r.get(), model.n.get(), g_ctx.get());
    if (BN_is_zero(bad_r.r.get())) BN_one(bad_r.r.get());
    run_verify(h, config, bad_r, width, tag + " r + 1");
    if (!full) continue;

    Signature bad_s = copy_signature(sig);
    BN_sub_word(bad_s.s.get(), 1);
    if (BN_is_zero(bad_s.s.get())) BN_set_word(bad_s.s.get(), 2);
    run_verify(h, config, bad_s, width, tag + " s - 1");

    Signature bad_digest = copy_signature(sig);
    bad_digest.digest[0] ^= 0x01;
    run_verify(h, config, bad_digest, width, tag + " digest bit flipped");

    Signature bad_q = copy_signature(sig);
    Bn other = bn_random_nonzero_below(model.n.get());
    Point q = public_point(model, other.get());
    set_public(model, q.get(), bad_q);
    run_verify(h, config, bad_q, width, tag + " other Q");
  }
}

void check_codes(Harness &h, const Config &config) {
  const CurveModel &model = *config.model;
  int width = model.max_width;
  std::string tag = model.name + " check ";
  Signature sig = openssl_signature(model, 32);

  Signature zero_r = copy_signature(sig);
  BN_zero(zero_r.r.get());
  run_verify(h, config, zero_r, width, tag + "r = 0");
  Signature n_r = copy_signature(sig);
  BN_copy(n_r.r.get(), model.n.get());
  run_verify(h, config, n_r, width, tag + "r = n");
  Signature zero_s = copy_signature(sig);
  BN_zero(zero_s.s.get());
  run_verify(h, config, zero_s, width, tag + "s = 0");
  Signature n_s = copy_signature(sig);
  BN_copy(n_s.s.get(), model.n.get());
  run_verify(h, config, n_s, width, tag + "s = n");

  Signature x_p = copy_signature(sig);
  BN_copy(x_p.qx.get(), model.p.get());
  run_verify(h, config, x_p, width, tag + "Qx = p");
  Signature y_p = copy_signature(sig);
  BN_add(y_p.qy.get(), y_p.qy.get(), model.p.get());
  if (BN_num_bits(y_p.qy.get()) > BN_num_bits(model.p.get())) BN_copy(y_p.qy.get(), model.p.get());
  run_verify(h, config, y_p, width, tag + "Qy not below p");
  Signature infinity = copy_signature(sig);
  BN_zero(infinity.qx.get());
  BN_zero(infinity.qy.get());
  run_verify(h, config, infinity, width, tag + "Q = (0, 0)");
  Signature off = copy_signature(sig);
  BN_add_word(off.qy.get(), 1);
  BN_mod(off.qy.get(), off.qy.get(), model.p.get(), g_ctx.get());
  run_verify(h, config, off, width, tag + "Q off the curve");
  Signature zero_x = copy_signature(sig);
  BN_zero(zero_x.qx.get());
  run_verify(h, config, zero_x, width, tag + "Qx = 0, Qy on no point");

  // The first failing check in order decides
  Signature both = copy_signature(off);
  BN_zero(both.r.get());
  run_verify(h, config, both, width, tag + "r = 0 and Q off the curve");
  Signature range_and_off = copy_signature(x_p);
  BN_add_word(range_and_off.qy.get(), 1);
  run_verify(h, config, range_and_off, width, tag + "Qx = p and Qy changed");
}

void chosen_scalars(Harness &h, const Config &config, bool full) {
  const CurveModel &model = *config.model;
  int width = model.max_width;
  int t = BN_num_bits(model.n.get());
  std::string tag = model.name + " ";
  Bn d = bn_random_nonzero_below(model.n.get());

  // Long runs of ones in u1, u2 or both
  Bn run_low = ones(0, t - 2);
  Bn run_mid = ones(t / 4, 3 * t / 4);
  Bn run_top = ones(t / 2, t - 2);
  Bn random_u = bn_random_nonzero_below(model.n.get());
  run_verify(h, config, chosen_signature(model, d.get(), run_low.get(), random_u.get()), width,
             tag + "u1 with t - 1 ones");
  if (full) {
    run_verify(h, config, chosen_signature(model, d.get(), random_u.get(), run_mid.get()), width,
               tag + "u2 with a run of ones in the middle");
    run_verify(h, config, chosen_signature(model, d.get(), run_top.get(), run_low.get()), width,
               tag + "u1 and u2 with runs of ones");

    // The examples of the recoding reference as scalars, so that the two
    // scalars start far apart
    Bn example_1 = bn_from_hex("1FCFE");
    Bn example_2 = bn_from_hex("17F9");
    run_verify(h, config, chosen_signature(model, d.get(), example_1.get(), random_u.get()),
               width, tag + "u1 = 011111110011111110b");
    run_verify(h, config, chosen_signature(model, d.get(), random_u.get(), example_2.get()),
               width, tag + "u2 = 01011111111001b");

    // u1 = 0, a digest of zero
    Bn zero = bn_new();
    BN_zero(zero.get());
    run_verify(h, config, chosen_signature(model, d.get(), zero.get(), random_u.get()), width,
               tag + "u1 = 0");
  }

  // e at or above n: an OpenSSL signature of a small digest value e, given
  // with the digest e + n
  {
    EC_KEY *key = EC_KEY_new();
    EC_KEY_set_group(key, model.group.get());
    EC_KEY_set_private_key(key, d.get());
    Point q = public_point(model, d.get());
    EC_KEY_set_public_key(key, q.get());
    Signature above;
    set_public(model, q.get(), above);
    std::vector<unsigned char> small(model.octets, 0);
    small.back() = 0x2b;
    ECDSA_SIG *signature = ECDSA_do_sign(small.data(), int(small.size()), key);
    const BIGNUM *r = nullptr, *s = nullptr;
    ECDSA_SIG_get0(signature, &r, &s);
    above.r = bn_copy(r);
    above.s = bn_copy(s);
    ECDSA_SIG_free(signature);
    EC_KEY_free(key);
    Bn e = bn_word(0x2b);
    BN_add(e.get(), e.get(), model.n.get());
    above.digest.assign(model.octets, 0);
    BN_bn2binpad(e.get(), above.digest.data(), model.octets);
    if (BN_num_bits(e.get()) <= t) run_verify(h, config, above, width, tag + "e above n");
  }

  // u1 G + u2 Q at infinity
  Bn minus_d = bn_copy(model.n.get());
  BN_sub(minus_d.get(), minus_d.get(), d.get());
  Bn one = bn_word(1);
  run_verify(h, config, chosen_signature(model, d.get(), minus_d.get(), one.get()), width,
             tag + "u1 G + u2 Q at infinity");

  // Q = G and e = r, so u1 = u2 and the loop adds equal points
  Bn k = bn_random_nonzero_below(model.n.get());
  Bn key_one = bn_word(1);
  run_verify(h, config, chosen_signature(model, key_one.get(), k.get(), k.get()), width,
             tag + "Q = G, u1 = u2");
}

void width_sweep(Harness &h, const Config &config, const std::vector<int> &widths) {
  const CurveModel &model = *config.model;
  Signature sig = openssl_signature(model, 32);
  for (int width : widths) {
    int effective = std::min(std::max(width, 2), model.max_width);
    std::string what = model.name + " width " + std::to_string(width) + " (clamped to " +
                       std::to_string(effective) + ")";
    uint64_t cycles = run_verify(h, config, sig, width, what, true);
    if (model.number == 0 && cycles && (g_best_p256 == 0 || cycles < g_best_p256)) {
      g_best_p256 = cycles;
    }
  }
}

}  // namespace

int main(int argc, char **argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  uint64_t seed = kDefaultSeed;
  int keys = 3;
  bool full = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "+trace") g_trace = true;
    if (arg == "+long") full = true;
    if (arg.rfind("+only=", 0) == 0) g_only = arg.substr(6);
    if (arg.rfind("+keys=", 0) == 0) keys = std::atoi(arg.c_str() + 6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
  }
  std::printf("tb_ecc_verify seed %llu\n", (unsigned long long)seed);
  g_rng.seed(seed);

  Harness h(context.get());
  if (!h.reset()) {
    std::printf("FAIL test-pri_ecc_verify: operand memory sweep did not finish\n");
    return 1;
  }

  CurveModel p256 = named_curve("P-256", NID_X9_62_prime256v1, 0);
  CurveModel p384 = named_curve("P-384", NID_secp384r1, 1);
  CurveModel p521 = named_curve("P-521", NID_secp521r1, 2);
  check(p256.max_width == 6 && p384.max_width == 5 && p521.max_width == 4,
        "width limits differ from 6, 5 and 4");

  Config c256{&p256, 0}, c384{&p384, 1}, c521{&p521, 0};

  // Widths, each table's last entry checked, and the clamp above the limit
  width_sweep(h, c256, full ? std::vector<int>{2, 3, 4, 5, 6, 7} : std::vector<int>{2, 6});
  width_sweep(h, c384, full ? std::vector<int>{4, 6} : std::vector<int>{6});
  if (full) width_sweep(h, c521, {2, 5});

  // OpenSSL signatures, valid and tampered
  valid_and_tampered(h, c256, full ? keys : 1, 6, full);
  if (full) {
    valid_and_tampered(h, c384, keys, 5, true);
    valid_and_tampered(h, c521, keys, 4, true);
  }

  // Input checks end before any arithmetic, so every curve runs them
  check_codes(h, c256);
  check_codes(h, c384);
  check_codes(h, c521);

  chosen_scalars(h, c256, full);
  if (full) chosen_scalars(h, c521, true);

  // General-a doubling: the testbench table with the a = -3 flag cleared
  table_load(p256, false);
  h.top()->table_select_i = 1;
  h.top()->table_epoch_i = 1;
  Signature sig = openssl_signature(p256, 32);
  run_verify(h, c256, sig, 4, "P-256 general a, valid");
  if (full) {
    sig.digest[5] ^= 0x80;
    run_verify(h, c256, sig, 4, "P-256 general a, digest changed");
  }
  h.top()->table_select_i = 0;

  std::printf("P-256 ECDSA_VERIFY best compute cycles %llu (target %llu)\n",
              (unsigned long long)g_best_p256, (unsigned long long)kTargetP256);
  if (g_failures) {
    std::printf("FAIL %s: %d errors\n", full ? "test-pri_ecc_verify-long" : "test-pri_ecc_verify",
                g_failures);
    return 1;
  }
  std::printf("PASS %s\n", full ? "test-pri_ecc_verify-long" : "test-pri_ecc_verify");
  return 0;
}
