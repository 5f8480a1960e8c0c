// =============================================================================
// test_curve_model.cpp : curve model checked against OpenSSL
// =============================================================================

#include <openssl/bn.h>

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "curve_corpus.h"
#include "curve_openssl.h"
#include "pri_curve.h"
#include "pri_model.h"

namespace {

using pri::Octets;

constexpr uint64_t kSeed = 0x4543432d4d4f4445ull;  // "ECC-MODE"

constexpr uint64_t kIn0Addr = 0x10000;
constexpr uint64_t kIn1Addr = 0x20000;
constexpr uint64_t kIn2Addr = 0x30000;
constexpr uint64_t kResultAddr = 0x40000;

const uint8_t kNistCurves[] = {pri::CURVE_P256, pri::CURVE_P384, pri::CURVE_P521};

// =============================================================================
// Bookkeeping
// =============================================================================

unsigned g_checks = 0;
unsigned g_failures = 0;
std::string g_first_failure;

void expect(bool condition, const std::string& what) {
  ++g_checks;
  if (condition) return;
  ++g_failures;
  if (g_first_failure.empty()) g_first_failure = what;
  std::printf("  mismatch: %s\n", what.c_str());
}

std::string hex(const Octets& bytes) {
  std::string out;
  char digits[3];
  for (uint8_t byte : bytes) {
    std::snprintf(digits, sizeof digits, "%02x", byte);
    out += digits;
  }
  return out.empty() ? "(empty)" : out;
}

std::string code(uint8_t status) { return pri::status_name(status); }

// =============================================================================
// Random values
// =============================================================================

std::mt19937_64 g_random(kSeed);

Octets random_bytes(size_t count) {
  Octets out(count);
  for (auto& byte : out) byte = uint8_t(g_random());
  return out;
}

Octets random_below(const Octets& limit) {
  for (;;) {
    Octets value = random_bytes(limit.size());
    value[0] &= limit[0];
    Octets stripped = pri::strip_octets(value);
    if (!stripped.empty() && std::lexicographical_compare(value.begin(), value.end(),
                                                          limit.begin(), limit.end()))
      return stripped;
  }
}

Octets plus(const Octets& value, long addend) {
  BIGNUM* bn = BN_bin2bn(value.data(), int(value.size()), nullptr);
  if (addend >= 0)
    BN_add_word(bn, static_cast<BN_ULONG>(addend));
  else
    BN_sub_word(bn, static_cast<BN_ULONG>(-addend));
  Octets out(size_t(BN_num_bytes(bn)));
  BN_bn2bin(bn, out.data());
  BN_free(bn);
  return out;
}

// (a op b) mod n on octets
Octets mod_op(const Octets& a, const Octets& b, const Octets& n, char op) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* x = BN_bin2bn(a.data(), int(a.size()), nullptr);
  BIGNUM* y = BN_bin2bn(b.data(), int(b.size()), nullptr);
  BIGNUM* m = BN_bin2bn(n.data(), int(n.size()), nullptr);
  BIGNUM* r = BN_new();
  if (op == '*') BN_mod_mul(r, x, y, m, ctx);
  if (op == '-') BN_mod_sub(r, x, y, m, ctx);
  if (op == '+') BN_mod_add(r, x, y, m, ctx);
  Octets out(size_t(BN_num_bytes(r)));
  BN_bn2bin(r, out.data());
  BN_free(x);
  BN_free(y);
  BN_free(m);
  BN_free(r);
  BN_CTX_free(ctx);
  return out;
}

// Words v, least significant first, of sn + 1 words with r_k after them
std::vector<uint64_t> words_for(uint8_t curve, const Octets& v, uint64_t blind) {
  unsigned count = pri::curve_size(curve).words + 1;
  std::vector<uint64_t> words = pri::scalar_words(v, count);
  words.push_back(blind);
  return words;
}

// =============================================================================
// Jobs on a model and a simple host
// =============================================================================

struct Bench {
  pri::Model model;
  pri::MemoryHost host;

  Bench() {
    for (unsigned slot = 0; slot < pri::kNumSlots; ++slot) model.write_reg(0x040 + 4 * slot, 0xff);
  }

  void load(unsigned slot, uint8_t curve, const Octets& scalar) {
    bool loaded = model.key_load(slot, pri::curve_key_beats(curve, scalar));
    expect(loaded, "curve key refused by the model");
  }

  pri::Expected run(const pri::Descriptor& fields) {
    auto desc = pri::Model::encode(fields);
    return model.predict(0, 0, desc.data(), host);
  }
};

pri::Descriptor job(uint8_t opcode, uint8_t curve, uint8_t slot) {
  pri::Descriptor fields;
  fields.opcode = opcode;
  fields.curve = curve;
  fields.slot = opcode == pri::OP_ECDSA_VERIFY ? 0 : slot;
  fields.tag = 0x5eed;
  if (opcode != pri::OP_ECDSA_VERIFY) {
    fields.result_addr = kResultAddr;
    fields.result_len = pri::curve_result_bytes(opcode, curve);
  }
  return fields;
}

pri::Descriptor sign_job(Bench& bench, uint8_t curve, uint8_t slot, const Octets& digest) {
  pri::Descriptor fields = job(pri::OP_ECDSA_SIGN, curve, slot);
  bench.host.write(kIn0Addr, digest);
  fields.in0_addr = kIn0Addr;
  fields.in0_len = uint32_t(digest.size());
  return fields;
}

