// =============================================================================
// operands.cpp : operand generation and OpenSSL cross-checks
// =============================================================================

#include "operands.h"

#include <openssl/bn.h>
#include <openssl/core_names.h>
#include <openssl/evp.h>
#include <openssl/param_build.h>
#include <openssl/err.h>
#include <openssl/rsa.h>

#include <algorithm>
#include <memory>

namespace tb {

namespace {

struct BnFree {
  void operator()(BIGNUM* bn) const { BN_free(bn); }
};
using Bn = std::unique_ptr<BIGNUM, BnFree>;

Bn to_bn(const Bytes& bytes) {
  Bn bn(BN_bin2bn(bytes.data(), int(bytes.size()), nullptr));
  TB_CHECK(bn != nullptr, "BN_bin2bn failed");
  return bn;
}

Bytes from_bn(const BIGNUM* bn, size_t length = 0) {
  size_t natural = size_t(BN_num_bytes(bn));
  Bytes out(std::max(length, natural));
  BN_bn2binpad(bn, out.data(), int(out.size()));
  return out;
}

Bytes param_bytes(const EVP_PKEY* pkey, const char* name) {
  BIGNUM* raw = nullptr;
  TB_CHECK(EVP_PKEY_get_bn_param(pkey, name, &raw) == 1, "OpenSSL key has no %s", name);
  Bn value(raw);
  return from_bn(value.get());
}

}  // namespace

// =============================================================================
// Values
// =============================================================================

Bytes random_bits(Rng& rng, unsigned bits, bool top_set, bool odd) {
  if (bits == 0) return {};
  Bytes out = rng.bytes((bits + 7) / 8);
  unsigned spare = 8 * unsigned(out.size()) - bits;
  out[0] &= uint8_t(0xff >> spare);
  if (top_set) out[0] |= uint8_t(0x80 >> spare);
  if (odd) out.back() |= 1;
  return out;
}

Bytes random_below(Rng& rng, const Bytes& limit) {
  Bn bound = to_bn(limit);
  Bytes out = rng.bytes(limit.size() + 8);
  Bn value = to_bn(out);
  Bn result(BN_new());
  BN_CTX* ctx = BN_CTX_new();
  BN_mod(result.get(), value.get(), bound.get(), ctx);
  BN_CTX_free(ctx);
  return from_bn(result.get(), limit.size());
}

Bytes all_ones(unsigned bits) {
  Bytes out((bits + 7) / 8, 0xff);
  unsigned spare = 8 * unsigned(out.size()) - bits;
  out[0] = uint8_t(0xff >> spare);
  return out;
}

Bytes minus_one(const Bytes& value) {
  Bn bn = to_bn(value);
  BN_sub_word(bn.get(), 1);
  return from_bn(bn.get(), value.size());
}

Bytes from_u64(uint64_t value) {
  Bytes out;
  while (value) {
    out.insert(out.begin(), uint8_t(value));
    value >>= 8;
  }
  return out;
}

Bytes with_leading_zeros(const Bytes& value, size_t zeros) {
  Bytes out(zeros, 0);
  out.insert(out.end(), value.begin(), value.end());
  return out;
}

Bytes random_prime(unsigned bits) {
  Bn prime(BN_new());
  TB_CHECK(BN_generate_prime_ex(prime.get(), int(bits), 0, nullptr, nullptr, nullptr) == 1,
           "BN_generate_prime_ex failed");
  return from_bn(prime.get());
}

unsigned bit_length(const Bytes& value) { return unsigned(BN_num_bits(to_bn(value).get())); }

// =============================================================================
// OpenSSL arithmetic
// =============================================================================

Bytes openssl_mod_exp(const Bytes& a, const Bytes& e, const Bytes& n, size_t out_len) {
  Bn base = to_bn(a);
  Bn exponent = to_bn(e);
  Bn modulus = to_bn(n);
  Bn result(BN_new());
  BN_CTX* ctx = BN_CTX_new();
  TB_CHECK(BN_mod_exp(result.get(), base.get(), exponent.get(), modulus.get(), ctx) == 1,
           "BN_mod_exp failed");
  BN_CTX_free(ctx);
  return from_bn(result.get(), out_len);
}

Bytes openssl_mod_mul(const Bytes& a, const Bytes& b, const Bytes& n) {
  Bn first = to_bn(a);
  Bn second = to_bn(b);
  Bn modulus = to_bn(n);
  Bn result(BN_new());
  BN_CTX* ctx = BN_CTX_new();
  TB_CHECK(BN_mod_mul(result.get(), first.get(), second.get(), modulus.get(), ctx) == 1,
           "BN_mod_mul failed");
  BN_CTX_free(ctx);
  return from_bn(result.get());
}

// m^e mod n through the RSA public-key code of OpenSSL, without padding
Bytes openssl_rsa_public(const Bytes& n, const Bytes& e, const Bytes& m) {
  Bn modulus = to_bn(n);
  Bn exponent = to_bn(e);
  size_t size = size_t(BN_num_bytes(modulus.get()));

  OSSL_PARAM_BLD* build = OSSL_PARAM_BLD_new();
  OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_RSA_N, modulus.get());
  OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_RSA_E, exponent.get());
  OSSL_PARAM* params = OSSL_PARAM_BLD_to_param(build);
  EVP_PKEY_CTX* from = EVP_PKEY_CTX_new_from_name(nullptr, "RSA", nullptr);
  EVP_PKEY* pkey = nullptr;
  bool built = from && EVP_PKEY_fromdata_init(from) == 1 &&
               EVP_PKEY_fromdata(from, &pkey, EVP_PKEY_PUBLIC_KEY, params) == 1;
  EVP_PKEY_CTX_free(from);
  OSSL_PARAM_free(params);
  OSSL_PARAM_BLD_free(build);
  TB_CHECK(built, "OpenSSL refused the RSA public key");

  Bytes input = m;
  while (input.size() > size && input.front() == 0) input.erase(input.begin());
  input.insert(input.begin(), size - input.size(), 0);
  Bytes out(size);
  size_t out_len = size;
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new(pkey, nullptr);
  bool done = ctx && EVP_PKEY_encrypt_init(ctx) == 1 &&
              EVP_PKEY_CTX_set_rsa_padding(ctx, RSA_NO_PADDING) == 1 &&
              EVP_PKEY_encrypt(ctx, out.data(), &out_len, input.data(), input.size()) == 1;
  EVP_PKEY_CTX_free(ctx);
  EVP_PKEY_free(pkey);
  TB_CHECK(done && out_len == size, "OpenSSL RSA public operation failed");
  return out;
}

