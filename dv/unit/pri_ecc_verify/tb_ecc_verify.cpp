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

#include "tb_ecc_common.h"

namespace {

using namespace ecc_tb;

// =============================================================================
// Constants
// =============================================================================

constexpr unsigned kOwnerMap = 0xe;  // slots 1 to 3, slot 0 stays with the service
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

std::string g_only;

std::vector<unsigned char> random_bytes(int count) {
  std::vector<unsigned char> bytes(count);
  for (auto &byte : bytes) byte = uint8_t(g_rng());
  return bytes;
}

// =============================================================================
// Harness
// =============================================================================

class Harness : public EccHarness {
 public:
  explicit Harness(VerilatedContext *context) : EccHarness(context, kJobTimeout) {}

  RunResult run_job(int curve, int words, int window, int width) {
    top_->job_width_i = width;
    return run(kVerify, curve, words, window);
  }

 private:
  // The service request is taken at this cycle's edge and answered before
  // the job runs on
  void job_cycle(int window) override {
    check(!top_->blind_valid_o, "ECDSA_VERIFY used the blind port");
    bool service_taken = top_->svc_valid_o && top_->svc_ready_i;
    ServiceRequest service = service_request();
    tick();
    if (service_taken) serve_service(service, window);
  }

  void serve_service(const ServiceRequest &request, int window) {
    uint64_t accepted = cycle_ - 1;
    top_->svc_ready_i = 0;
    int pad = pad4(request.words);
    int window_base = window * kWindowWords;
    check(request.scratch + 4 * pad <= window_base + kFirstTableReg * pad,
          "service: scratch registers reach the tables");
    check(request.dest < request.scratch || request.dest >= request.scratch + 4 * pad,
          "service: dest overlaps scratch");
    check(request.src < request.scratch || request.src >= request.scratch + 4 * pad,
          "service: src overlaps scratch");
    check(request.src != request.dest, "service: src equals dest");
    int bits = answer_service(request);
    uint64_t latency = service_latency(bits, request.mod_id);
    check(cycle_ - accepted <= latency, "service model slower than its latency");
    while (cycle_ - accepted < latency) tick();
    top_->svc_done_valid_i = 1;
    top_->svc_done_status_i = 0;
    tick();
    top_->svc_done_valid_i = 0;
    top_->svc_ready_i = 1;
  }
};

// =============================================================================
// Reference
// =============================================================================

// e_value, when set, is the e given to the job in place of the digest's
// value. The chosen cases of P-521 need an e of up to 521 bits, above the
// 64-octet digest limit, and give OpenSSL that e shifted into the leftmost
// 521 bits of a 66-octet digest, which OpenSSL truncates back to e.
struct Signature {
  Bn qx, qy;
  std::vector<unsigned char> digest;
  Bn r, s;
  Bn e_value;
};

Signature copy_signature(const Signature &from) {
  return {bn_copy(from.qx.get()), bn_copy(from.qy.get()), from.digest, bn_copy(from.r.get()),
          bn_copy(from.s.get()), from.e_value ? bn_copy(from.e_value.get()) : Bn()};
}

// e as the load stage leaves it: the first L octets of a longer digest
Bn digest_value(const CurveModel &model, const Signature &sig) {
  if (sig.e_value) return bn_copy(sig.e_value.get());
  int used = std::min(int(sig.digest.size()), model.octets);
  return Bn(BN_bin2bn(sig.digest.data(), used, nullptr));
}

// A digest of L octets that OpenSSL reads as e
void set_digest(const CurveModel &model, const BIGNUM *e, Signature &sig) {
  int spare = 8 * model.octets - BN_num_bits(model.n.get());
  Bn shifted = bn_new();
  BN_lshift(shifted.get(), e, spare);
  sig.digest.assign(model.octets, 0);
  BN_bn2binpad(shifted.get(), sig.digest.data(), model.octets);
  if (spare > 0) sig.e_value = bn_copy(e);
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

// Nonces come from a generator of their own, seeded from the run seed, so
// that the other draws of the run do not depend on how signatures are made
std::mt19937_64 g_nonce_rng;

Bn random_nonce(const CurveModel &model) {
  std::vector<unsigned char> bytes(model.octets + 8);
  Bn k = bn_new();
  while (BN_is_zero(k.get())) {
    for (auto &byte : bytes) byte = uint8_t(g_nonce_rng());
    Bn wide(BN_bin2bn(bytes.data(), int(bytes.size()), nullptr));
    BN_mod(k.get(), wide.get(), model.n.get(), g_ctx.get());
  }
  return k;
}

// OpenSSL's ECDSA signature with a nonce from the testbench's generator,
// passed as k^-1 and x(k G) mod n, so that r, s, u1 and u2 repeat from the
// seed. A nonce with r or s zero is drawn again.
ECDSA_SIG *sign_digest(const CurveModel &model, const std::vector<unsigned char> &digest,
                       EC_KEY *key) {
  for (int attempt = 0; attempt < 4; attempt++) {
    Bn k = random_nonce(model);
    Point kg = public_point(model, k.get());
    Bn x = bn_new();
    Bn r = bn_new();
    EC_POINT_get_affine_coordinates(model.group.get(), kg.get(), x.get(), nullptr, g_ctx.get());
    BN_mod(r.get(), x.get(), model.n.get(), g_ctx.get());
    if (BN_is_zero(r.get())) continue;
    Bn k_inv = mod_inverse(k.get(), model.n.get());
    ECDSA_SIG *signature =
        ECDSA_do_sign_ex(digest.data(), int(digest.size()), k_inv.get(), r.get(), key);
    if (signature != nullptr) return signature;
  }
  std::printf("FAIL test-pri_ecc_verify: OpenSSL ECDSA_do_sign_ex failed\n");
  std::exit(1);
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
  ECDSA_SIG *signature = sign_digest(model, sig.digest, key);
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
  set_digest(model, e.get(), sig);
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

// Reads the Jacobian table entry at register reg (Montgomery form) and
// returns its affine point, or null when Z is zero or it is off the curve
Point table_point(Harness &h, const CurveModel &model, int window, int reg) {
  // Words above the word count are not part of the value
  Words x, y, z;
  h.read_words(reg_address(window, model.words, reg), model.words, x);
  h.read_words(reg_address(window, model.words, reg + 1), model.words, y);
  h.read_words(reg_address(window, model.words, reg + 2), model.words, z);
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
  return h.write_words(reg_address(config.window, model.words, reg),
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
  uint8_t status = 0xff;
  bool ok = h.write_constants(model.number, reg_address(config.window, model.words, kRegConst),
                              status) &&
            status == kOk;
  check(ok, what + ": constant writer");
  ok = load_value(h, config, 0, sig.qx.get()) && load_value(h, config, 1, sig.qy.get()) &&
       load_value(h, config, 2, digest_value(model, sig).get()) &&
       load_value(h, config, 3, sig.r.get()) && load_value(h, config, 4, sig.s.get());
  check(ok, what + ": input load");
  Words marker = random_words(kWindowWords - kRandomOffset);
  h.write_words(base + kRandomOffset, marker);

  uint8_t expected = expected_status(model, sig);
  RunResult result = h.run_job(model.number, model.words, config.window, width);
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
    Bn small_e = bn_word(0x2b);
    Signature small;
    set_digest(model, small_e.get(), small);
    ECDSA_SIG *signature = sign_digest(model, small.digest, key);
    const BIGNUM *r = nullptr, *s = nullptr;
    ECDSA_SIG_get0(signature, &r, &s);
    above.r = bn_copy(r);
    above.s = bn_copy(s);
    ECDSA_SIG_free(signature);
    EC_KEY_free(key);
    Bn e = bn_word(0x2b);
    BN_add(e.get(), e.get(), model.n.get());
    set_digest(model, e.get(), above);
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
    if (model.number == kP256 && cycles && (g_best_p256 == 0 || cycles < g_best_p256)) {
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
  g_nonce_rng.seed(seed ^ 0x6e6f6e6365ULL);

  Harness h(context.get());
  if (!h.reset(kOwnerMap)) {
    std::printf("FAIL test-pri_ecc_verify: operand memory sweep did not finish\n");
    return 1;
  }

  CurveModel p256 = named_curve("P-256", NID_X9_62_prime256v1, kP256);
  CurveModel p384 = named_curve("P-384", NID_secp384r1, kP384);
  CurveModel p521 = named_curve("P-521", NID_secp521r1, kP521);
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
  if (!g_failures.empty()) {
    std::printf("FAIL %s: %zu errors\n", full ? "test-pri_ecc_verify-long" : "test-pri_ecc_verify",
                g_failures.size());
    return 1;
  }
  std::printf("PASS %s\n", full ? "test-pri_ecc_verify-long" : "test-pri_ecc_verify");
  return 0;
}