pri::Descriptor verify_job(Bench& bench, uint8_t curve, const Octets& q, const Octets& digest,
                           const Octets& signature) {
  pri::Descriptor fields = job(pri::OP_ECDSA_VERIFY, curve, 0);
  bench.host.write(kIn0Addr, q);
  bench.host.write(kIn1Addr, digest);
  bench.host.write(kIn2Addr, signature);
  fields.in0_addr = kIn0Addr;
  fields.in0_len = uint32_t(q.size());
  fields.in1_addr = kIn1Addr;
  fields.in1_len = uint32_t(digest.size());
  fields.in2_addr = kIn2Addr;
  fields.in2_len = uint32_t(signature.size());
  return fields;
}

pri::Descriptor point_job(Bench& bench, uint8_t opcode, uint8_t curve, uint8_t slot,
                          const Octets& in0) {
  pri::Descriptor fields = job(opcode, curve, slot);
  bench.host.write(kIn0Addr, in0);
  fields.in0_addr = kIn0Addr;
  fields.in0_len = uint32_t(in0.size());
  return fields;
}

// =============================================================================
// Sizes and parameters
// =============================================================================

void test_parameters() {
  for (uint8_t curve : {pri::CURVE_P256, pri::CURVE_P384, pri::CURVE_P521, pri::CURVE_X25519}) {
    const pri::CurveParams& params = pri::curve_params(curve);
    pri::CurveSize size = pri::curve_size(curve);
    auto bits = [](const Octets& value) {
      BIGNUM* bn = BN_bin2bn(value.data(), int(value.size()), nullptr);
      unsigned count = unsigned(BN_num_bits(bn));
      BN_free(bn);
      return count;
    };
    expect(bits(params.p) == size.p_bits, std::string(pri::curve_name(curve)) + " bitlen(p)");
    expect(size.words == (size.p_bits + 63) / 64, std::string(pri::curve_name(curve)) + " sn");
    expect(size.field_bytes == (size.p_bits + 7) / 8, std::string(pri::curve_name(curve)) + " L");
    expect(size.half_bytes == (size.field_bytes + 15) / 16 * 16,
           std::string(pri::curve_name(curve)) + " F");
    if (curve == pri::CURVE_X25519) continue;
    expect(bits(params.n) == size.n_bits, std::string(pri::curve_name(curve)) + " bitlen(n)");
    expect(pri::ec_on_curve(curve, params.gx, params.gy),
           std::string(pri::curve_name(curve)) + " G on the curve");
  }
}

// =============================================================================
// ECDSA_SIGN
// =============================================================================

void test_sign() {
  unsigned checked = 0;
  for (uint8_t curve : kNistCurves) {
    const pri::CurveParams& params = pri::curve_params(curve);
    pri::CurveSize size = pri::curve_size(curve);
    for (unsigned trial = 0; trial < 24; ++trial) {
      Bench bench;
      Octets d = random_below(params.n);
      bench.load(1, curve, d);
      static const unsigned lengths[] = {0, 1, 20, 32, 48, 64, 33, 49};
      Octets digest = random_bytes(lengths[trial % 8]);
      std::vector<uint64_t> words;
      for (unsigned i = 0; i < size.words + 2; ++i) words.push_back(g_random());
      bench.model.set_random_words(words);
      pri::Expected expected = bench.run(sign_job(bench, curve, 1, digest));
      std::string label = std::string(pri::curve_name(curve)) + " sign " + std::to_string(trial);
      expect(expected.status == pri::ST_OK, label + ": " + code(expected.status));
      if (expected.status != pri::ST_OK) continue;
      expect(expected.result.size() == 2 * size.half_bytes, label + ": result length");

      pri::Signature model_sig{Octets(expected.result.begin(), expected.result.begin() + size.half_bytes),
                               Octets(expected.result.begin() + size.half_bytes, expected.result.end())};
      model_sig.r = pri::strip_octets(model_sig.r);
      model_sig.s = pri::strip_octets(model_sig.s);
      pri::AffinePoint q = pri::openssl_public_key(curve, d);
      expect(pri::openssl_ecdsa_verify(curve, q, digest, model_sig) == 1,
             label + ": ECDSA_do_verify refuses the model signature");

      Octets k = pri::ecdsa_nonce(curve, words);
      pri::Signature openssl_sig;
      bool signed_ok = pri::openssl_ecdsa_sign_nonce(curve, d, digest, k, &openssl_sig);
      expect(signed_ok && openssl_sig.r == model_sig.r && openssl_sig.s == model_sig.s,
             label + ": ECDSA_do_sign_ex with the same nonce gives " + hex(openssl_sig.r) + " " +
                 hex(openssl_sig.s) + ", model " + hex(model_sig.r) + " " + hex(model_sig.s));
      ++checked;
    }
  }
  std::printf("  ECDSA_SIGN: %u model signatures verified and re-signed by OpenSSL\n", checked);
}

