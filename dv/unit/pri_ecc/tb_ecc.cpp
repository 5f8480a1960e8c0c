// =============================================================================
// tb_ecc.cpp : point sequencer testbench against OpenSSL EC arithmetic
// =============================================================================

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <set>
#include <string>
#include <vector>

#include "tb_ecc_common.h"

namespace {

using namespace ecc_tb;

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kJobTimeout = 1000000;  // engine, start to done
constexpr uint64_t kHaltTimeout = 400;     // halt to every unit idle
constexpr unsigned kOwnerMap = 0xf;        // every slot
constexpr uint64_t kDefaultSeed = 0x65636331;

// Fixed latencies of the testbench's blind port and inversion service, from
// request to done, so that cycle counts repeat. The service takes
// kServiceCyclesPerBit for every bit of its modulus. The read latency covers
// the load-side port, which waits behind the array's operand reads.
constexpr uint64_t kReadLatency = 40;
constexpr uint64_t kBlindLatency = 80;
constexpr uint64_t kServiceCyclesPerBit = 40;

std::vector<std::string> g_known;

// =============================================================================
// Curve models
// =============================================================================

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
// Harness
// =============================================================================

class Harness : public EccHarness {
 public:
  explicit Harness(VerilatedContext *context) : EccHarness(context, kJobTimeout) {}

  // Requests are taken between the edges, and each done pulse is driven at
  // its scheduled cycle
  void tick() override {
    top_->blind_done_valid_i = blind_done_at_ == cycle_;
    top_->blind_done_data_i = blind_done_at_ == cycle_ ? blind_data_ : 0;
    top_->svc_done_valid_i = service_done_at_ == cycle_;
    top_->svc_done_status_i = 0;
    settle();
    if (top_->rst_ni && top_->blind_valid_o && top_->blind_ready_i) {
      blind_pending_.push_back({blind_request(), cycle_});
    }
    if (top_->rst_ni && top_->svc_valid_o && top_->svc_ready_i) {
      service_pending_.push_back({service_request(), cycle_});
    }
    if (blind_done_at_ == cycle_) blind_outstanding_ = false;
    if (service_done_at_ == cycle_) service_outstanding_ = false;
    rise();
    top_->blind_ready_i = !blind_outstanding_ && blind_pending_.empty();
    top_->svc_ready_i = !service_outstanding_ && service_pending_.empty();
  }

  int blinds() const { return blinds_; }
  int blind_reads() const { return blind_reads_; }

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
  // The blind port and the inversion service are answered here, with
  // OpenSSL arithmetic on words read and written through the load-side
  // port. Each answer is given after a fixed latency from its request.
  struct BlindRequest {
    bool read;
    bool scalar;
    int words, exponent, modulus, random, constant, dest;
  };

  BlindRequest blind_request() const {
    return {top_->blind_op_o == 1,         top_->blind_scalar_o == 1,  int(top_->blind_words_o),
            int(top_->blind_exponent_o),   int(top_->blind_modulus_o), int(top_->blind_random_o),
            int(top_->blind_constant_o),   int(top_->blind_dest_o)};
  }

  void job_cycle(int) override {
    tick();
    serve_pending();
  }

  // The answer's data is written through the load-side port at once, and
  // the done pulse is scheduled at the fixed latency from the request
  void serve_pending() {
    while (!blind_pending_.empty() || !service_pending_.empty()) {
      if (!blind_pending_.empty()) {
        auto entry = blind_pending_.front();
        blind_pending_.erase(blind_pending_.begin());
        blind_outstanding_ = true;
        serve_blind(entry.first, entry.second);
      }
      if (!service_pending_.empty()) {
        auto entry = service_pending_.front();
        service_pending_.erase(service_pending_.begin());
        service_outstanding_ = true;
        serve_service(entry.first, entry.second);
      }
    }
  }

  void serve_blind(const BlindRequest &request, uint64_t accepted) {
    uint64_t data = 0;
    if (request.read) {
      Words word;
      check(read_span(request.exponent, 1, word), "blind port read timed out");
      data = word.empty() ? 0 : word[0];
      blind_reads_++;
    } else {
      check(request.scalar, "blind request without the scalar flag");
      Words exponent, modulus, random, constant;
      read_span(request.exponent, request.words, exponent);
      read_span(request.modulus, request.words, modulus);
      read_span(request.random, 1, random);
      read_span(request.constant, 2, constant);
      Bn a = bn_from_words(exponent), n = bn_from_words(modulus);
      Bn r = bn_from_words(random), c = bn_from_words(constant);
      // Bit 0 of r is the inverse of bit 0 of c (specification, section 9.3)
      if (BN_is_odd(c.get()) == BN_is_odd(r.get())) {
        if (BN_is_odd(r.get())) {
          BN_sub_word(r.get(), 1);
        } else {
          BN_add_word(r.get(), 1);
        }
      }
      BN_add(r.get(), r.get(), c.get());
      Bn blinded = bn_new();
      BN_mul(blinded.get(), r.get(), n.get(), g_ctx.get());
      BN_add(blinded.get(), blinded.get(), a.get());
      check(write_words(request.dest, bn_to_words(blinded.get(), request.words + 3)),
            "blind port write timed out");
      blinds_++;
    }
    uint64_t latency = request.read ? kReadLatency : kBlindLatency;
    check(cycle_ < accepted + latency, "blind port model slower than its latency");
    blind_data_ = data;
    blind_done_at_ = std::max(accepted + latency, cycle_);
  }

  void serve_service(const ServiceRequest &request, uint64_t accepted) {
    int bits = answer_service(request);
    uint64_t latency = kServiceCyclesPerBit * uint64_t(bits);
    check(cycle_ < accepted + latency, "service model slower than its latency");
    service_done_at_ = std::max(accepted + latency, cycle_);
  }