RsaKey openssl_rsa_key(unsigned bits, uint64_t e) {
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new_from_name(nullptr, "RSA", nullptr);
  Bn exponent(BN_new());
  BN_set_word(exponent.get(), e);
  EVP_PKEY* pkey = nullptr;
  bool made = ctx && EVP_PKEY_keygen_init(ctx) == 1 &&
              EVP_PKEY_CTX_set_rsa_keygen_bits(ctx, int(bits)) == 1 &&
              EVP_PKEY_CTX_set1_rsa_keygen_pubexp(ctx, exponent.get()) == 1 &&
              EVP_PKEY_keygen(ctx, &pkey) == 1;
  EVP_PKEY_CTX_free(ctx);
  TB_CHECK(made, "OpenSSL RSA key generation failed");
  RsaKey key;
  key.n = param_bytes(pkey, OSSL_PKEY_PARAM_RSA_N);
  key.e = param_bytes(pkey, OSSL_PKEY_PARAM_RSA_E);
  key.d = param_bytes(pkey, OSSL_PKEY_PARAM_RSA_D);
  key.p = param_bytes(pkey, OSSL_PKEY_PARAM_RSA_FACTOR1);
  key.q = param_bytes(pkey, OSSL_PKEY_PARAM_RSA_FACTOR2);
  key.dp = param_bytes(pkey, OSSL_PKEY_PARAM_RSA_EXPONENT1);
  key.dq = param_bytes(pkey, OSSL_PKEY_PARAM_RSA_EXPONENT2);
  key.qinv = param_bytes(pkey, OSSL_PKEY_PARAM_RSA_COEFFICIENT1);
  EVP_PKEY_free(pkey);
  return key;
}

Bytes openssl_rsa_private(const RsaKey& key, const Bytes& m) {
  return openssl_mod_exp(m, key.d, key.n, key.n.size());
}

// =============================================================================
// Seeded keys
// =============================================================================

Bytes seeded_prime(Rng& rng, unsigned bits) {
  BN_CTX* ctx = BN_CTX_new();
  for (;;) {
    Bytes start = random_bits(rng, bits, true, true);
    start[0] |= uint8_t(0x40 >> (8 * start.size() - bits)) | uint8_t(0x80 >> (8 * start.size() - bits));
    Bn candidate = to_bn(start);
    for (unsigned step = 0; step < 40 * bits; ++step) {
      if (unsigned(BN_num_bits(candidate.get())) != bits) break;
      if (BN_check_prime(candidate.get(), ctx, nullptr) == 1) {
        BN_CTX_free(ctx);
        return from_bn(candidate.get());
      }
      BN_add_word(candidate.get(), 2);
    }
  }
}

Bytes prime_below_power(unsigned bits) {
  BN_CTX* ctx = BN_CTX_new();
  Bn candidate(BN_new());
  BN_set_bit(candidate.get(), int(bits));
  BN_sub_word(candidate.get(), 1);
  while (BN_check_prime(candidate.get(), ctx, nullptr) != 1) BN_sub_word(candidate.get(), 2);
  BN_CTX_free(ctx);
  return from_bn(candidate.get());
}