// Nonces from chosen random words: v = n gives k = 0, v = n + 1 gives k = 1,
// all-ones words reduce, and a digest of -r d gives s = 0
void test_sign_retry() {
  for (uint8_t curve : kNistCurves) {
    const pri::CurveParams& params = pri::curve_params(curve);
    pri::CurveSize size = pri::curve_size(curve);
    std::string name = pri::curve_name(curve);
    Bench bench;
    Octets d = random_below(params.n);
    bench.load(2, curve, d);
    Octets digest = random_bytes(size.field_bytes > 64 ? 64 : size.field_bytes);

    bench.model.set_random_words(words_for(curve, params.n, 7));
    pri::Expected zero = bench.run(sign_job(bench, curve, 2, digest));
    expect(zero.status == pri::ST_SIGN_RETRY, name + " v = n: " + code(zero.status));
    expect(!zero.fault && !zero.result_written, name + " retry is no fault and writes nothing");

    bench.model.set_random_words(words_for(curve, plus(params.n, 1), 7));
    pri::Expected one = bench.run(sign_job(bench, curve, 2, digest));
    expect(one.status == pri::ST_OK, name + " v = n + 1: " + code(one.status));
    Octets r(one.result.begin(), one.result.begin() + size.half_bytes);
    Octets gx_mod_n = mod_op(params.gx, {0}, params.n, '+');
    expect(pri::strip_octets(r) == gx_mod_n, name + " k = 1 gives r = Gx mod n");

    std::vector<uint64_t> ones(size.words + 2, ~0ull);
    bench.model.set_random_words(ones);
    pri::Expected carry = bench.run(sign_job(bench, curve, 2, digest));
    Octets k = pri::ecdsa_nonce(curve, ones);
    pri::Signature sig;
    bool opened = pri::openssl_ecdsa_sign_nonce(curve, d, digest, k, &sig);
    expect(carry.status == pri::ST_OK && opened &&
               pri::pair_octets(curve, sig.r, sig.s) == carry.result,
           name + " all-ones words");

    // s = 0: e = -r d mod n for the nonce of these words
    std::vector<uint64_t> words;
    for (unsigned i = 0; i < size.words + 2; ++i) words.push_back(g_random());
    Octets nonce = pri::ecdsa_nonce(curve, words);
    Octets r_value = mod_op(pri::ec_base_multiply(curve, nonce).x, {0}, params.n, '+');
    Octets e = mod_op({0}, mod_op(r_value, d, params.n, '*'), params.n, '-');
    Octets retry_digest;
    if (curve != pri::CURVE_P521) {
      retry_digest = pri::pad_octets(e, size.field_bytes);
    } else {
      // A 64-octet digest cannot reach every e below a 521-bit n, so the key
      // is chosen instead: d = -e r^-1 for a fixed digest.
      Octets fixed = random_bytes(64);
      Octets r_inverse = mod_op({1}, {0}, params.n, '+');
      BN_CTX* ctx = BN_CTX_new();
      BIGNUM* rb = BN_bin2bn(r_value.data(), int(r_value.size()), nullptr);
      BIGNUM* nb = BN_bin2bn(params.n.data(), int(params.n.size()), nullptr);
      BIGNUM* inv = BN_mod_inverse(nullptr, rb, nb, ctx);
      r_inverse.assign(size_t(BN_num_bytes(inv)), 0);
      BN_bn2bin(inv, r_inverse.data());
      BN_free(rb);
      BN_free(nb);
      BN_free(inv);
      BN_CTX_free(ctx);
      Octets minus_e = mod_op({0}, fixed, params.n, '-');
      Octets chosen_d = mod_op(minus_e, r_inverse, params.n, '*');
      bench.load(2, curve, chosen_d);
      d = chosen_d;
      retry_digest = fixed;
    }
    bench.model.set_random_words(words);
    pri::Expected s_zero = bench.run(sign_job(bench, curve, 2, retry_digest));
    expect(s_zero.status == pri::ST_SIGN_RETRY, name + " s = 0: " + code(s_zero.status));
    pri::Signature refused;
    expect(!pri::openssl_ecdsa_sign_nonce(curve, d, retry_digest, nonce, &refused),
           name + " OpenSSL also refuses the nonce that gives s = 0");
  }
}

// =============================================================================
// ECDSA_VERIFY
// =============================================================================