  int blinds_ = 0;
  int blind_reads_ = 0;
  std::vector<std::pair<BlindRequest, uint64_t>> blind_pending_;
  std::vector<std::pair<ServiceRequest, uint64_t>> service_pending_;
  bool blind_outstanding_ = false;
  bool service_outstanding_ = false;
  uint64_t blind_done_at_ = ~uint64_t(0);
  uint64_t service_done_at_ = ~uint64_t(0);
  uint64_t blind_data_ = 0;
};

// =============================================================================
// Shipped table
// =============================================================================

void check_shipped_curve(Harness &h, int number, const std::string &name, bool weierstrass,
                         bool a_minus3, int words, int ladder_top,
                         const std::vector<Words> &consts) {
  Vtb_ecc *top = h.top();
  top->check_curve_i = number;
  h.settle();
  check(top->check_known_o == 1, name + ": table does not know the curve");
  check(top->check_weierstrass_o == weierstrass, name + ": weierstrass flag");
  check(top->check_a_minus3_o == a_minus3, name + ": a = -3 flag");
  check(top->check_words_o == words, name + ": words");
  check(top->check_ladder_top_o == ladder_top, name + ": first ladder bit");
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
                        BN_num_bits(model->n.get()) + 64, model->consts);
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
  Bn pm2 = bn_copy(p.get());
  BN_sub_word(pm2.get(), 2);
  const BIGNUM *values[kNumConsts] = {p.get(),    zero.get(), a24_mont.get(), zero.get(), u_mont.get(),
                                      zero.get(), zero.get(), r2.get(),       r.get(),    zero.get(),
                                      zero.get(), pm2.get(),  zero.get()};
  std::vector<Words> consts;
  for (const BIGNUM *value : values) consts.push_back(bn_to_words(value, pad4(words)));
  check_shipped_curve(h, kX25519, "Curve25519 table", false, false, words, 254, consts);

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
  return reg_address(config.window, config.model->words, reg);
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
  Bn z_inv = mod_inverse(z.get(), model.p.get());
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

// =============================================================================
// Job programs
// =============================================================================

// Cycle counts of the jobs of each program and curve that pass their input
// checks. Every job must take exactly the cycles of the first.
struct CycleRecord {
  std::string label;
  uint64_t reference = 0;
  int jobs = 0;
};

std::vector<CycleRecord> g_job_cycles;

// Timed jobs whose ladder schedule was recorded, by curve and opcode
std::map<std::string, int> g_traced;

void record_cycles(const std::string &label, uint64_t cycles) {
  for (auto &entry : g_job_cycles) {
    if (entry.label == label) {
      entry.jobs++;
      check(entry.reference == cycles, label + ": " + std::to_string(cycles) +
                                           " cycles, the first job took " +
                                           std::to_string(entry.reference));
      return;
    }
  }
  g_job_cycles.push_back({label, cycles, 1});
}

bool write_random(Harness &h, const Config &config, const Words &words) {
  return h.write_words(config.window * kWindowWords + kRandomOffset, words);
}

void check_release_flags(const Config &config, const std::string &what, const RunResult &result) {
  check(result.range_checked && result.range_ok, config.label + " " + what + ": range flags");
  check(result.verify_checked && result.verify_ok, config.label + " " + what + ": verify flags");
}

// =============================================================================
// Ladder schedule
// =============================================================================

// Accept, launch and last select of one product, as offsets from the cycle
// in which the engine took the ladder bit of the product's step
struct ProductTiming {
  int slot;
  int64_t accept, launch, last;
  bool operator==(const ProductTiming &other) const {
    return slot == other.slot && accept == other.accept && launch == other.launch &&
           last == other.last;
  }
};

struct BitSchedule {
  int64_t period = 0;
  std::vector<ProductTiming> products;
  std::vector<int64_t> alu;
  std::vector<int64_t> alu_start;
  bool operator==(const BitSchedule &other) const {
    return period == other.period && products == other.products && alu == other.alu &&
           alu_start == other.alu_start;
  }
};

// A slot takes its products in the order it accepts them, and a product is
// accepted only when every earlier product of its slot has launched, so its
// launch is the next one on its slot and its last select the next after that.
// The ALU starts its commands in the order it accepts them, so the n-th start
// of the job belongs to the n-th accepted command.
std::vector<BitSchedule> bit_schedules(const std::vector<ScheduleEvent> &events) {
  std::vector<uint64_t> bits;
  std::vector<uint64_t> alu_starts;
  std::map<uint64_t, size_t> alu_index;
  for (const auto &event : events) {
    if (event.kind == 'b') bits.push_back(event.cycle);
    if (event.kind == 'v') alu_starts.push_back(event.cycle);
    if (event.kind == 'u') alu_index.emplace(event.cycle, alu_index.size());
  }
  std::vector<BitSchedule> schedules;
  for (size_t bit = 0; bit + 1 < bits.size(); bit++) {
    BitSchedule schedule;
    schedule.period = int64_t(bits[bit + 1] - bits[bit]);
    for (size_t i = 0; i < events.size(); i++) {
      const ScheduleEvent &event = events[i];
      if (event.cycle < bits[bit] || event.cycle >= bits[bit + 1]) continue;
      int64_t base = int64_t(bits[bit]);
      if (event.kind == 'u') {
        size_t index = alu_index.at(event.cycle);
        schedule.alu.push_back(int64_t(event.cycle) - base);
        schedule.alu_start.push_back(
            index < alu_starts.size() ? int64_t(alu_starts[index]) - base : -1);
      }
      if (event.kind != 'a') continue;
      ProductTiming timing{event.slot, int64_t(event.cycle) - base, -1, -1};
      for (size_t j = i + 1; j < events.size() && timing.last < 0; j++) {
        if (events[j].slot != event.slot) continue;
        if (timing.launch < 0 && events[j].kind == 's') {
          timing.launch = int64_t(events[j].cycle) - base;
        } else if (timing.launch >= 0 && events[j].kind == 'l') {
          timing.last = int64_t(events[j].cycle) - base;
        }
      }
      schedule.products.push_back(timing);
    }
    schedules.push_back(schedule);
  }
  return schedules;
}

// The first timed job of a curve and opcode prints the schedule of its
// middle ladder bit, with the products in acceptance order, which is
// program order, and checks the average counts of products and ALU commands
// per bit. The second timed job, with another key and other random words,
// must repeat the schedule of every bit exactly, so a bit's cycles and
// command order depend on its position in the ladder but not on b or c.
std::map<std::string, std::vector<BitSchedule>> g_schedules;

void check_schedule(Harness &h, const std::string &label, int products_per_bit,
                    int alu_per_bit) {
  std::vector<BitSchedule> schedules = bit_schedules(h.schedule());
  constexpr size_t kMargin = 8;
  check(schedules.size() > 3 * kMargin, label + ": too few ladder bits recorded");
  if (schedules.size() <= 3 * kMargin) return;
  auto found = g_schedules.find(label);
  if (found != g_schedules.end()) {
    size_t differing = 0;
    for (size_t bit = 0; bit < schedules.size() && bit < found->second.size(); bit++) {
      if (!(schedules[bit] == found->second[bit])) differing++;
    }
    check(schedules.size() == found->second.size() && differing == 0,
          label + ": " + std::to_string(differing) + " of " + std::to_string(schedules.size()) +
              " ladder bits differ from the same bits of the first job");
    std::printf("  %s: %zu ladder bits, schedule of every bit equal to the first job's\n",
                label.c_str(), schedules.size());
    return;
  }
  g_schedules[label] = schedules;
  size_t products = 0, alu = 0, bits = 0;
  for (size_t bit = kMargin; bit + kMargin < schedules.size(); bit++, bits++) {
    products += schedules[bit].products.size();
    alu += schedules[bit].alu.size();
  }
  check(products == bits * size_t(products_per_bit),
        label + ": " + std::to_string(products) + " products in " + std::to_string(bits) +
            " bits, expected " + std::to_string(products_per_bit) + " a bit");
  check(alu == bits * size_t(alu_per_bit),
        label + ": " + std::to_string(alu) + " ALU commands in " + std::to_string(bits) +
            " bits, expected " + std::to_string(alu_per_bit) + " a bit");
  const BitSchedule &middle = schedules[schedules.size() / 2];
  std::printf("  %s ladder bit %zu: %lld cycles, %zu products, %zu ALU commands\n",
              label.c_str(), schedules.size() / 2, (long long)middle.period,
              middle.products.size(), middle.alu.size());
  int passed = 0;
  for (size_t i = 0; i < middle.products.size(); i++) {
    const ProductTiming &t = middle.products[i];
    check(t.launch > t.accept && t.last > t.launch,
          label + ": product " + std::to_string(i + 1) + " of the bit never launched");
    std::printf("    P%-2zu slot %d  accept %4lld  launch %4lld  last %4lld\n", i + 1, t.slot,
                (long long)t.accept, (long long)t.launch, (long long)t.last);
    for (size_t j = 0; j < i; j++) {
      if (t.launch < middle.products[j].launch) passed++;
    }
  }
  std::printf("    ALU accepts:");
  for (int64_t offset : middle.alu) std::printf(" %lld", (long long)offset);
  std::printf("\n    products launched before an earlier accepted one: %d\n", passed);
}

// =============================================================================
// Cycle account of the point programs
// =============================================================================

// Figures of the Interface Specification, section 9.7, for the middle ladder
// bit of P-256 and the middle step of X25519. Only figures that the section
// gives are checked: the full product table and the ALU accepts of the
// ECDSA_SIGN bit, and the period and the product count of the ECDH bit and
// the X25519 step.
struct Account {
  std::string label;
  int64_t period;
  size_t products;
  size_t alu;
  std::vector<ProductTiming> product_table;
  std::vector<int64_t> alu_accepts;
};

// Labels whose recorded bit was compared with the account
std::set<std::string> g_accounted;
bool g_account = false;

const std::vector<Account> &accounts() {
  static const std::vector<Account> table = {
      {"P-256 jobs ECDSA_SIGN",
       285,
       14,
       14,
       {{2, 2, 4, 49},
        {3, 3, 8, 53},
        {1, 4, 50, 93},
        {3, 10, 55, 99},
        {2, 57, 58, 103},
        {1, 97, 98, 142},
        {2, 112, 113, 157},
        {1, 154, 155, 199},
        {3, 156, 159, 205},
        {2, 169, 170, 215},
        {1, 171, 201, 244},
        {2, 220, 221, 265},
        {3, 227, 228, 272},
        {1, 284, 285, 329}},
       {58, 68, 103, 105, 115, 146, 155, 157, 172, 219, 269, 270, 276, 277}},
      {"P-256 jobs ECDH", 288, 16, 0, {}, {}},
      {"Curve25519 jobs X25519", 167, 10, 0, {}, {}},
  };
  return table;
}

// Every command of the middle bit in acceptance order, products and ALU
// commands together, with the cycles of its acceptance and start
void print_commands(const std::string &label, size_t bit, const BitSchedule &schedule) {
  std::printf("  %s bit %zu commands, cycle 0 at the bit instruction:\n", label.c_str(), bit);
  size_t product = 0, alu = 0;
  while (product < schedule.products.size() || alu < schedule.alu.size()) {
    bool take_product =
        alu >= schedule.alu.size() ||
        (product < schedule.products.size() && schedule.products[product].accept <= schedule.alu[alu]);
    if (take_product) {
      const ProductTiming &t = schedule.products[product++];
      std::printf("    P%-2zu slot %d  accept %4lld  start %4lld  last %4lld\n", product, t.slot,
                  (long long)t.accept, (long long)t.launch, (long long)t.last);
    } else {
      std::printf("    A%-2zu         accept %4lld  start %4lld\n", alu + 1,
                  (long long)schedule.alu[alu], (long long)schedule.alu_start[alu]);
      alu++;
    }
  }
}

// Compares the middle bit of a recorded job with the account and returns the
// number of figures compared
int check_account(Harness &h, const std::string &label) {
  const Account *account = nullptr;
  for (const Account &entry : accounts()) {
    if (entry.label == label) account = &entry;
  }
  check(account != nullptr, label + ": no account");
  if (account == nullptr) return 0;
  std::vector<BitSchedule> schedules = bit_schedules(h.schedule());
  check(schedules.size() > 2, label + ": too few ladder bits recorded");
  if (schedules.size() <= 2) return 0;
  size_t bit = schedules.size() / 2;
  const BitSchedule &middle = schedules[bit];
  print_commands(label, bit, middle);
  int compared = 0;
  for (size_t i = 0; i < middle.alu.size(); i++) {
    check(middle.alu_start[i] >= middle.alu[i],
          label + ": ALU command " + std::to_string(i + 1) + " starts before its acceptance");
  }
  check(middle.period == account->period, label + ": bit of " + std::to_string(middle.period) +
                                              " cycles, the account gives " +
                                              std::to_string(account->period));
  check(middle.products.size() == account->products,
        label + ": " + std::to_string(middle.products.size()) + " products, the account gives " +
            std::to_string(account->products));
  compared += 2;
  if (account->alu != 0) {
    check(middle.alu.size() == account->alu,
          label + ": " + std::to_string(middle.alu.size()) + " ALU commands, the account gives " +
              std::to_string(account->alu));
    compared++;
  }
  for (size_t i = 0; i < account->product_table.size() && i < middle.products.size(); i++) {
    const ProductTiming &want = account->product_table[i];
    const ProductTiming &got = middle.products[i];
    check(got == want, label + ": P" + std::to_string(i + 1) + " slot " +
                           std::to_string(got.slot) + " accept " + std::to_string(got.accept) +
                           " start " + std::to_string(got.launch) + " last " +
                           std::to_string(got.last) + ", the account gives slot " +
                           std::to_string(want.slot) + " " + std::to_string(want.accept) + " " +
                           std::to_string(want.launch) + " " + std::to_string(want.last));
    compared += 4;
  }
  for (size_t i = 0; i < account->alu_accepts.size() && i < middle.alu.size(); i++) {
    check(middle.alu[i] == account->alu_accepts[i],
          label + ": ALU command " + std::to_string(i + 1) + " accepted at " +
              std::to_string(middle.alu[i]) + ", the account gives " +
              std::to_string(account->alu_accepts[i]));
    compared++;
  }
  std::printf("  %s: %d figures compared with the account\n", label.c_str(), compared);
  g_accounted.insert(label);
  return compared;
}

// ECDH: expected status from the specified check order, then x of d Q from
// OpenSSL
void test_ecdh(Harness &h, const Config &config, const BIGNUM *d, const BIGNUM *qx,
               const BIGNUM *qy, const std::string &what, bool timed,
               const Words &random = random_words(4)) {
  const CurveModel &model = *config.model;
  load_reg(h, config, 0, qx);
  load_reg(h, config, 1, qy);
  load_reg(h, config, 5, d);
  write_random(h, config, random);
  uint8_t expected = kOk;
  if (BN_is_zero(d) || BN_cmp(d, model.n.get()) >= 0) {
    expected = kScalarRange;
  } else if (BN_cmp(qx, model.p.get()) >= 0 || BN_cmp(qy, model.p.get()) >= 0) {
    expected = kOperandRange;
  } else {
    expected = reference_validate(model, qx, qy);
  }
  RunResult result;
  bool trace = timed && expected == kOk && g_traced[config.label + " ECDH"]++ < 2;
  h.record_schedule(trace);
  bool ran = run_checked(h, config, kEcdh, what, expected, result);
  h.record_schedule(false);
  if (!ran || expected != kOk) return;
  if (trace) check_schedule(h, config.label + " ECDH", 16, 14);
  if (trace && g_account) check_account(h, config.label + " ECDH");
  check_release_flags(config, what, result);
  Point q(EC_POINT_new(model.group.get()));
  EC_POINT_set_affine_coordinates(model.group.get(), q.get(), qx, qy, g_ctx.get());
  Point shared(EC_POINT_new(model.group.get()));
  EC_POINT_mul(model.group.get(), shared.get(), nullptr, q.get(), d, g_ctx.get());
  Affine want = affine_of(model, shared.get());
  Bn x = read_reg(h, config, 3);
  check(BN_cmp(x.get(), want.x.get()) == 0,
        config.label + " " + what + ": x " + bn_hex(x.get()) + " expected " + bn_hex(want.x.get()));
  if (timed) {
    record_cycles(config.label + " ECDH", result.cycles);
    std::printf("  %s: %llu cycles, %d products, %d ALU commands\n", what.c_str(),
                (unsigned long long)result.cycles, result.products, result.alu_commands);
  }
}

// Without full, P-384 and P-521 run their random keys and the short input
// checks only, to keep the regression time down
void ecdh_cases(Harness &h, const Config &config, int random_keys, bool full) {
  const CurveModel &model = *config.model;
  Point q = random_point(model);
  Affine qa = affine_of(model, q.get());
  for (int key = 0; key < random_keys; key++) {
    Point peer = random_point(model);
    Affine pa = affine_of(model, peer.get());
    Bn d = bn_random_nonzero_below(model.n.get());
    test_ecdh(h, config, d.get(), pa.x.get(), pa.y.get(), "ECDH random key " + std::to_string(key),
              true);
  }
  Bn one = bn_word(1), zero = bn_new();
  BN_zero(zero.get());
  Bn d = bn_random_nonzero_below(model.n.get());
  if (full) {
    test_ecdh(h, config, one.get(), qa.x.get(), qa.y.get(), "ECDH d = 1", true);
    Bn n_minus_1 = bn_copy(model.n.get());
    BN_sub_word(n_minus_1.get(), 1);
    test_ecdh(h, config, n_minus_1.get(), qa.x.get(), qa.y.get(), "ECDH d = n - 1", true);
  }

  // Input checks in their order
  Bn y_off = bn_copy(qa.y.get());
  BN_mod_add(y_off.get(), y_off.get(), BN_value_one(), model.p.get(), g_ctx.get());
  Bn big = bn_copy(model.p.get());
  test_ecdh(h, config, zero.get(), qa.x.get(), qa.y.get(), "ECDH d = 0", false);
  test_ecdh(h, config, model.n.get(), big.get(), qa.y.get(), "ECDH d = n, x = p", false);
  test_ecdh(h, config, d.get(), big.get(), qa.y.get(), "ECDH x = p", false);
  test_ecdh(h, config, d.get(), qa.x.get(), big.get(), "ECDH y = p", false);
  test_ecdh(h, config, d.get(), zero.get(), zero.get(), "ECDH Q = (0, 0)", false);
  test_ecdh(h, config, d.get(), qa.x.get(), y_off.get(), "ECDH Q off the curve", false);
}

// The P-256 point with x = 0
void ecdh_zero_x(Harness &h, const Config &config) {
  const CurveModel &model = *config.model;
  Point q(EC_POINT_new(model.group.get()));
  Bn zero = bn_new();
  BN_zero(zero.get());
  bool set = EC_POINT_set_compressed_coordinates(model.group.get(), q.get(), zero.get(), 0,
                                                 g_ctx.get()) == 1;
  check(set, "P-256 has no point with x = 0");
  if (!set) return;
  Affine qa = affine_of(model, q.get());
  Bn d = bn_random_nonzero_below(model.n.get());
  test_ecdh(h, config, d.get(), qa.x.get(), qa.y.get(), "ECDH Q = (0, sqrt(b))", true);
}

// X25519 against OpenSSL, with RFC 7748 byte strings reversed to integers
Bn reference_x25519(const BIGNUM *k, const BIGNUM *u, bool &zero) {
  unsigned char key[32], peer[32], secret[32];
  BN_bn2lebinpad(k, key, 32);
  BN_bn2lebinpad(u, peer, 32);
  EVP_PKEY *private_key = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, key, 32);
  EVP_PKEY *public_key = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, peer, 32);
  EVP_PKEY_CTX *ctx = EVP_PKEY_CTX_new(private_key, nullptr);
  size_t length = sizeof secret;
  bool ok = ctx && EVP_PKEY_derive_init(ctx) == 1 && EVP_PKEY_derive_set_peer(ctx, public_key) == 1 &&
            EVP_PKEY_derive(ctx, secret, &length) == 1;
  EVP_PKEY_CTX_free(ctx);
  EVP_PKEY_free(private_key);
  EVP_PKEY_free(public_key);
  // OpenSSL refuses an all-zero shared secret, which is the only failure here
  zero = !ok;
  if (!ok) std::memset(secret, 0, sizeof secret);
  return Bn(BN_lebin2bn(secret, 32, nullptr));
}

