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

}  // namespace tb

#endif  // OPERANDS_H