void test_verify() {
  unsigned good = 0;
  unsigned wrong = 0;
  for (uint8_t curve : kNistCurves) {
    const pri::CurveParams& params = pri::curve_params(curve);
    pri::CurveSize size = pri::curve_size(curve);
    for (unsigned trial = 0; trial < 16; ++trial) {
      Bench bench;
      Octets d = random_below(params.n);
      pri::AffinePoint q = pri::openssl_public_key(curve, d);
      static const unsigned lengths[] = {32, 48, 64, 0, 20, 65 - 1};
      Octets digest = random_bytes(lengths[trial % 6]);
      pri::Signature sig = pri::openssl_ecdsa_sign(curve, d, digest);
      Octets q_pair = pri::pair_octets(curve, q.x, q.y);
      std::string label = std::string(pri::curve_name(curve)) + " verify " + std::to_string(trial);

      pri::Expected ok =
          bench.run(verify_job(bench, curve, q_pair, digest, pri::pair_octets(curve, sig.r, sig.s)));
      expect(ok.status == pri::ST_OK, label + ": OpenSSL signature " + code(ok.status));
      expect(!ok.result_written, label + ": no result");
      ++good;

      // One tampering per trial: r, s, the digest or Q
      pri::Signature bad = sig;
      Octets bad_digest = digest;
      Octets bad_q = q_pair;
      switch (trial % 4) {
        case 0: bad.r = mod_op(sig.r, {1}, params.n, '+'); break;
        case 1: bad.s = mod_op(sig.s, {1}, params.n, '+'); break;
        case 2:
          if (bad_digest.empty()) bad_digest = {0};
          bad_digest[g_random() % std::min<size_t>(bad_digest.size(), size.field_bytes)] ^= 0x10;
          break;
        default: {
          pri::AffinePoint other = pri::openssl_public_key(curve, random_below(params.n));
          bad_q = pri::pair_octets(curve, other.x, other.y);
        }
      }
      pri::Expected rejected = bench.run(
          verify_job(bench, curve, bad_q, bad_digest, pri::pair_octets(curve, bad.r, bad.s)));
      expect(rejected.status == pri::ST_SIG_INVALID, label + ": tampered " + code(rejected.status));
      expect(!rejected.fault, label + ": SIG_INVALID is no fault");
      pri::AffinePoint bad_point{
          Octets(bad_q.begin(), bad_q.begin() + size.half_bytes),
          Octets(bad_q.begin() + size.half_bytes, bad_q.end())};
      bad_point.x = pri::strip_octets(bad_point.x);
      bad_point.y = pri::strip_octets(bad_point.y);
      expect(pri::openssl_ecdsa_verify(curve, bad_point, bad_digest, bad) == 0,
             label + ": ECDSA_do_verify accepts the tampered signature");
      ++wrong;
    }

    // Q = G and e = r make u1 = u2, so the double scalar loop meets equal points
    {
      Bench bench;
      Octets k = random_below(params.n);
      Octets r = mod_op(pri::ec_base_multiply(curve, k).x, {0}, params.n, '+');
      Octets digest = curve == pri::CURVE_P521 ? pri::strip_octets(r)
                                                : pri::pad_octets(r, size.field_bytes);
      pri::Signature sig;
      bool made = digest.size() <= 64 &&
                  pri::openssl_ecdsa_sign_nonce(curve, {1}, digest, k, &sig);
      if (made) {
        pri::Expected ok = bench.run(verify_job(bench, curve,
                                                pri::pair_octets(curve, params.gx, params.gy),
                                                digest, pri::pair_octets(curve, sig.r, sig.s)));
        expect(ok.status == pri::ST_OK, std::string(pri::curve_name(curve)) +
                                            " Q = G, e = r: " + code(ok.status));
      }
    }

    // Truncation: bytes past L change nothing
    if (size.field_bytes < 64) {
      Bench bench;
      Octets d = random_below(params.n);
      pri::AffinePoint q = pri::openssl_public_key(curve, d);
      Octets digest = random_bytes(64);
      pri::Signature sig = pri::openssl_ecdsa_sign(curve, d, digest);
      Octets changed = digest;
      changed[63] ^= 0xff;
      pri::Expected ok = bench.run(verify_job(bench, curve, pri::pair_octets(curve, q.x, q.y),
                                              changed, pri::pair_octets(curve, sig.r, sig.s)));
      expect(ok.status == pri::ST_OK, std::string(pri::curve_name(curve)) +
                                          " digest bytes past L are not read: " + code(ok.status));
    }
  }
  std::printf("  ECDSA_VERIFY: %u OpenSSL signatures accepted, %u tampered ones refused\n", good,
              wrong);
}

// =============================================================================
// ECDH
// =============================================================================

void test_ecdh() {
  unsigned checked = 0;
  for (uint8_t curve : kNistCurves) {
    const pri::CurveParams& params = pri::curve_params(curve);
    for (unsigned trial = 0; trial < 16; ++trial) {
      Bench bench;
      Octets d = random_below(params.n);
      bench.load(3, curve, d);
      pri::AffinePoint q = pri::openssl_public_key(curve, random_below(params.n));
      pri::Expected expected =
          bench.run(point_job(bench, pri::OP_ECDH, curve, 3, pri::pair_octets(curve, q.x, q.y)));
      Octets want = pri::openssl_ecdh(curve, d, q);
      expect(expected.status == pri::ST_OK && expected.result == want,
             std::string(pri::curve_name(curve)) + " ECDH " + std::to_string(trial) + ": " +
                 code(expected.status) + " " + hex(expected.result) + ", OpenSSL " + hex(want));
      ++checked;
    }
  }

  // P-256 peer point with x = 0
  Bench bench;
  Octets b_root = pri::ec_lift_x(pri::CURVE_P256, {});
  expect(!b_root.empty(), "P-256 has a point with x = 0");
  Octets d = random_below(pri::curve_params(pri::CURVE_P256).n);
  bench.load(3, pri::CURVE_P256, d);
  pri::AffinePoint zero_x{{}, b_root, false};
  pri::Expected expected = bench.run(
      point_job(bench, pri::OP_ECDH, pri::CURVE_P256, 3, pri::pair_octets(pri::CURVE_P256, {}, b_root)));
  Octets want = pri::openssl_ecdh(pri::CURVE_P256, d, zero_x);
  expect(expected.status == pri::ST_OK && expected.result == want && !want.empty(),
         "ECDH with Q = (0, sqrt(b)): " + code(expected.status) + " " + hex(expected.result) +
             ", OpenSSL " + hex(want));
  std::printf("  ECDH: %u shared secrets equal ECDH_compute_key, and (0, sqrt(b))\n", checked + 1);
}

// =============================================================================
// X25519
// =============================================================================

// u of a point of order 8, as l * P for a random point P of the curve
Octets order_eight_u() {
  // l = 2^252 + 27742317777372353535851937790883648493
  BIGNUM* l = nullptr;
  BN_dec2bn(&l, "7237005577332262213973186563042994240857116359379907606001950938285454250989");
  Octets l_octets(size_t(BN_num_bytes(l)));
  BN_bn2bin(l, l_octets.data());
  BN_free(l);
  const Octets& p = pri::curve_params(pri::CURVE_X25519).p;
  for (;;) {
    Octets u = random_below(p);
    // u^3 + A u^2 + u must be a square for P on the curve, not on the twist
    Octets u2 = mod_op(u, u, p, '*');
    Octets rhs = mod_op(mod_op(u2, u, p, '*'), mod_op(Octets{0x07, 0x6d, 0x06}, u2, p, '*'), p, '+');
    rhs = mod_op(rhs, u, p, '+');
    BN_CTX* ctx = BN_CTX_new();
    BIGNUM* a = BN_bin2bn(rhs.data(), int(rhs.size()), nullptr);
    BIGNUM* m = BN_bin2bn(p.data(), int(p.size()), nullptr);
    int symbol = BN_kronecker(a, m, ctx);
    BN_free(a);
    BN_free(m);
    BN_CTX_free(ctx);
    if (symbol != 1) continue;
    Octets torsion = pri::x25519_ladder(l_octets, u, 253);
    // Order 8 exactly when 2T still has order 4, whose u is nonzero
    Octets doubled = pri::x25519_ladder({2}, torsion, 2);
    if (!doubled.empty()) return torsion;
  }
}