void test_x25519(Harness &h, const Config &config, const BIGNUM *k, const BIGNUM *u,
                 const std::string &what, bool timed) {
  load_reg(h, config, 0, u);
  load_reg(h, config, 5, k);
  write_random(h, config, random_words(4));
  bool zero = false;
  Bn want = reference_x25519(k, u, zero);
  RunResult result;
  bool trace = timed && !zero && g_traced[config.label + " X25519"]++ < 2;
  h.record_schedule(trace);
  bool ran = run_checked(h, config, kX25519Job, what, zero ? kX25519Zero : kOk, result);
  h.record_schedule(false);
  if (!ran) return;
  if (trace) check_schedule(h, config.label + " X25519", 10, 8);
  if (trace && g_account) check_account(h, config.label + " X25519");
  if (timed) record_cycles(config.label + " X25519", result.cycles);
  if (zero) return;
  check_release_flags(config, what, result);
  Bn got = read_reg(h, config, 3);
  check(BN_cmp(got.get(), want.get()) == 0,
        config.label + " " + what + ": u " + bn_hex(got.get()) + " expected " + bn_hex(want.get()));
  if (timed) {
    std::printf("  %s: %llu cycles, %d products, %d ALU commands\n", what.c_str(),
                (unsigned long long)result.cycles, result.products, result.alu_commands);
  }
}