bool complete_rsa_key(RsaKey& key, uint64_t e) {
  BN_CTX* ctx = BN_CTX_new();
  Bn p = to_bn(key.p);
  Bn q = to_bn(key.q);
  Bn n(BN_new()), p1(BN_dup(p.get())), q1(BN_dup(q.get())), phi(BN_new()), exponent(BN_new());
  BN_mul(n.get(), p.get(), q.get(), ctx);
  BN_sub_word(p1.get(), 1);
  BN_sub_word(q1.get(), 1);
  BN_mul(phi.get(), p1.get(), q1.get(), ctx);
  BN_set_word(exponent.get(), e);
  Bn d(BN_mod_inverse(nullptr, exponent.get(), phi.get(), ctx));
  Bn qinv(BN_mod_inverse(nullptr, q.get(), p.get(), ctx));
  ERR_clear_error();
  bool made = d && qinv;
  if (made) {
    Bn dp(BN_new()), dq(BN_new());
    BN_nnmod(dp.get(), d.get(), p1.get(), ctx);
    BN_nnmod(dq.get(), d.get(), q1.get(), ctx);
    key.n = from_bn(n.get());
    key.e = from_bn(exponent.get());
    key.d = from_bn(d.get());
    key.dp = from_bn(dp.get());
    key.dq = from_bn(dq.get());
    key.qinv = from_bn(qinv.get());
  }
  BN_CTX_free(ctx);
  return made;
}

RsaKey seeded_rsa_key(Rng& rng, unsigned bits, bool p_below_q) {
  for (;;) {
    RsaKey key;
    key.p = seeded_prime(rng, (bits + 1) / 2);
    key.q = seeded_prime(rng, bits / 2);
    Bn p = to_bn(key.p), q = to_bn(key.q);
    int order = BN_cmp(p.get(), q.get());
    if (order == 0 || (order < 0) != p_below_q) std::swap(key.p, key.q);
    if (key.p == key.q || !complete_rsa_key(key, 65537)) continue;
    if (bit_length(key.n) == bits) return key;
  }
}

Bytes openssl_rsa_decrypt(const RsaKey& key, const Bytes& m) {
  Bn n = to_bn(key.n), e = to_bn(key.e), d = to_bn(key.d), p = to_bn(key.p), q = to_bn(key.q);
  Bn dp = to_bn(key.dp), dq = to_bn(key.dq), qinv = to_bn(key.qinv);
  size_t size = size_t(BN_num_bytes(n.get()));
  OSSL_PARAM_BLD* build = OSSL_PARAM_BLD_new();
  OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_RSA_N, n.get());
  OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_RSA_E, e.get());
  OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_RSA_D, d.get());
  OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_RSA_FACTOR1, p.get());
  OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_RSA_FACTOR2, q.get());
  OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_RSA_EXPONENT1, dp.get());
  OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_RSA_EXPONENT2, dq.get());
  OSSL_PARAM_BLD_push_BN(build, OSSL_PKEY_PARAM_RSA_COEFFICIENT1, qinv.get());
  OSSL_PARAM* params = OSSL_PARAM_BLD_to_param(build);
  EVP_PKEY_CTX* from = EVP_PKEY_CTX_new_from_name(nullptr, "RSA", nullptr);
  EVP_PKEY* pkey = nullptr;
  bool built = from && EVP_PKEY_fromdata_init(from) == 1 &&
               EVP_PKEY_fromdata(from, &pkey, EVP_PKEY_KEYPAIR, params) == 1;
  EVP_PKEY_CTX_free(from);
  OSSL_PARAM_free(params);
  OSSL_PARAM_BLD_free(build);
  TB_CHECK(built, "OpenSSL refused the RSA private key");

  Bytes input = m;
  while (input.size() > size && input.front() == 0) input.erase(input.begin());
  input.insert(input.begin(), size - input.size(), 0);
  Bytes out(size);
  size_t out_len = size;
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new(pkey, nullptr);
  bool done = ctx && EVP_PKEY_decrypt_init(ctx) == 1 &&
              EVP_PKEY_CTX_set_rsa_padding(ctx, RSA_NO_PADDING) == 1 &&
              EVP_PKEY_decrypt(ctx, out.data(), &out_len, input.data(), input.size()) == 1;
  EVP_PKEY_CTX_free(ctx);
  EVP_PKEY_free(pkey);
  TB_CHECK(done && out_len == size, "OpenSSL RSA private operation failed");
  return out;
}

Bytes prime_below(const Bytes& limit) {
  BN_CTX* ctx = BN_CTX_new();
  Bn candidate = to_bn(limit);
  BN_sub_word(candidate.get(), BN_is_odd(candidate.get()) ? 2 : 1);
  while (BN_check_prime(candidate.get(), ctx, nullptr) != 1) BN_sub_word(candidate.get(), 2);
  BN_CTX_free(ctx);
  return from_bn(candidate.get());
}

RsaKey carry_rsa_key(Rng& rng, unsigned bits) {
  RsaKey key = seeded_rsa_key(rng, bits);
  Bn p1 = to_bn(key.p);
  BN_sub_word(p1.get(), 1);
  Bn floor(BN_dup(p1.get()));
  Bn slack(BN_dup(p1.get()));
  BN_rshift(slack.get(), slack.get(), 10);
  BN_sub(floor.get(), floor.get(), slack.get());
  for (;;) {
    uint64_t e = rng.next() | 1 | (1ULL << 63);
    if (!complete_rsa_key(key, e)) continue;
    if (BN_cmp(to_bn(key.dp).get(), floor.get()) >= 0) return key;
  }
}

}  // namespace tb