void test_x25519() {
  unsigned checked = 0;
  const Octets& p = pri::curve_params(pri::CURVE_X25519).p;
  for (unsigned trial = 0; trial < 40; ++trial) {
    Bench bench;
    Octets k = random_bytes(32);
    bench.load(4, pri::CURVE_X25519, k);
    Octets u = random_bytes(trial % 5 == 4 ? 1 + g_random() % 32 : 32);
    if (trial % 3 == 0 && u.size() == 32) u[0] |= 0x80;
    pri::Expected expected =
        bench.run(point_job(bench, pri::OP_X25519, pri::CURVE_X25519, 4, u));
    Octets want = pri::openssl_x25519(k, u);
    expect(expected.status == pri::ST_OK && expected.result == want,
           "X25519 " + std::to_string(trial) + ": " + code(expected.status) + " " +
               hex(expected.result) + ", OpenSSL " + hex(want));
    ++checked;
  }

  // The base point gives the public key, as OpenSSL derives it
  {
    Bench bench;
    Octets k = random_bytes(32);
    bench.load(4, pri::CURVE_X25519, k);
    pri::Expected expected = bench.run(point_job(bench, pri::OP_X25519, pri::CURVE_X25519, 4, {9}));
    Octets want = pri::openssl_x25519(k, {9});
    expect(expected.status == pri::ST_OK && expected.result == want, "X25519 of u = 9");
  }

  // Points of small order and their non-canonical forms give zero
  Octets eight = order_eight_u();
  std::vector<std::pair<std::string, Octets>> small = {
      {"u = 0", {}},
      {"u = 1", {1}},
      {"u = p - 1", plus(p, -1)},
      {"u = p", p},
      {"u = p + 1", plus(p, 1)},
      {"order 8", eight},
      {"order 8 with bit 255", [&] {
         Octets v = pri::pad_octets(eight, 32);
         v[0] |= 0x80;
         return v;
       }()},
      {"u = 0 with bit 255", [] {
         Octets v(32, 0);
         v[0] = 0x80;
         return v;
       }()},
  };
  for (const auto& [label, u] : small) {
    Bench bench;
    Octets k = random_bytes(32);
    bench.load(4, pri::CURVE_X25519, k);
    pri::Expected expected = bench.run(point_job(bench, pri::OP_X25519, pri::CURVE_X25519, 4, u));
    bool model_zero = expected.status == pri::ST_X25519_ZERO && !expected.result_written;
    bool openssl_zero = pri::openssl_x25519(k, u).empty();
    if (label == "u = p - 1") {
      // Order 2 on the curve: k is a multiple of 8, so the output is zero too
      expect(model_zero && openssl_zero, "X25519 " + label + ": " + code(expected.status));
    } else {
      expect(model_zero && openssl_zero, "X25519 " + label + ": " + code(expected.status) +
                                             (openssl_zero ? "" : ", OpenSSL gives nonzero"));
    }
  }
  std::printf("  X25519: %u results equal EVP X25519, %zu small-order inputs give zero\n", checked,
              small.size());
}

// =============================================================================
// Checks in order
// =============================================================================

struct OrderCase {
  std::string name;
  uint8_t status;
  std::function<void(Bench&, pri::Descriptor&)> change;
};

