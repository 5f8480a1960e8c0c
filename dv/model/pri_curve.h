// =============================================================================
// pri_curve.h : reference model of the curve operations
// =============================================================================

#ifndef PRI_CURVE_H
#define PRI_CURVE_H

#include <cstdint>
#include <string>
#include <vector>

#include "pri_model.h"

namespace pri {

using Octets = std::vector<uint8_t>;

// =============================================================================
// Curves and sizes
// =============================================================================

enum CurveId : uint8_t {
  CURVE_P256   = 0,
  CURVE_P384   = 1,
  CURVE_P521   = 2,
  CURVE_X25519 = 3
};

struct CurveSize {
  unsigned p_bits;
  unsigned n_bits;
  unsigned words;        // sn
  unsigned field_bytes;  // L
  unsigned half_bytes;   // F
};

constexpr unsigned kDigestMaxBytes = 64;
constexpr unsigned kX25519Bytes    = 32;
constexpr unsigned kX25519A        = 486662;

bool is_curve_opcode(uint8_t opcode);
CurveSize curve_size(uint8_t curve);
const char* curve_name(uint8_t curve);

// Words taken from the entropy pool, 0 for ECDSA_VERIFY
unsigned curve_random_words(uint8_t opcode, uint8_t curve);
// Bytes of the result write, 0 for ECDSA_VERIFY
unsigned curve_result_bytes(uint8_t opcode, uint8_t curve);

// Domain parameters of SEC 2 and RFC 7748 as big-endian octets without
// leading zeros. Curve25519 has no n, a or b here.
struct CurveParams {
  Octets p;
  Octets n;
  Octets a;
  Octets b;
  Octets gx;
  Octets gy;
};
const CurveParams& curve_params(uint8_t curve);

// =============================================================================
// Arithmetic, big-endian octets in and out
// =============================================================================

struct AffinePoint {
  Octets x;
  Octets y;
  bool infinity = false;
};

// scalar * (x, y) on a NIST curve; (x, y) must be on the curve
AffinePoint ec_multiply(uint8_t curve, const Octets& scalar, const AffinePoint& point);
AffinePoint ec_base_multiply(uint8_t curve, const Octets& scalar);
bool ec_on_curve(uint8_t curve, const Octets& x, const Octets& y);
// y with y^2 = x^3 + a x + b, empty when x has no point
Octets ec_lift_x(uint8_t curve, const Octets& x);

// Montgomery ladder of RFC 7748 on integers, scalar bits [bits-1 .. 0],
// u already reduced. Returns the affine u of scalar * U, 0 for the identity.
Octets x25519_ladder(const Octets& scalar, const Octets& u, unsigned bits);
// Clamping and masking of the specification, then the ladder
Octets x25519_engine(const Octets& k, const Octets& u);

// e from a digest as ECDSA_SIGN and ECDSA_VERIFY read it
Octets ecdsa_digest_value(uint8_t curve, const Octets& digest);

struct Signature {
  Octets r;
  Octets s;
};

// Status ST_OK or ST_SIGN_RETRY, with r and s for ST_OK
uint8_t ecdsa_sign_model(uint8_t curve, const Octets& d, const Octets& digest, const Octets& k,
                         Signature* signature);
// Status ST_OK or ST_SIG_INVALID for a signature in range and a valid Q
uint8_t ecdsa_verify_model(uint8_t curve, const AffinePoint& q, const Octets& digest,
                           const Signature& signature);

// Nonce of ECDSA_SIGN from the random words, k = v mod n
Octets ecdsa_nonce(uint8_t curve, const std::vector<uint64_t>& words);

// =============================================================================
// Encodings
// =============================================================================

Octets pad_octets(const Octets& value, size_t length);
Octets strip_octets(const Octets& value);
Octets pair_octets(uint8_t curve, const Octets& first, const Octets& second);
// Slot data words of a scalar, least significant word first
std::vector<uint64_t> scalar_words(const Octets& value, unsigned words);
Octets words_octets(const std::vector<uint64_t>& words, unsigned offset, unsigned count);
// Key-load beats of an ECC or X25519 slot
std::vector<uint64_t> curve_key_beats(uint8_t curve, const Octets& scalar);

// =============================================================================
// Blinded ladder scalar
// =============================================================================

// Blinding rule of the ladder. The folded rule is the current one, the plain
// rule (no fold, r_a + c taken as it is) the one it replaced.
enum BlindingRule : uint8_t { BLIND_FOLDED, BLIND_PLAIN };

// c = ceil(2^(t + 65) / n)
Octets blinding_constant(uint8_t curve);
// a' of a scalar from 1 to n - 1 and the random word r_a
Octets ladder_scalar(uint8_t curve, const Octets& a, uint64_t r_word, BlindingRule rule);
// Highest bit j of a' after whose ladder step the pair (p_j Q, (p_j + 1) Q)
// holds the point at infinity, p_j being a' shifted right by j, or -1 when no
// step does. Throws when the top bit of a' is not at t + 65.
int ladder_infinity_bit(uint8_t curve, const Octets& scalar);

// =============================================================================
// Prediction
// =============================================================================

// Completion of a curve job. ECDSA_SIGN reads its nonce from the model's
// random words (word 0 first), and throws when they are missing.
Expected predict_curve(const Model& model, unsigned ring, uint16_t index, const Descriptor& fields,
                       const HostView& host);

}  // namespace pri

#endif  // PRI_CURVE_H
