// =============================================================================
// pri_curve.cpp : reference model of the curve operations
// =============================================================================

#include "pri_curve.h"
#include "openssl_ptr.h"

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <array>
#include <memory>
#include <stdexcept>

namespace pri {

namespace {

// =============================================================================
// BIGNUM helpers
// =============================================================================

void check(int ok, const char* what) {
  if (!ok) throw std::runtime_error(std::string("curve model: ") + what);
}

Bn new_bn() {
  Bn bn(BN_new());
  check(bn != nullptr, "BN_new");
  return bn;
}

Ctx new_ctx() {
  Ctx ctx(BN_CTX_new());
  check(ctx != nullptr, "BN_CTX_new");
  return ctx;
}

Bn bn_of(const Octets& value) {
  Bn bn = new_bn();
  if (!value.empty())
    check(BN_bin2bn(value.data(), int(value.size()), bn.get()) != nullptr, "BN_bin2bn");
  return bn;
}

Octets octets_of(const BIGNUM* value) {
  Octets out(size_t(BN_num_bytes(value)));
  if (!out.empty()) BN_bn2bin(value, out.data());
  return out;
}

// =============================================================================
// Groups
// =============================================================================

int curve_nid(uint8_t curve) {
  switch (curve) {
    case CURVE_P256: return NID_X9_62_prime256v1;
    case CURVE_P384: return NID_secp384r1;
    case CURVE_P521: return NID_secp521r1;
    default: throw std::runtime_error("curve model: no NIST group for this curve");
  }
}

const EC_GROUP* group_of(uint8_t curve) {
  static std::array<Group, 3> groups;
  Group& group = groups.at(curve);
  if (!group) {
    group.reset(EC_GROUP_new_by_curve_name(curve_nid(curve)));
    check(group != nullptr, "EC_GROUP_new_by_curve_name");
  }
  return group.get();
}

Point point_of(uint8_t curve, const AffinePoint& affine, BN_CTX* ctx) {
  const EC_GROUP* group = group_of(curve);
  Point point(EC_POINT_new(group));
  check(point != nullptr, "EC_POINT_new");
  if (affine.infinity) {
    check(EC_POINT_set_to_infinity(group, point.get()), "EC_POINT_set_to_infinity");
    return point;
  }
  Bn x = bn_of(affine.x);
  Bn y = bn_of(affine.y);
  check(EC_POINT_set_affine_coordinates(group, point.get(), x.get(), y.get(), ctx),
        "point not on the curve");
  return point;
}

AffinePoint affine_of(uint8_t curve, const EC_POINT* point, BN_CTX* ctx) {
  const EC_GROUP* group = group_of(curve);
  AffinePoint affine;
  if (EC_POINT_is_at_infinity(group, point)) {
    affine.infinity = true;
    return affine;
  }
  Bn x = new_bn();
  Bn y = new_bn();
  check(EC_POINT_get_affine_coordinates(group, point, x.get(), y.get(), ctx), "affine");
  affine.x = octets_of(x.get());
  affine.y = octets_of(y.get());
  return affine;
}

Bn curve25519_prime() {
  Bn p = new_bn();
  check(BN_set_bit(p.get(), 255), "2^255");
  check(BN_sub_word(p.get(), 19), "2^255 - 19");
  return p;
}

// =============================================================================
// Prediction helpers
// =============================================================================

struct OpShape {
  bool slot = false;
  uint8_t key_type = KEY_NONE;
  unsigned inputs = 0;  // bit i set when in<i> is read
  bool result = false;
};

OpShape op_shape(uint8_t opcode) {
  switch (opcode) {
    case OP_ECDSA_SIGN: return {true, KEY_ECC, 0x1, true};
    case OP_ECDSA_VERIFY: return {false, KEY_NONE, 0x7, false};
    case OP_ECDH: return {true, KEY_ECC, 0x1, true};
    default: return {true, KEY_X25519, 0x1, true};
  }
}

enum InputKind { IN_NONE, IN_DIGEST, IN_POINT, IN_SIGNATURE, IN_U };

InputKind input_kind(uint8_t opcode, unsigned input) {
  switch (opcode) {
    case OP_ECDSA_SIGN: return input == 0 ? IN_DIGEST : IN_NONE;
    case OP_ECDSA_VERIFY:
      return input == 0 ? IN_POINT : input == 1 ? IN_DIGEST : IN_SIGNATURE;
    case OP_ECDH: return input == 0 ? IN_POINT : IN_NONE;
    default: return input == 0 ? IN_U : IN_NONE;
  }
}

bool length_ok(InputKind kind, uint32_t length, const CurveSize& size) {
  switch (kind) {
    case IN_DIGEST: return length <= kDigestMaxBytes;
    case IN_POINT:
    case IN_SIGNATURE: return length == 2 * size.half_bytes;
    case IN_U: return length <= kX25519Bytes;
    default: return true;
  }
}

constexpr unsigned kBeat = 16;

bool any_read_error(const HostView& host, uint64_t addr, uint32_t length) {
  for (uint32_t offset = 0; offset < length; offset += kBeat)
    if (host.read_error(addr + offset)) return true;
  return false;
}

Octets read_octets(const HostView& host, uint64_t addr, uint32_t length) {
  Octets bytes(length);
  for (uint32_t i = 0; i < length; ++i) bytes[i] = host.read(addr + i);
  return bytes;
}

bool below(const Octets& value, const Octets& limit) {
  Bn a = bn_of(value);
  Bn b = bn_of(limit);
  return BN_cmp(a.get(), b.get()) < 0;
}

bool is_zero(const Octets& value) {
  for (uint8_t byte : value)
    if (byte) return false;
  return true;
}

unsigned bits_of(const Octets& value) {
  Bn bn = bn_of(value);
  return unsigned(BN_num_bits(bn.get()));
}

}  // namespace

// =============================================================================
// Curves and sizes
// =============================================================================

bool is_curve_opcode(uint8_t opcode) {
  return opcode == OP_ECDSA_SIGN || opcode == OP_ECDSA_VERIFY || opcode == OP_ECDH ||
         opcode == OP_X25519;
}

CurveSize curve_size(uint8_t curve) {
  switch (curve) {
    case CURVE_P256: return {256, 256, 4, 32, 32};
    case CURVE_P384: return {384, 384, 6, 48, 48};
    case CURVE_P521: return {521, 521, 9, 66, 80};
    case CURVE_X25519: return {255, 0, 4, 32, 32};
    default: throw std::runtime_error("curve model: unknown curve");
  }
}

const char* curve_name(uint8_t curve) {
  switch (curve) {
    case CURVE_P256: return "P-256";
    case CURVE_P384: return "P-384";
    case CURVE_P521: return "P-521";
    case CURVE_X25519: return "Curve25519";
    default: return "unknown";
  }
}

unsigned curve_random_words(uint8_t opcode, uint8_t curve) {
  switch (opcode) {
    case OP_ECDSA_SIGN: return curve_size(curve).words + 2;
    case OP_ECDH: return 1;
    case OP_X25519: return 4;
    default: return 0;
  }
}

unsigned curve_result_bytes(uint8_t opcode, uint8_t curve) {
  switch (opcode) {
    case OP_ECDSA_SIGN: return 2 * curve_size(curve).half_bytes;
    case OP_ECDH: return curve_size(curve).field_bytes;
    case OP_X25519: return kX25519Bytes;
    default: return 0;
  }
}

const CurveParams& curve_params(uint8_t curve) {
  static std::array<CurveParams, 4> params;
  static std::array<bool, 4> ready{};
  CurveParams& entry = params.at(curve);
  if (ready[curve]) return entry;

  if (curve == CURVE_X25519) {
    Bn p = curve25519_prime();
    entry.p = octets_of(p.get());
    entry.gx = {9};
  } else {
    const EC_GROUP* group = group_of(curve);
    Ctx ctx = new_ctx();
    Bn p = new_bn();
    Bn a = new_bn();
    Bn b = new_bn();
    check(EC_GROUP_get_curve(group, p.get(), a.get(), b.get(), ctx.get()), "EC_GROUP_get_curve");
    entry.p = octets_of(p.get());
    entry.a = octets_of(a.get());
    entry.b = octets_of(b.get());
    entry.n = octets_of(EC_GROUP_get0_order(group));
    AffinePoint g = affine_of(curve, EC_GROUP_get0_generator(group), ctx.get());
    entry.gx = g.x;
    entry.gy = g.y;
  }
  ready[curve] = true;
  return entry;
}

// =============================================================================
// Arithmetic
// =============================================================================

AffinePoint ec_multiply(uint8_t curve, const Octets& scalar, const AffinePoint& point) {
  Ctx ctx = new_ctx();
  const EC_GROUP* group = group_of(curve);
  Point base = point_of(curve, point, ctx.get());
  Point product(EC_POINT_new(group));
  Bn k = bn_of(scalar);
  check(product != nullptr, "EC_POINT_new");
  check(EC_POINT_mul(group, product.get(), nullptr, base.get(), k.get(), ctx.get()),
        "EC_POINT_mul");
  return affine_of(curve, product.get(), ctx.get());
}

AffinePoint ec_base_multiply(uint8_t curve, const Octets& scalar) {
  Ctx ctx = new_ctx();
  const EC_GROUP* group = group_of(curve);
  Point product(EC_POINT_new(group));
  Bn k = bn_of(scalar);
  check(product != nullptr, "EC_POINT_new");
  check(EC_POINT_mul(group, product.get(), k.get(), nullptr, nullptr, ctx.get()), "EC_POINT_mul");
  return affine_of(curve, product.get(), ctx.get());
}

bool ec_on_curve(uint8_t curve, const Octets& x_octets, const Octets& y_octets) {
  const CurveParams& params = curve_params(curve);
  Ctx ctx = new_ctx();
  Bn p = bn_of(params.p);
  Bn a = bn_of(params.a);
  Bn b = bn_of(params.b);
  Bn x = bn_of(x_octets);
  Bn y = bn_of(y_octets);
  Bn left = new_bn();
  Bn right = new_bn();
  Bn term = new_bn();
  check(BN_mod_sqr(left.get(), y.get(), p.get(), ctx.get()), "y^2");
  check(BN_mod_sqr(right.get(), x.get(), p.get(), ctx.get()), "x^2");
  check(BN_mod_add(right.get(), right.get(), a.get(), p.get(), ctx.get()), "x^2 + a");
  check(BN_mod_mul(right.get(), right.get(), x.get(), p.get(), ctx.get()), "x^3 + a x");
  check(BN_mod_add(right.get(), right.get(), b.get(), p.get(), ctx.get()), "x^3 + a x + b");
  check(BN_nnmod(term.get(), left.get(), p.get(), ctx.get()), "y^2 mod p");
  return BN_cmp(term.get(), right.get()) == 0;
}

Octets ec_lift_x(uint8_t curve, const Octets& x_octets) {
  const CurveParams& params = curve_params(curve);
  Ctx ctx = new_ctx();
  Bn p = bn_of(params.p);
  Bn a = bn_of(params.a);
  Bn b = bn_of(params.b);
  Bn x = bn_of(x_octets);
  Bn right = new_bn();
  check(BN_mod_sqr(right.get(), x.get(), p.get(), ctx.get()), "x^2");
  check(BN_mod_add(right.get(), right.get(), a.get(), p.get(), ctx.get()), "x^2 + a");
  check(BN_mod_mul(right.get(), right.get(), x.get(), p.get(), ctx.get()), "x^3 + a x");
  check(BN_mod_add(right.get(), right.get(), b.get(), p.get(), ctx.get()), "x^3 + a x + b");
  Bn y = new_bn();
  if (!BN_mod_sqrt(y.get(), right.get(), p.get(), ctx.get())) return {};
  Bn square = new_bn();
  check(BN_mod_sqr(square.get(), y.get(), p.get(), ctx.get()), "y^2");
  if (BN_cmp(square.get(), right.get()) != 0) return {};
  Octets out = octets_of(y.get());
  return out.empty() ? Octets{0} : out;
}

Octets x25519_ladder(const Octets& scalar, const Octets& u, unsigned bits) {
  Ctx ctx = new_ctx();
  BN_CTX* c = ctx.get();
  Bn p = curve25519_prime();
  Bn k = bn_of(scalar);
  Bn x1 = bn_of(u);
  Bn x2 = new_bn();
  Bn z2 = new_bn();
  Bn x3 = bn_of(u);
  Bn z3 = new_bn();
  check(BN_one(x2.get()) && BN_one(z3.get()), "ladder start");
  BN_zero(z2.get());

  Bn a = new_bn(), aa = new_bn(), b = new_bn(), bb = new_bn(), e = new_bn();
  Bn cc = new_bn(), d = new_bn(), da = new_bn(), cb = new_bn(), t = new_bn();
  Bn a24 = new_bn();
  check(BN_set_word(a24.get(), (kX25519A - 2) / 4), "a24");
  const BIGNUM* m = p.get();

  bool swap = false;
  for (unsigned step = bits; step-- > 0;) {
    bool bit = BN_is_bit_set(k.get(), int(step));
    if (swap != bit) {
      std::swap(x2, x3);
      std::swap(z2, z3);
    }
    swap = bit;
    check(BN_mod_add(a.get(), x2.get(), z2.get(), m, c), "A");
    check(BN_mod_sqr(aa.get(), a.get(), m, c), "AA");
    check(BN_mod_sub(b.get(), x2.get(), z2.get(), m, c), "B");
    check(BN_mod_sqr(bb.get(), b.get(), m, c), "BB");
    check(BN_mod_sub(e.get(), aa.get(), bb.get(), m, c), "E");
    check(BN_mod_add(cc.get(), x3.get(), z3.get(), m, c), "C");
    check(BN_mod_sub(d.get(), x3.get(), z3.get(), m, c), "D");
    check(BN_mod_mul(da.get(), d.get(), a.get(), m, c), "DA");
    check(BN_mod_mul(cb.get(), cc.get(), b.get(), m, c), "CB");
    check(BN_mod_add(t.get(), da.get(), cb.get(), m, c), "DA + CB");
    check(BN_mod_sqr(x3.get(), t.get(), m, c), "x3");
    check(BN_mod_sub(t.get(), da.get(), cb.get(), m, c), "DA - CB");
    check(BN_mod_sqr(t.get(), t.get(), m, c), "(DA - CB)^2");
    check(BN_mod_mul(z3.get(), x1.get(), t.get(), m, c), "z3");
    check(BN_mod_mul(x2.get(), aa.get(), bb.get(), m, c), "x2");
    check(BN_mod_mul(t.get(), a24.get(), e.get(), m, c), "a24 E");
    check(BN_mod_add(t.get(), aa.get(), t.get(), m, c), "AA + a24 E");
    check(BN_mod_mul(z2.get(), e.get(), t.get(), m, c), "z2");
  }
  if (swap) {
    std::swap(x2, x3);
    std::swap(z2, z3);
  }

  // Fermat inversion, so Z = 0 gives u = 0 as in the engine
  Bn exponent(BN_dup(m));
  check(exponent != nullptr && BN_sub_word(exponent.get(), 2), "p - 2");
  check(BN_mod_exp(t.get(), z2.get(), exponent.get(), m, c), "Z^(p-2)");
  check(BN_mod_mul(t.get(), x2.get(), t.get(), m, c), "X Z^(p-2)");
  return octets_of(t.get());
}

Octets x25519_engine(const Octets& k_octets, const Octets& u_octets) {
  Ctx ctx = new_ctx();
  Bn k = bn_of(k_octets);
  for (int bit : {0, 1, 2}) BN_clear_bit(k.get(), bit);
  BN_mask_bits(k.get(), 255);
  check(BN_set_bit(k.get(), 254), "bit 254");
  Bn u = bn_of(u_octets);
  BN_mask_bits(u.get(), 255);
  Bn p = curve25519_prime();
  check(BN_nnmod(u.get(), u.get(), p.get(), ctx.get()), "u mod p");
  return x25519_ladder(octets_of(k.get()), octets_of(u.get()), 255);
}

Octets ecdsa_digest_value(uint8_t curve, const Octets& digest) {
  size_t limit = curve_size(curve).field_bytes;
  if (digest.size() <= limit) return digest;
  return Octets(digest.begin(), digest.begin() + long(limit));
}

Octets ecdsa_nonce(uint8_t curve, const std::vector<uint64_t>& words) {
  unsigned count = curve_size(curve).words + 1;
  if (words.size() < count) throw std::runtime_error("curve model: ECDSA_SIGN needs its random words");
  Ctx ctx = new_ctx();
  Bn v = bn_of(words_octets(words, 0, count));
  Bn n = bn_of(curve_params(curve).n);
  check(BN_nnmod(v.get(), v.get(), n.get(), ctx.get()), "v mod n");
  return octets_of(v.get());
}

uint8_t ecdsa_sign_model(uint8_t curve, const Octets& d_octets, const Octets& digest,
                         const Octets& k_octets, Signature* signature) {
  Ctx ctx = new_ctx();
  BN_CTX* c = ctx.get();
  Bn n = bn_of(curve_params(curve).n);
  Bn k = bn_of(k_octets);
  if (BN_is_zero(k.get())) return ST_SIGN_RETRY;

  AffinePoint point = ec_base_multiply(curve, k_octets);
  Bn r = bn_of(point.x);
  check(BN_nnmod(r.get(), r.get(), n.get(), c), "x1 mod n");
  if (point.infinity || BN_is_zero(r.get())) return ST_SIGN_RETRY;

  Bn exponent(BN_dup(n.get()));
  check(exponent != nullptr && BN_sub_word(exponent.get(), 2), "n - 2");
  Bn k_inverse = new_bn();
  check(BN_mod_exp(k_inverse.get(), k.get(), exponent.get(), n.get(), c), "k^(n-2)");
  Bn e = bn_of(ecdsa_digest_value(curve, digest));
  Bn d = bn_of(d_octets);
  Bn s = new_bn();
  check(BN_mod_mul(s.get(), r.get(), d.get(), n.get(), c), "r d");
  check(BN_mod_add(s.get(), s.get(), e.get(), n.get(), c), "e + r d");
  check(BN_mod_mul(s.get(), s.get(), k_inverse.get(), n.get(), c), "k^-1 (e + r d)");
  if (BN_is_zero(s.get())) return ST_SIGN_RETRY;

  signature->r = octets_of(r.get());
  signature->s = octets_of(s.get());
  return ST_OK;
}

uint8_t ecdsa_verify_model(uint8_t curve, const AffinePoint& q, const Octets& digest,
                           const Signature& signature) {
  Ctx ctx = new_ctx();
  BN_CTX* c = ctx.get();
  const EC_GROUP* group = group_of(curve);
  Bn n = bn_of(curve_params(curve).n);
  Bn r = bn_of(signature.r);
  Bn s = bn_of(signature.s);
  Bn e = bn_of(ecdsa_digest_value(curve, digest));

  Bn exponent(BN_dup(n.get()));
  check(exponent != nullptr && BN_sub_word(exponent.get(), 2), "n - 2");
  Bn w = new_bn();
  Bn u1 = new_bn();
  Bn u2 = new_bn();
  check(BN_mod_exp(w.get(), s.get(), exponent.get(), n.get(), c), "s^(n-2)");
  check(BN_mod_mul(u1.get(), e.get(), w.get(), n.get(), c), "e w");
  check(BN_mod_mul(u2.get(), r.get(), w.get(), n.get(), c), "r w");

  Point peer = point_of(curve, q, c);
  Point sum(EC_POINT_new(group));
  check(sum != nullptr, "EC_POINT_new");
  check(EC_POINT_mul(group, sum.get(), u1.get(), peer.get(), u2.get(), c), "u1 G + u2 Q");
  AffinePoint x = affine_of(curve, sum.get(), c);
  if (x.infinity) return ST_SIG_INVALID;
  Bn xr = bn_of(x.x);
  check(BN_nnmod(xr.get(), xr.get(), n.get(), c), "x mod n");
  return BN_cmp(xr.get(), r.get()) == 0 ? ST_OK : ST_SIG_INVALID;
}

// =============================================================================
// Encodings
// =============================================================================

Octets pad_octets(const Octets& value, size_t length) {
  Octets stripped = strip_octets(value);
  if (stripped.size() > length) throw std::runtime_error("curve model: value longer than its field");
  Octets out(length - stripped.size(), 0);
  out.insert(out.end(), stripped.begin(), stripped.end());
  return out;
}

Octets strip_octets(const Octets& value) {
  size_t first = 0;
  while (first < value.size() && value[first] == 0) ++first;
  return Octets(value.begin() + long(first), value.end());
}

Octets pair_octets(uint8_t curve, const Octets& first, const Octets& second) {
  unsigned half = curve_size(curve).half_bytes;
  Octets out = pad_octets(first, half);
  Octets tail = pad_octets(second, half);
  out.insert(out.end(), tail.begin(), tail.end());
  return out;
}

std::vector<uint64_t> scalar_words(const Octets& value, unsigned words) {
  std::vector<uint64_t> out(words, 0);
  for (size_t i = 0; i < value.size(); ++i) {
    size_t bit = 8 * (value.size() - 1 - i);
    if (bit / 64 < words) out[bit / 64] |= uint64_t(value[i]) << (bit % 64);
  }
  return out;
}

Octets words_octets(const std::vector<uint64_t>& words, unsigned offset, unsigned count) {
  Octets out;
  for (unsigned word = count; word-- > 0;) {
    uint64_t value = offset + word < words.size() ? words[offset + word] : 0;
    for (int byte = 7; byte >= 0; --byte) out.push_back(uint8_t(value >> (8 * byte)));
  }
  return out;
}

std::vector<uint64_t> curve_key_beats(uint8_t curve, const Octets& scalar) {
  unsigned words = curve_size(curve).words;
  uint8_t key_type = curve == CURVE_X25519 ? KEY_X25519 : KEY_ECC;
  std::vector<uint64_t> beats{uint64_t(key_type) | (uint64_t(curve) << 24) |
                              (uint64_t(words) << 32)};
  std::vector<uint64_t> data = scalar_words(scalar, words);
  beats.insert(beats.end(), data.begin(), data.end());
  return beats;
}

// =============================================================================
// Prediction
// =============================================================================

Expected predict_curve(const Model& model, unsigned ring, uint16_t index, const Descriptor& fields,
                       const HostView& host) {
  uint8_t opcode = fields.opcode;
  uint8_t curve = fields.curve;
  OpShape shape = op_shape(opcode);

  Expected expected;
  expected.ring = uint8_t(ring);
  expected.index = index;
  expected.tag = fields.tag;
  expected.result_addr = fields.result_addr;

  auto finish = [&](uint8_t status, const char* note) {
    expected.status = status;
    expected.fault = status_is_fault(status);
    expected.note = note;
    return expected;
  };

  const uint64_t in_addr[3] = {fields.in0_addr, fields.in1_addr, fields.in2_addr};
  const uint32_t in_len[3] = {fields.in0_len, fields.in1_len, fields.in2_len};

  // Validation
  bool reserved = fields.reserved0 != 0 || fields.reserved7 != 0;
  if (!shape.slot && fields.slot != 0) reserved = true;
  for (unsigned i = 0; i < 3; ++i)
    if (!(shape.inputs & (1u << i)) && (in_addr[i] != 0 || in_len[i] != 0)) reserved = true;
  if (!shape.result && (fields.result_addr != 0 || fields.result_len != 0)) reserved = true;
  if (reserved) return finish(ST_RESERVED_BITS, "reserved bits");

  bool curve_ok = opcode == OP_X25519 ? curve == CURVE_X25519 : curve <= CURVE_P521;
  if (!curve_ok) return finish(ST_BAD_CURVE, "curve");
  CurveSize size = curve_size(curve);
  expected.result_bytes = curve_result_bytes(opcode, curve);

  if (fields.size_bits != 0) return finish(ST_SIZE_RANGE, "size_bits nonzero");

  bool misaligned = shape.result && (fields.result_addr & 0xf) != 0;
  for (unsigned i = 0; i < 3; ++i)
    if ((shape.inputs & (1u << i)) && (in_addr[i] & 0xf) != 0) misaligned = true;
  if (misaligned) return finish(ST_MISALIGNED, "alignment");

  for (unsigned i = 0; i < 3; ++i)
    if ((shape.inputs & (1u << i)) && !length_ok(input_kind(opcode, i), in_len[i], size))
      return finish(ST_OPERAND_LONG, "input length");

  if (shape.result && fields.result_len < expected.result_bytes)
    return finish(ST_RESULT_LENGTH, "result length");

  const Model::Slot& slot = model.slot(fields.slot);
  if (shape.slot) {
    if (!slot.loaded) return finish(ST_SLOT_EMPTY, "slot empty");
    if (!(model.slot_grant(fields.slot) & (1u << (ring & 7))))
      return finish(ST_SLOT_UNGRANTED, "slot grant");
    bool type_ok = slot.key_type == shape.key_type;
    if (shape.key_type == KEY_ECC) type_ok = type_ok && slot.curve == curve;
    if (!type_ok) return finish(ST_SLOT_TYPE, "slot type");
  }

  // Load. A digest longer than L is read for its first L octets only.
  Octets value[3][2];
  for (unsigned i = 0; i < 3; ++i) {
    InputKind kind = input_kind(opcode, i);
    if (kind == IN_NONE) continue;
    uint32_t length = in_len[i];
    if (kind == IN_DIGEST && length > size.field_bytes) length = size.field_bytes;
    if (any_read_error(host, in_addr[i], length))
      return finish(ST_AXI_READ, i == 0 ? "load in0" : i == 1 ? "load in1" : "load in2");
    Octets bytes = read_octets(host, in_addr[i], length);
    if (kind == IN_POINT || kind == IN_SIGNATURE) {
      unsigned half = size.half_bytes;
      value[i][0] = Octets(bytes.begin(), bytes.begin() + half);
      value[i][1] = Octets(bytes.begin() + half, bytes.end());
      unsigned limit = kind == IN_POINT ? size.p_bits : size.n_bits;
      if (bits_of(value[i][0]) > limit || bits_of(value[i][1]) > limit)
        return finish(ST_OPERAND_LONG, i == 0 ? "pair in0 too wide" : "pair in2 too wide");
    } else {
      value[i][0] = bytes;
    }
  }

  if (curve_random_words(opcode, curve) && model.entropy_fail())
    return finish(ST_ENTROPY, "random word health");

  // Compute input checks
  const CurveParams& params = curve_params(curve);
  Octets scalar;
  if (shape.slot) scalar = words_octets(slot.data, 0, size.words);
  if (opcode == OP_ECDSA_SIGN || opcode == OP_ECDH) {
    if (is_zero(scalar) || !below(scalar, params.n)) return finish(ST_SCALAR_RANGE, "d range");
  }
  Signature signature;
  if (opcode == OP_ECDSA_VERIFY) {
    signature = {value[2][0], value[2][1]};
    if (is_zero(signature.r) || !below(signature.r, params.n) || is_zero(signature.s) ||
        !below(signature.s, params.n))
      return finish(ST_SIG_RANGE, "r or s range");
  }
  AffinePoint peer;
  if (opcode == OP_ECDSA_VERIFY || opcode == OP_ECDH) {
    peer.x = strip_octets(value[0][0]);
    peer.y = strip_octets(value[0][1]);
    if (!below(peer.x, params.p) || !below(peer.y, params.p))
      return finish(ST_OPERAND_RANGE, "Q not below p");
    if (peer.x.empty() && peer.y.empty()) return finish(ST_POINT_INFINITY, "Q is (0, 0)");
    if (!ec_on_curve(curve, peer.x, peer.y)) return finish(ST_POINT_OFF_CURVE, "Q off the curve");
  }

  // Arithmetic
  Octets result;
  switch (opcode) {
    case OP_ECDSA_SIGN: {
      Octets k = ecdsa_nonce(curve, model.random_words());
      uint8_t status = ecdsa_sign_model(curve, scalar, value[0][0], k, &signature);
      if (status != ST_OK) return finish(status, "k, r or s zero");
      result = pair_octets(curve, signature.r, signature.s);
      break;
    }
    case OP_ECDSA_VERIFY: {
      uint8_t status = ecdsa_verify_model(curve, peer, value[1][0], signature);
      expected.result_bytes = 0;
      return finish(status, status == ST_OK ? "signature good" : "signature wrong");
    }
    case OP_ECDH: {
      AffinePoint shared = ec_multiply(curve, scalar, peer);
      if (shared.infinity) return finish(ST_CURVE_RECHECK, "d Q at infinity");
      result = pad_octets(shared.x, size.field_bytes);
      break;
    }
    default: {
      Octets u = x25519_engine(scalar, value[0][0]);
      if (u.empty()) return finish(ST_X25519_ZERO, "u' zero");
      result = pad_octets(u, kX25519Bytes);
      break;
    }
  }

  // Store
  for (uint32_t offset = 0; offset < result.size(); offset += kBeat) {
    if (host.write_error(fields.result_addr + offset)) {
      expected.result_zeroed = true;
      return finish(ST_AXI_WRITE, "result write");
    }
  }
  expected.result = result;
  expected.result_written = true;
  return finish(ST_OK, "ok");
}

// =============================================================================
// Blinded ladder scalar
// =============================================================================

Octets blinding_constant(uint8_t curve) {
  Ctx ctx = new_ctx();
  Bn n = bn_of(curve_params(curve).n);
  Bn c = new_bn();
  Bn remainder = new_bn();
  check(BN_set_bit(c.get(), int(curve_size(curve).n_bits) + 65), "2^(t + 65)");
  check(BN_div(c.get(), remainder.get(), c.get(), n.get(), ctx.get()), "2^(t + 65) / n");
  if (!BN_is_zero(remainder.get())) check(BN_add_word(c.get(), 1), "ceil");
  return octets_of(c.get());
}

Octets ladder_scalar(uint8_t curve, const Octets& a, uint64_t r_word, BlindingRule rule) {
  Ctx ctx = new_ctx();
  Bn n = bn_of(curve_params(curve).n);
  Bn c = bn_of(blinding_constant(curve));
  Bn scalar = bn_of(a);
  if (BN_is_zero(scalar.get()) || BN_cmp(scalar.get(), n.get()) >= 0)
    throw std::runtime_error("curve model: ladder scalar outside 1 to n - 1");

  if (rule == BLIND_FOLDED) {
    Bn other = new_bn();
    check(BN_sub(other.get(), n.get(), scalar.get()), "n - a");
    if (BN_cmp(other.get(), scalar.get()) < 0) scalar = std::move(other);
    r_word = (r_word & ~1ull) | (BN_is_bit_set(c.get(), 0) ? 0 : 1);
  }

  Bn multiple = new_bn();
  check(BN_set_word(multiple.get(), r_word), "r_a");
  check(BN_add(multiple.get(), multiple.get(), c.get()), "r_a + c");
  check(BN_mul(multiple.get(), multiple.get(), n.get(), ctx.get()), "m n");
  check(BN_add(scalar.get(), scalar.get(), multiple.get()), "a_s + m n");
  return octets_of(scalar.get());
}

int ladder_infinity_bit(uint8_t curve, const Octets& scalar) {
  Ctx ctx = new_ctx();
  Bn n = bn_of(curve_params(curve).n);
  Bn value = bn_of(scalar);
  int top = int(curve_size(curve).n_bits) + 65;
  if (BN_num_bits(value.get()) != top + 1)
    throw std::runtime_error("curve model: ladder scalar without its top bit at t + 65");

  Bn prefix = new_bn();
  Bn residue = new_bn();
  for (int j = top - 1; j >= 0; --j) {
    check(BN_rshift(prefix.get(), value.get(), j), "p_j");
    check(BN_nnmod(residue.get(), prefix.get(), n.get(), ctx.get()), "p_j mod n");
    if (BN_is_zero(residue.get())) return j;
    check(BN_add_word(residue.get(), 1), "p_j + 1");
    if (BN_cmp(residue.get(), n.get()) == 0) return j;
  }
  return -1;
}

}  // namespace pri