void x25519_cases(Harness &h, const Config &config, int random_keys) {
  const CurveModel &model = *config.model;
  Bn limit = bn_new();
  BN_lshift(limit.get(), BN_value_one(), 256);
  for (int key = 0; key < random_keys; key++) {
    Bn k = bn_random_below(limit.get());
    Bn u = bn_random_below(model.p.get());
    test_x25519(h, config, k.get(), u.get(), "X25519 random key " + std::to_string(key), true);
  }
  // Bit patterns that keep the ladder bit, change it at every step, or
  // follow a random key; every job must take the count of the first
  const char *patterns[] = {
      "FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFF",
      "AAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAAA",
      "5555555555555555555555555555555555555555555555555555555555555555",
      "0000000000000000000000000000000000000000000000000000000000000000",
  };
  for (const char *text : patterns) {
    Bn pattern = bn_from_hex(text);
    Bn peer = bn_random_below(model.p.get());
    test_x25519(h, config, pattern.get(), peer.get(), std::string("X25519 k = ") + std::string(text).substr(0, 8) + "...",
                true);
  }
  Bn k = bn_random_below(limit.get());
  Bn u = bn_random_below(model.p.get());
  BN_set_bit(u.get(), 255);
  test_x25519(h, config, k.get(), u.get(), "X25519 u with bit 255 set", true);
  Bn u_high = bn_copy(model.p.get());
  BN_add_word(u_high.get(), 5);
  k = bn_random_below(limit.get());
  test_x25519(h, config, k.get(), u_high.get(), "X25519 u = p + 5", true);

  // Points of small order: every clamped k gives the all-zero output. Each
  // case takes a new key, so the spread check covers these keys as well.
  const char *small_order[] = {
      "0",
      "1",
      "00B8495F16056286FDB1329CEB8D09DA6AC49FF1FAE35616AEB8413B7C7AEBE0",
      "57119FD0DD4E22D8868E1C58C45C44045BEF839C55B1D0B1248C50A3BC959C5F",
      "7FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFEC",
      "7FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFED",
      "7FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFEE",
  };
  for (const char *text : small_order) {
    Bn point = bn_from_hex(text);
    k = bn_random_below(limit.get());
    test_x25519(h, config, k.get(), point.get(), std::string("X25519 small order u = ") + text,
                true);
  }
}

