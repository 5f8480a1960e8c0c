// =============================================================================
// operands.h : operand generation and OpenSSL cross-checks
// =============================================================================

#ifndef OPERANDS_H
#define OPERANDS_H

#include <cstdint>
#include <vector>

#include "tb_util.h"

namespace tb {

using Bytes = std::vector<uint8_t>;

// Big-endian values, no leading zero byte unless asked for
Bytes random_bits(Rng& rng, unsigned bits, bool top_set = true, bool odd = false);
Bytes random_below(Rng& rng, const Bytes& limit);
Bytes all_ones(unsigned bits);
Bytes minus_one(const Bytes& value);
Bytes from_u64(uint64_t value);
Bytes with_leading_zeros(const Bytes& value, size_t zeros);
Bytes random_prime(unsigned bits);
unsigned bit_length(const Bytes& value);

// Every random draw of OpenSSL from here on comes from the seed, so that
// OpenSSL's keys, primes and nonces repeat from run to run
void seed_openssl(uint64_t seed);

// Independent results from OpenSSL
Bytes openssl_rsa_public(const Bytes& n, const Bytes& e, const Bytes& m);
Bytes openssl_mod_exp(const Bytes& a, const Bytes& e, const Bytes& n, size_t out_len);
Bytes openssl_mod_mul(const Bytes& a, const Bytes& b, const Bytes& n);

// Genuine RSA key and a raw private operation with it
struct RsaKey {
  Bytes n;
  Bytes e;
  Bytes d;
  Bytes p;
  Bytes q;
  Bytes dp;
  Bytes dq;
  Bytes qinv;
};
RsaKey openssl_rsa_key(unsigned bits, uint64_t e = 65537);
Bytes openssl_rsa_private(const RsaKey& key, const Bytes& m);

// Keys and primes from the test's own seed, primality by OpenSSL
Bytes seeded_prime(Rng& rng, unsigned bits);
// Largest prime below 2^bits, so every word above the lowest is all ones
Bytes prime_below_power(unsigned bits);
// CRT components for given primes and e, empty when e is not invertible
bool complete_rsa_key(RsaKey& key, uint64_t e);
RsaKey seeded_rsa_key(Rng& rng, unsigned bits, bool p_below_q = false);
// Largest prime below `limit`
Bytes prime_below(const Bytes& limit);
// Key whose dp lies within (p - 1) / 1024 of p - 1, found by choosing e
RsaKey carry_rsa_key(Rng& rng, unsigned bits);

// m^d mod N by the RSA private-key code of OpenSSL, without padding
Bytes openssl_rsa_decrypt(const RsaKey& key, const Bytes& m);

}  // namespace tb

#endif  // OPERANDS_H