void test_checks() {
  const uint8_t curve = pri::CURVE_P256;
  const pri::CurveParams& params = pri::curve_params(curve);
  Octets d = random_below(params.n);
  pri::AffinePoint q = pri::openssl_public_key(curve, d);
  Octets q_pair = pri::pair_octets(curve, q.x, q.y);
  Octets digest = random_bytes(32);
  pri::Signature sig = pri::openssl_ecdsa_sign(curve, d, digest);
  Octets sig_pair = pri::pair_octets(curve, sig.r, sig.s);

  auto base = [&](Bench& bench, uint8_t opcode) {
    bench.load(1, curve, d);
    bench.load(2, pri::CURVE_P384, random_below(pri::curve_params(pri::CURVE_P384).n));
    bench.load(3, pri::CURVE_X25519, random_bytes(32));
    bench.model.write_reg(0x040 + 4 * 1, 0x01);
    bench.model.set_random_words(std::vector<uint64_t>(11, 0x0123456789abcdefull));
    switch (opcode) {
      case pri::OP_ECDSA_SIGN: return sign_job(bench, curve, 1, digest);
      case pri::OP_ECDSA_VERIFY: return verify_job(bench, curve, q_pair, digest, sig_pair);
      case pri::OP_ECDH: return point_job(bench, pri::OP_ECDH, curve, 1, q_pair);
      default: return point_job(bench, pri::OP_X25519, pri::CURVE_X25519, 3, random_bytes(32));
    }
  };

  const std::vector<std::pair<uint8_t, OrderCase>> cases = {
      {pri::OP_ECDSA_SIGN, {"reserved word 0", pri::ST_RESERVED_BITS,
                            [](Bench&, pri::Descriptor& f) { f.reserved0 = 4; }}},
      {pri::OP_ECDSA_SIGN, {"reserved word 7 before curve", pri::ST_RESERVED_BITS,
                            [](Bench&, pri::Descriptor& f) {
                              f.reserved7 = 1;
                              f.curve = 9;
                            }}},
      {pri::OP_ECDSA_VERIFY, {"slot on verify", pri::ST_RESERVED_BITS,
                              [](Bench&, pri::Descriptor& f) { f.slot = 1; }}},
      {pri::OP_ECDSA_VERIFY, {"result on verify", pri::ST_RESERVED_BITS,
                              [](Bench&, pri::Descriptor& f) { f.result_len = 64; }}},
      {pri::OP_ECDSA_SIGN, {"in1 on sign", pri::ST_RESERVED_BITS,
                            [](Bench&, pri::Descriptor& f) { f.in1_len = 32; }}},
      {pri::OP_ECDH, {"in2 on ECDH", pri::ST_RESERVED_BITS,
                      [](Bench&, pri::Descriptor& f) { f.in2_addr = 0x100; }}},
      {pri::OP_X25519, {"in1 on X25519", pri::ST_RESERVED_BITS,
                        [](Bench&, pri::Descriptor& f) { f.in1_addr = 0x100; }}},
      {pri::OP_ECDSA_SIGN, {"curve 3 on sign", pri::ST_BAD_CURVE,
                            [](Bench&, pri::Descriptor& f) { f.curve = 3; }}},
      {pri::OP_ECDH, {"curve 15 before size", pri::ST_BAD_CURVE,
                      [](Bench&, pri::Descriptor& f) {
                        f.curve = 15;
                        f.size_bits = 256;
                      }}},
      {pri::OP_X25519, {"curve 0 on X25519", pri::ST_BAD_CURVE,
                        [](Bench&, pri::Descriptor& f) { f.curve = 0; }}},
      {pri::OP_ECDSA_VERIFY, {"size 256 before alignment", pri::ST_SIZE_RANGE,
                              [](Bench&, pri::Descriptor& f) {
                                f.size_bits = 256;
                                f.in1_addr += 4;
                              }}},
      {pri::OP_ECDSA_VERIFY, {"in2 misaligned before length", pri::ST_MISALIGNED,
                              [](Bench&, pri::Descriptor& f) {
                                f.in2_addr += 8;
                                f.in0_len = 63;
                              }}},
      {pri::OP_ECDSA_SIGN, {"empty digest misaligned", pri::ST_MISALIGNED,
                            [](Bench&, pri::Descriptor& f) {
                              f.in0_len = 0;
                              f.in0_addr = 0x101;
                            }}},
      {pri::OP_ECDH, {"result misaligned", pri::ST_MISALIGNED,
                      [](Bench&, pri::Descriptor& f) { f.result_addr += 2; }}},
      {pri::OP_ECDSA_SIGN, {"digest of 65 before result length", pri::ST_OPERAND_LONG,
                            [](Bench&, pri::Descriptor& f) {
                              f.in0_len = 65;
                              f.result_len = 1;
                            }}},
      {pri::OP_ECDSA_VERIFY, {"Q of 2F - 1", pri::ST_OPERAND_LONG,
                              [](Bench&, pri::Descriptor& f) { f.in0_len = 63; }}},
      {pri::OP_ECDSA_VERIFY, {"signature of 2F + 16", pri::ST_OPERAND_LONG,
                              [](Bench&, pri::Descriptor& f) { f.in2_len = 80; }}},
      {pri::OP_ECDH, {"empty Q", pri::ST_OPERAND_LONG,
                      [](Bench&, pri::Descriptor& f) { f.in0_len = 0; }}},
      {pri::OP_X25519, {"u of 33", pri::ST_OPERAND_LONG,
                        [](Bench&, pri::Descriptor& f) { f.in0_len = 33; }}},
      {pri::OP_ECDSA_SIGN, {"result 2F - 1 before slot", pri::ST_RESULT_LENGTH,
                            [](Bench&, pri::Descriptor& f) {
                              f.result_len = 63;
                              f.slot = 9;
                            }}},
      {pri::OP_ECDH, {"result L - 1", pri::ST_RESULT_LENGTH,
                      [](Bench&, pri::Descriptor& f) { f.result_len = 31; }}},
      {pri::OP_X25519, {"result 31", pri::ST_RESULT_LENGTH,
                        [](Bench&, pri::Descriptor& f) { f.result_len = 31; }}},
      {pri::OP_ECDSA_SIGN, {"empty slot", pri::ST_SLOT_EMPTY,
                            [](Bench&, pri::Descriptor& f) { f.slot = 9; }}},
      {pri::OP_ECDH, {"ungranted before type", pri::ST_SLOT_UNGRANTED,
                      [](Bench& b, pri::Descriptor& f) {
                        b.model.write_reg(0x040 + 4 * 3, 0x02);
                        f.slot = 3;
                      }}},
      {pri::OP_ECDSA_SIGN, {"X25519 slot on sign", pri::ST_SLOT_TYPE,
                            [](Bench&, pri::Descriptor& f) { f.slot = 3; }}},
      {pri::OP_ECDSA_SIGN, {"P-384 slot on P-256", pri::ST_SLOT_TYPE,
                            [](Bench&, pri::Descriptor& f) { f.slot = 2; }}},
      {pri::OP_X25519, {"ECC slot on X25519", pri::ST_SLOT_TYPE,
                        [](Bench&, pri::Descriptor& f) { f.slot = 1; }}},
      {pri::OP_ECDSA_VERIFY, {"in1 read error before in2 range", pri::ST_AXI_READ,
                              [](Bench& b, pri::Descriptor& f) {
                                b.host.add_read_error(f.in1_addr + 16, 1);
                                b.host.write(kIn2Addr, Octets(64, 0));
                              }}},
      {pri::OP_ECDSA_SIGN, {"digest error past L not read", pri::ST_OK,
                            [](Bench& b, pri::Descriptor& f) {
                              f.in0_len = 64;
                              b.host.add_read_error(f.in0_addr + 48, 1);
                            }}},
      {pri::OP_ECDSA_SIGN, {"entropy flag", pri::ST_ENTROPY,
                            [](Bench& b, pri::Descriptor&) { b.model.set_entropy_fail(true); }}},
      {pri::OP_ECDSA_VERIFY, {"no random words for verify", pri::ST_OK,
                              [](Bench& b, pri::Descriptor&) { b.model.set_entropy_fail(true); }}},
      {pri::OP_ECDSA_SIGN, {"d zero", pri::ST_SCALAR_RANGE,
                            [&](Bench& b, pri::Descriptor&) { b.load(1, curve, {}); }}},
      {pri::OP_ECDH, {"d = n before Q range", pri::ST_SCALAR_RANGE,
                      [&](Bench& b, pri::Descriptor& f) {
                        b.load(1, curve, params.n);
                        b.host.write(kIn0Addr, pri::pair_octets(curve, params.p, {}));
                        (void)f;
                      }}},
      {pri::OP_ECDSA_VERIFY, {"r zero before Q range", pri::ST_SIG_RANGE,
                              [&](Bench& b, pri::Descriptor&) {
                                b.host.write(kIn2Addr, pri::pair_octets(curve, {}, sig.s));
                                b.host.write(kIn0Addr, pri::pair_octets(curve, params.p, q.y));
                              }}},
      {pri::OP_ECDSA_VERIFY, {"s = n", pri::ST_SIG_RANGE,
                              [&](Bench& b, pri::Descriptor&) {
                                b.host.write(kIn2Addr, pri::pair_octets(curve, sig.r, params.n));
                              }}},
      {pri::OP_ECDSA_VERIFY, {"y = p before infinity", pri::ST_OPERAND_RANGE,
                              [&](Bench& b, pri::Descriptor&) {
                                b.host.write(kIn0Addr, pri::pair_octets(curve, {}, params.p));
                              }}},
      {pri::OP_ECDH, {"(0, 0)", pri::ST_POINT_INFINITY,
                      [&](Bench& b, pri::Descriptor&) {
                        b.host.write(kIn0Addr, Octets(64, 0));
                      }}},
      {pri::OP_ECDSA_VERIFY, {"(0, 0) on verify", pri::ST_POINT_INFINITY,
                              [&](Bench& b, pri::Descriptor&) {
                                b.host.write(kIn0Addr, Octets(64, 0));
                              }}},
      {pri::OP_ECDH, {"y + 1 off the curve", pri::ST_POINT_OFF_CURVE,
                      [&](Bench& b, pri::Descriptor&) {
                        b.host.write(kIn0Addr, pri::pair_octets(curve, q.x, plus(q.y, 1)));
                      }}},
      {pri::OP_ECDSA_VERIFY, {"(0, 1) off the curve", pri::ST_POINT_OFF_CURVE,
                              [&](Bench& b, pri::Descriptor&) {
                                b.host.write(kIn0Addr, pri::pair_octets(curve, {}, {1}));
                              }}},
      {pri::OP_ECDH, {"result write error", pri::ST_AXI_WRITE,
                      [&](Bench& b, pri::Descriptor& f) { b.host.add_write_error(f.result_addr + 16, 1); }}},
      {pri::OP_X25519, {"u with bit 255 only", pri::ST_X25519_ZERO,
                        [&](Bench& b, pri::Descriptor& f) {
                          Octets u(32, 0);
                          u[0] = 0x80;
                          b.host.write(kIn0Addr, u);
                          (void)f;
                        }}},
  };

  for (const auto& [opcode, entry] : cases) {
    Bench bench;
    pri::Descriptor fields = base(bench, opcode);
    entry.change(bench, fields);
    pri::Expected expected = bench.run(fields);
    expect(expected.status == entry.status, "check order, " + entry.name + ": " +
                                                code(expected.status) + ", expected " +
                                                code(entry.status) + " (" + expected.note + ")");
    if (expected.status != pri::ST_OK) {
      bool fault = expected.status >= 0x40;
      expect(expected.fault == fault && !expected.result_written,
             "check order, " + entry.name + ": fault flag or result");
    }
  }
  std::printf("  checks: %zu cases in check order\n", cases.size());

  // Pair fields of P-521 wider than 521 bits fail the load
  Bench bench;
  pri::AffinePoint q521 = pri::openssl_public_key(pri::CURVE_P521,
                                                  random_below(pri::curve_params(pri::CURVE_P521).n));
  Octets wide = pri::pair_octets(pri::CURVE_P521, q521.x, q521.y);
  wide[13] = 0x01;
  bench.load(5, pri::CURVE_P521, random_below(pri::curve_params(pri::CURVE_P521).n));
  pri::Expected expected = bench.run(point_job(bench, pri::OP_ECDH, pri::CURVE_P521, 5, wide));
  expect(expected.status == pri::ST_OPERAND_LONG, "P-521 x of 529 bits: " + code(expected.status));
  wide = pri::pair_octets(pri::CURVE_P521, q521.x, q521.y);
  wide[80 + 14] |= 0x02;
  expected = bench.run(point_job(bench, pri::OP_ECDH, pri::CURVE_P521, 5, wide));
  expect(expected.status == pri::ST_OPERAND_LONG, "P-521 y of 522 bits: " + code(expected.status));
}