// ECDSA_SIGN: k = v mod n from words 0 to sn, r_k in word sn + 1
void test_sign(Harness &h, const Config &config, const BIGNUM *d, const BIGNUM *e,
               const Words &random, const std::string &what, bool timed) {
  const CurveModel &model = *config.model;
  int sn = model.words;
  load_reg(h, config, 0, e);
  load_reg(h, config, 5, d);
  write_random(h, config, random);
  Bn v = bn_from_words(Words(random.begin(), random.begin() + sn + 1));
  Bn k = bn_new();
  BN_mod(k.get(), v.get(), model.n.get(), g_ctx.get());

  // Reference r and s from OpenSSL's point and BIGNUM arithmetic
  uint8_t expected = kOk;
  Bn r = bn_new(), s = bn_new();
  if (BN_is_zero(d) || BN_cmp(d, model.n.get()) >= 0) {
    expected = kScalarRange;
  } else if (BN_is_zero(k.get())) {
    expected = kSignRetry;
  } else {
    Point point(EC_POINT_new(model.group.get()));
    EC_POINT_mul(model.group.get(), point.get(), k.get(), nullptr, nullptr, g_ctx.get());
    Affine pa = affine_of(model, point.get());
    BN_mod(r.get(), pa.x.get(), model.n.get(), g_ctx.get());
    Bn k_inv = mod_inverse(k.get(), model.n.get());
    Bn rd = mod_mul(r.get(), d, model.n.get());
    Bn sum = bn_new();
    BN_mod_add(sum.get(), e, rd.get(), model.n.get(), g_ctx.get());
    s = mod_mul(k_inv.get(), sum.get(), model.n.get());
    if (BN_is_zero(r.get()) || BN_is_zero(s.get())) expected = kSignRetry;
  }
  RunResult result;
  bool trace = timed && g_traced[config.label + " ECDSA_SIGN"]++ < 2;
  h.record_schedule(trace);
  bool ran = run_checked(h, config, kSign, what, expected, result);
  h.record_schedule(false);
  if (!ran) return;
  if (trace) check_schedule(h, config.label + " ECDSA_SIGN", 14, 14);
  if (trace && g_account) check_account(h, config.label + " ECDSA_SIGN");
  if (timed) record_cycles(config.label + " ECDSA_SIGN", result.cycles);
  if (expected != kOk) return;
  check_release_flags(config, what, result);
  Bn got_r = read_reg(h, config, 3), got_s = read_reg(h, config, 4);
  check(BN_cmp(got_r.get(), r.get()) == 0,
        config.label + " " + what + ": r " + bn_hex(got_r.get()) + " expected " + bn_hex(r.get()));
  check(BN_cmp(got_s.get(), s.get()) == 0,
        config.label + " " + what + ": s " + bn_hex(got_s.get()) + " expected " + bn_hex(s.get()));

  // OpenSSL's ECDSA verification of the engine's signature
  EC_KEY *key = EC_KEY_new();
  EC_KEY_set_group(key, model.group.get());
  Point q(EC_POINT_new(model.group.get()));
  EC_POINT_mul(model.group.get(), q.get(), d, nullptr, nullptr, g_ctx.get());
  EC_KEY_set_public_key(key, q.get());
  ECDSA_SIG *signature = ECDSA_SIG_new();
  ECDSA_SIG_set0(signature, BN_dup(got_r.get()), BN_dup(got_s.get()));
  int digest_bytes = std::min((BN_num_bits(model.n.get()) + 7) / 8, 64);
  std::vector<unsigned char> digest(digest_bytes);
  BN_bn2binpad(e, digest.data(), digest_bytes);
  check(ECDSA_do_verify(digest.data(), digest_bytes, signature, key) == 1,
        config.label + " " + what + ": OpenSSL does not verify the signature");
  ECDSA_SIG_free(signature);
  EC_KEY_free(key);
  if (timed) {
    std::printf("  %s: %llu cycles, %d products, %d ALU commands\n", what.c_str(),
                (unsigned long long)result.cycles, result.products, result.alu_commands);
  }
}

