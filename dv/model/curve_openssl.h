// =============================================================================
// curve_openssl.h : OpenSSL ECDSA, ECDH and X25519 cross-checks
// =============================================================================

#ifndef CURVE_OPENSSL_H
#define CURVE_OPENSSL_H

#include <cstdint>

#include "pri_curve.h"

namespace pri {

// Public key d G by the EC_KEY code
AffinePoint openssl_public_key(uint8_t curve, const Octets& d);

// ECDSA_do_sign with a nonce of OpenSSL's own
Signature openssl_ecdsa_sign(uint8_t curve, const Octets& d, const Octets& digest);

// ECDSA_do_sign_ex with a given nonce k. Returns false when OpenSSL refuses
// the nonce (r or s zero).
bool openssl_ecdsa_sign_nonce(uint8_t curve, const Octets& d, const Octets& digest, const Octets& k,
                              Signature* signature);

// Valid signature whose verification computes the given u1 and u2:
// R = u1 G + u2 Q, r = x(R) mod n, s = r / u2 and e = u1 s mod n, with the
// digest e in the octets of n. False when R is at infinity or r is zero. The
// digest must not be truncated, so n must have a whole number of octets.
bool openssl_ecdsa_for_scalars(uint8_t curve, const AffinePoint& q, const Octets& u1,
                               const Octets& u2, Octets* digest, Signature* signature);

// ECDSA_do_verify: 1 good, 0 wrong, -1 refused
int openssl_ecdsa_verify(uint8_t curve, const AffinePoint& q, const Octets& digest,
                         const Signature& signature);

// ECDH_compute_key, the x coordinate of d Q in L octets; empty when refused
Octets openssl_ecdh(uint8_t curve, const Octets& d, const AffinePoint& q);

// EVP X25519 derive on the big-endian strings of the engine. The strings are
// reversed for RFC 7748 in both directions. Empty when OpenSSL refuses, which
// it does for an all-zero output.
Octets openssl_x25519(const Octets& k, const Octets& u);

}  // namespace pri

#endif  // CURVE_OPENSSL_H
