// =============================================================================
// operands.cpp : operand generation and OpenSSL cross-checks
// =============================================================================

#include "operands.h"

#include <openssl/bn.h>
#include <openssl/core_names.h>
#include <openssl/evp.h>
#include <openssl/param_build.h>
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

}  // namespace tb