// A digest value of at most min(bitlen(n), 512) bits, as the load stage
// leaves it
Bn random_digest(const CurveModel &model) {
  Bn limit = bn_new();
  BN_lshift(limit.get(), BN_value_one(), std::min(BN_num_bits(model.n.get()), 512));
  return bn_random_below(limit.get());
}

void sign_cases(Harness &h, const Config &config, int random_keys, bool full) {
  const CurveModel &model = *config.model;
  int sn = model.words;
  for (int key = 0; key < random_keys; key++) {
    Bn d = bn_random_nonzero_below(model.n.get());
    Bn e = random_digest(model);
    test_sign(h, config, d.get(), e.get(), random_words(sn + 2),
              "ECDSA_SIGN random key " + std::to_string(key), true);
  }

  // v = n gives k = 0
  Bn d = bn_random_nonzero_below(model.n.get());
  Bn e = random_digest(model);
  Words random = bn_to_words(model.n.get(), sn + 1);
  random.push_back(g_rng());
  if (full) test_sign(h, config, d.get(), e.get(), random, "ECDSA_SIGN k = 0", true);

  // e = -r d mod n gives s = 0
  random = random_words(sn + 2);
  Bn v = bn_from_words(Words(random.begin(), random.begin() + sn + 1));
  Bn k = bn_new();
  BN_mod(k.get(), v.get(), model.n.get(), g_ctx.get());
  Point point(EC_POINT_new(model.group.get()));
  EC_POINT_mul(model.group.get(), point.get(), k.get(), nullptr, nullptr, g_ctx.get());
  Affine pa = affine_of(model, point.get());
  Bn r = bn_new();
  BN_mod(r.get(), pa.x.get(), model.n.get(), g_ctx.get());
  Bn rd = mod_mul(r.get(), d.get(), model.n.get());
  Bn e_zero = bn_new();
  BN_mod_sub(e_zero.get(), model.n.get(), rd.get(), model.n.get(), g_ctx.get());
  if (full && BN_num_bits(e_zero.get()) <= 512) {
    test_sign(h, config, d.get(), e_zero.get(), random, "ECDSA_SIGN s = 0", true);
  }

  // Scalar checks
  Bn zero = bn_new();
  BN_zero(zero.get());
  test_sign(h, config, zero.get(), e.get(), random_words(sn + 2), "ECDSA_SIGN d = 0", false);
  test_sign(h, config, model.n.get(), e.get(), random_words(sn + 2), "ECDSA_SIGN d = n", false);
}