// =============================================================================
// Curve corpus
// =============================================================================

void test_corpus() {
  pri::CurveCorpusConfig config;
  pri::Model model;
  for (const pri::CorpusSlot& slot : pri::curve_corpus_slots(config)) {
    expect(model.key_load(slot.slot, slot.beats), "curve corpus key refused");
    model.write_reg(0x040 + 4 * slot.slot, slot.grant);
  }
  std::vector<pri::CorpusCase> corpus = pri::make_curve_corpus(config, model);
  expect(corpus.size() == config.count, "curve corpus size");
  std::map<uint8_t, unsigned> seen;
  unsigned aimed = 0;
  for (const pri::CorpusCase& entry : corpus) {
    ++seen[entry.status];
    if (entry.intended == pri::ST_OK) continue;
    ++aimed;
    expect(entry.status == entry.intended, "curve corpus " + entry.name + ": " +
                                               code(entry.status) + ", aimed at " +
                                               code(entry.intended));
  }
  for (uint8_t status : pri::curve_corpus_codes())
    expect(seen[status] > 0, "curve corpus never returns " + code(status));
  std::printf("  curve corpus: %zu cases, %u single-defect cases on their codes\n", corpus.size(),
              aimed);
}

// =============================================================================
// Blinded ladder scalar
// =============================================================================