// Random word r whose sum with c is even or odd before bit 0 of r is replaced
uint64_t blinding_word(const CurveModel &model, bool even) {
  uint64_t c_low = model.consts[kC].empty() ? 0 : model.consts[kC][0];
  return (g_rng() & ~1ull) | ((c_low & 1) ^ (even ? 0 : 1));
}

// Scalars at the ends of the fold, each with r + c even and odd before the
// bit-0 rule, for ECDH (d) and ECDSA_SIGN (k from the nonce words). Without
// all (+edges), only 1 and n - 1 run.
void edge_cases(Harness &h, const Config &config, bool all) {
  const CurveModel &model = *config.model;
  const BIGNUM *n = model.n.get();
  int sn = model.words;
  std::vector<std::pair<std::string, Bn>> scalars;
  scalars.emplace_back("1", bn_word(1));
  scalars.emplace_back("n - 1", bn_copy(n));
  BN_sub_word(scalars.back().second.get(), 1);
  if (all) {
    scalars.emplace_back("2", bn_word(2));
    scalars.emplace_back("3", bn_word(3));
    scalars.emplace_back("n - 2", bn_copy(n));
    BN_sub_word(scalars.back().second.get(), 2);
    scalars.emplace_back("(n - 1) / 2", bn_copy(n));
    BN_rshift1(scalars.back().second.get(), scalars.back().second.get());
    scalars.emplace_back("(n + 1) / 2", bn_copy(n));
    BN_add_word(scalars.back().second.get(), 1);
    BN_rshift1(scalars.back().second.get(), scalars.back().second.get());
  }
  Point q = random_point(model);
  Affine qa = affine_of(model, q.get());
  for (const auto &entry : scalars) {
    for (bool even : {true, false}) {
      std::string parity = even ? ", r + c even" : ", r + c odd";
      // Without +edges only the two cases that always met infinity before
      // the fold: ECDH with d = n - 1 and signing with k = 1 and r + c even
      bool ecdh = all || (entry.first == "n - 1" && even);
      bool sign = all || (entry.first == "1" && even);
      if (ecdh) {
        Words random = random_words(4);
        random[0] = blinding_word(model, even);
        test_ecdh(h, config, entry.second.get(), qa.x.get(), qa.y.get(),
                  "ECDH d = " + entry.first + parity, true, random);
      }
      if (sign) {
        Words nonce = bn_to_words(entry.second.get(), sn + 1);
        nonce.push_back(blinding_word(model, even));
        Bn d = bn_random_nonzero_below(n);
        Bn e = random_digest(model);
        test_sign(h, config, d.get(), e.get(), nonce, "ECDSA_SIGN k = " + entry.first + parity,
                  true);
      }
    }
  }
  if (!all) return;

  // r + c = -1 modulo 2^40, which failed d = 2 on the earlier ladder
  Words random = random_words(4);
  uint64_t c_low = model.consts[kC].empty() ? 0 : model.consts[kC][0];
  random[0] = (random[0] & ~((1ull << 40) - 1)) | ((~c_low) & ((1ull << 40) - 1));
  test_ecdh(h, config, bn_word(2).get(), qa.x.get(), qa.y.get(),
            "ECDH d = 2, r + c = -1 mod 2^40", true, random);
}

// Halt in the middle of a doubling, then a clean doubling on the same units
// Curve constants of a configuration written into its register window
void write_config_constants(Harness &h, const Config &config, const std::string &what) {
  h.top()->table_select_i = 0;
  h.top()->owner_map_i = config.owner_map;
  uint8_t status = 0xff;
  check(h.write_constants(config.model->number, reg_addr(config, kRegConst), status) &&
            status == kOk,
        what + ": constant writer");
}