void test_blinding() {
  std::mt19937_64 random(kSeed ^ 0x626c696e64ull);
  BN_CTX* ctx = BN_CTX_new();
  for (uint8_t curve : kNistCurves) {
    std::string name = pri::curve_name(curve);
    const Octets& n_octets = pri::curve_params(curve).n;
    unsigned t = pri::curve_size(curve).n_bits;
    BIGNUM* n = BN_bin2bn(n_octets.data(), int(n_octets.size()), nullptr);
    Octets c_octets = pri::blinding_constant(curve);
    BIGNUM* c = BN_bin2bn(c_octets.data(), int(c_octets.size()), nullptr);
    BIGNUM* bound = BN_new();
    BIGNUM* product = BN_new();
    BN_set_bit(bound, int(t) + 65);
    BN_mul(product, c, n, ctx);
    bool above = BN_cmp(product, bound) >= 0;
    BN_sub(product, product, n);
    expect(above && BN_cmp(product, bound) < 0, name + ": c is not ceil(2^(t + 65) / n)");

    auto value = [&](long offset, bool halve) {
      BIGNUM* v = BN_dup(n);
      if (offset >= 0) BN_add_word(v, static_cast<BN_ULONG>(offset));
      if (offset < 0) BN_sub_word(v, static_cast<BN_ULONG>(-offset));
      if (halve) BN_rshift1(v, v);
      Octets out(size_t(BN_num_bytes(v)));
      BN_bn2bin(v, out.data());
      BN_free(v);
      return out;
    };
    std::vector<Octets> scalars = {{1}, {2}, value(-1, false), value(-2, false), value(-1, true),
                                   value(1, true)};
    for (unsigned trial = 0; trial < 20; ++trial) {
      Octets a(n_octets.size());
      for (auto& byte : a) byte = uint8_t(random());
      a[0] &= uint8_t(n_octets[0] >> 1);
      scalars.push_back(pri::strip_octets(a));
    }

    // The folded rule never meets infinity, and the top bit sits at t + 65
    unsigned plain_end = 0;
    unsigned plain_low = 0;
    for (size_t i = 0; i < scalars.size(); ++i) {
      for (unsigned trial = 0; trial < 8; ++trial) {
        uint64_t word = random();
        if (trial < 4) word = (word & ~0xffull) | ((0ull - c_octets.back()) & 0xff);
        Octets folded = pri::ladder_scalar(curve, scalars[i], word, pri::BLIND_FOLDED);
        expect(pri::ladder_infinity_bit(curve, folded) < 0,
               name + ": folded ladder scalar meets infinity for case " + std::to_string(i));
        int plain = pri::ladder_infinity_bit(curve, pri::ladder_scalar(curve, scalars[i], word,
                                                                        pri::BLIND_PLAIN));
        if (i == 2 && plain >= 0) ++plain_end;
        if (i == 0 && trial < 4 && plain >= 8) ++plain_low;
      }
    }
    // Under the plain rule n - 1 always ends with R1 = n Q, and 1 with
    // r + c divisible by 2^8 meets infinity in its low steps
    expect(plain_end == 8, name + ": the plain rule does not end n - 1 at infinity");
    expect(plain_low == 4, name + ": the plain rule does not meet infinity for 1");
    for (BIGNUM* bn : {n, c, bound, product}) BN_free(bn);
  }
  BN_CTX_free(ctx);
  std::printf("  blinding: folded and plain ladder scalars of the three curves\n");
}

}  // namespace

int main() {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  std::printf("test-model-curve seed 0x%016" PRIx64 "\n", kSeed);
  try {
    test_parameters();
    test_sign();
    test_sign_retry();
    test_verify();
    test_ecdh();
    test_x25519();
    test_checks();
    test_corpus();
    test_blinding();
  } catch (const std::exception& error) {
    std::printf("FAIL test-model-curve: exception %s\n", error.what());
    return 1;
  }
  std::printf("test-model-curve checks %u, failures %u\n", g_checks, g_failures);
  if (g_failures) {
    std::printf("FAIL test-model-curve: %s\n", g_first_failure.c_str());
    return 1;
  }
  std::printf("PASS test-model-curve\n");
  return 0;
}