void test_halt(Harness &h, CurveModel &p256) {
  Config config{&p256, true, true, 0xe, 0, "P-256 halt"};
  write_config_constants(h, config, "halt test");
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

// One ECDSA_SIGN and one ECDH on P-256 and one X25519 on the shipped table,
// each recorded and compared with the account
void run_account(Harness &h, CurveModel &p256) {
  CurveModel x25519;
  x25519.name = "Curve25519";
  x25519.number = kX25519;
  x25519.p = bn_new();
  BN_lshift(x25519.p.get(), BN_value_one(), 255);
  BN_sub_word(x25519.p.get(), 19);
  x25519.words = 4;
  Config configs[] = {
      {&p256, true, true, 0xe, 0, "P-256 jobs"},
      {&x25519, true, false, 0xe, 1, "Curve25519 jobs"},
  };
  for (Config &config : configs) {
    std::printf("config %s\n", config.label.c_str());
    write_config_constants(h, config, config.label);
    if (config.model->number == kX25519) {
      Bn limit = bn_new();
      BN_lshift(limit.get(), BN_value_one(), 256);
      Bn k = bn_random_below(limit.get());
      Bn u = bn_random_below(config.model->p.get());
      test_x25519(h, config, k.get(), u.get(), "X25519 random key", true);
      continue;
    }
    const CurveModel &model = *config.model;
    Bn d = bn_random_nonzero_below(model.n.get());
    Bn e = random_digest(model);
    test_sign(h, config, d.get(), e.get(), random_words(model.words + 2), "ECDSA_SIGN random key",
              true);
    Point peer = random_point(model);
    Affine pa = affine_of(model, peer.get());
    d = bn_random_nonzero_below(model.n.get());
    test_ecdh(h, config, d.get(), pa.x.get(), pa.y.get(), "ECDH random key", true);
  }
}

int finish(const std::string &name) {
  for (const std::string &known : g_known) std::printf("KNOWN ISSUE %s\n", known.c_str());
  std::printf("checks %d, failures %zu, known issues %zu\n", g_checks, g_failures.size(),
              g_known.size());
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
  bool jobs_only = false;
  bool all_edges = false;
  int keys = 2;
  int wide_keys = 1;
  std::string only;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "+halt") halt_only = true;
    if (arg == "+schedule") g_account = true;
    if (arg.rfind("+only=", 0) == 0) only = arg.substr(6);
    if (arg == "+trace") g_trace = true;
    if (arg == "+jobs") jobs_only = true;
    if (arg == "+edges") all_edges = true;
    if (arg.rfind("+keys=", 0) == 0) keys = std::atoi(arg.c_str() + 6);
    if (arg.rfind("+wide_keys=", 0) == 0) wide_keys = std::atoi(arg.c_str() + 11);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg.rfind("+cases=", 0) == 0) cases_dir = arg.substr(7);
  }
  std::printf("tb_ecc seed %llu\n", (unsigned long long)seed);
  g_rng.seed(seed);

  const std::string name = halt_only   ? "test-pri_ecc-halt"
                           : g_account ? "test-pri_ecc-schedule"
                                       : "test-pri_ecc";
  Harness h(context.get());
  if (!h.reset(kOwnerMap)) {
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
  if (g_account) {
    run_account(h, p256);
    check(g_accounted.size() == accounts().size(),
          "schedule: " + std::to_string(g_accounted.size()) + " of " +
              std::to_string(accounts().size()) + " accounts compared");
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
    if (jobs_only || (!only.empty() && config.label != only)) continue;
    bool report = config.label == "P-256";
    run_config(h, config, epoch++, report ? &double_cycles : nullptr,
               report ? &add_cycles : nullptr);
  }

  // Curve checks at start: Curve25519 and an unknown curve have no
  // Weierstrass programs, and the writer refuses an unknown curve
  h.top()->table_select_i = 0;
  RunResult result;
  h.top()->owner_map_i = 0xe;
  result = h.run(kDouble, kX25519, 4, 0);
  check(result.finished && result.status == kBadCurve, "Curve25519 doubling not refused");
  result = h.run(kDouble, 7, 4, 0);
  check(result.finished && result.status == kBadCurve, "curve 7 doubling not refused");
  uint8_t status = 0;
  check(h.write_constants(7, 0, status) && status == kBadCurve, "writer accepted curve 7");

  // Job programs on the shipped table, with slot 0 left to the inversion
  // service as at the top level
  CurveModel x25519;
  x25519.name = "Curve25519";
  x25519.number = kX25519;
  x25519.p = bn_new();
  BN_lshift(x25519.p.get(), BN_value_one(), 255);
  BN_sub_word(x25519.p.get(), 19);
  x25519.words = 4;
  std::vector<Config> jobs = {
      {&p256, true, true, 0xe, 0, "P-256 jobs"},
      {&p384, true, true, 0xe, 1, "P-384 jobs"},
      {&p521, true, true, 0xe, 0, "P-521 jobs"},
      {&x25519, true, false, 0xe, 1, "Curve25519 jobs"},
  };
  for (Config &config : jobs) {
    if (!only.empty() && config.label != only) continue;
    std::printf("config %s\n", config.label.c_str());
    write_config_constants(h, config, config.label);
    if (config.model->number == kX25519) {
      x25519_cases(h, config, keys);
      continue;
    }
    bool full = config.model->number == kP256 || wide_keys > 1;
    int random_keys = config.model->number == kP256 ? keys : wide_keys;
    ecdh_cases(h, config, random_keys, full);
    if (config.model->number == kP256) ecdh_zero_x(h, config);
    sign_cases(h, config, random_keys, full);
    if (config.model->number == kP256 || all_edges) edge_cases(h, config, all_edges);
  }

  if (!jobs_only) {
    std::printf("cycles P-256 doubling entry: %llu\n", (unsigned long long)double_cycles);
    std::printf("cycles P-256 addition entry: %llu\n", (unsigned long long)add_cycles);
  }
  for (const auto &entry : g_job_cycles) {
    if (entry.jobs < 2) {
      std::printf("compute cycles %s: %llu, spread not checked with one job\n",
                  entry.label.c_str(), (unsigned long long)entry.reference);
      continue;
    }
    std::printf("compute cycles %s: %llu in each of %d jobs\n", entry.label.c_str(),
                (unsigned long long)entry.reference, entry.jobs);
  }
  std::printf("blind requests %d, blind reads %d, service requests %d\n", h.blinds(),
              h.blind_reads(), h.services());
  return finish(name);
}
