// =============================================================================
// curve_openssl.cpp : OpenSSL ECDSA, ECDH and X25519 cross-checks
// =============================================================================

// The EC_KEY, ECDSA_do_sign_ex and ECDH_compute_key calls are deprecated in
// OpenSSL 3 but are the direct way to sign with a chosen nonce.
#define OPENSSL_SUPPRESS_DEPRECATED

#include "curve_openssl.h"
#include "openssl_ptr.h"

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdh.h>
#include <openssl/ecdsa.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <memory>
#include <stdexcept>

namespace pri {

namespace {

void check(int ok, const char* what) {
  if (!ok) throw std::runtime_error(std::string("OpenSSL curve check: ") + what);
}

Bn bn_of(const Octets& value) {
  Bn bn(BN_new());
  check(bn != nullptr, "BN_new");
  if (!value.empty())
    check(BN_bin2bn(value.data(), int(value.size()), bn.get()) != nullptr, "BN_bin2bn");
  return bn;
}

Octets octets_of(const BIGNUM* value) {
  Octets out(size_t(BN_num_bytes(value)));
  if (!out.empty()) BN_bn2bin(value, out.data());
  return out;
}

int nid_of(uint8_t curve) {
  switch (curve) {
    case CURVE_P256: return NID_X9_62_prime256v1;
    case CURVE_P384: return NID_secp384r1;
    case CURVE_P521: return NID_secp521r1;
    default: throw std::runtime_error("OpenSSL curve check: not a NIST curve");
  }
}

// Key with d and its public point d G
Key private_key(uint8_t curve, const Octets& d) {
  Key key(EC_KEY_new_by_curve_name(nid_of(curve)));
  check(key != nullptr, "EC_KEY_new_by_curve_name");
  const EC_GROUP* group = EC_KEY_get0_group(key.get());
  Bn scalar = bn_of(d);
  check(EC_KEY_set_private_key(key.get(), scalar.get()), "EC_KEY_set_private_key");
  Point point(EC_POINT_new(group));
  check(point && EC_POINT_mul(group, point.get(), scalar.get(), nullptr, nullptr, nullptr),
        "d G");
  check(EC_KEY_set_public_key(key.get(), point.get()), "EC_KEY_set_public_key");
  return key;
}

Key public_key(uint8_t curve, const AffinePoint& q) {
  Key key(EC_KEY_new_by_curve_name(nid_of(curve)));
  check(key != nullptr, "EC_KEY_new_by_curve_name");
  Bn x = bn_of(q.x);
  Bn y = bn_of(q.y);
  if (!EC_KEY_set_public_key_affine_coordinates(key.get(), x.get(), y.get())) return nullptr;
  return key;
}

}  // namespace

AffinePoint openssl_public_key(uint8_t curve, const Octets& d) {
  Key key = private_key(curve, d);
  const EC_GROUP* group = EC_KEY_get0_group(key.get());
  Bn x = bn_of({});
  Bn y = bn_of({});
  check(EC_POINT_get_affine_coordinates(group, EC_KEY_get0_public_key(key.get()), x.get(), y.get(),
                                        nullptr),
        "affine");
  return {octets_of(x.get()), octets_of(y.get()), false};
}

Signature openssl_ecdsa_sign(uint8_t curve, const Octets& d, const Octets& digest) {
  Key key = private_key(curve, d);
  Sig sig(ECDSA_do_sign(digest.data(), int(digest.size()), key.get()));
  check(sig != nullptr, "ECDSA_do_sign");
  return {octets_of(ECDSA_SIG_get0_r(sig.get())), octets_of(ECDSA_SIG_get0_s(sig.get()))};
}

bool openssl_ecdsa_sign_nonce(uint8_t curve, const Octets& d, const Octets& digest, const Octets& k,
                              Signature* signature) {
  Key key = private_key(curve, d);
  const EC_GROUP* group = EC_KEY_get0_group(key.get());
  const BIGNUM* n = EC_GROUP_get0_order(group);
  Bn nonce = bn_of(k);
  if (BN_is_zero(nonce.get())) return false;

  Point point(EC_POINT_new(group));
  Bn x = bn_of({});
  Bn r = bn_of({});
  Bn k_inverse(BN_new());
  std::unique_ptr<BN_CTX, void (*)(BN_CTX*)> ctx(BN_CTX_new(), BN_CTX_free);
  check(point && k_inverse && ctx, "allocation");
  check(EC_POINT_mul(group, point.get(), nonce.get(), nullptr, nullptr, ctx.get()), "k G");
  check(EC_POINT_get_affine_coordinates(group, point.get(), x.get(), nullptr, ctx.get()), "x1");
  check(BN_nnmod(r.get(), x.get(), n, ctx.get()), "x1 mod n");
  if (BN_is_zero(r.get())) return false;
  check(BN_mod_inverse(k_inverse.get(), nonce.get(), n, ctx.get()) != nullptr, "k^-1");

  Sig sig(ECDSA_do_sign_ex(digest.data(), int(digest.size()), k_inverse.get(), r.get(), key.get()));
  if (!sig) return false;
  signature->r = octets_of(ECDSA_SIG_get0_r(sig.get()));
  signature->s = octets_of(ECDSA_SIG_get0_s(sig.get()));
  return true;
}

bool openssl_ecdsa_for_scalars(uint8_t curve, const AffinePoint& q, const Octets& u1,
                               const Octets& u2, Octets* digest, Signature* signature) {
  Key key = public_key(curve, q);
  check(key != nullptr, "Q not on the curve");
  const EC_GROUP* group = EC_KEY_get0_group(key.get());
  const BIGNUM* n = EC_GROUP_get0_order(group);
  check(BN_num_bits(n) % 8 == 0, "order not a whole number of octets");
  Ctx ctx(BN_CTX_new());
  Point point(EC_POINT_new(group));
  Bn x = bn_of({});
  Bn r = bn_of({});
  Bn s = bn_of({});
  Bn e = bn_of({});
  Bn first = bn_of(u1);
  Bn second = bn_of(u2);
  check(ctx && point, "allocation");
  check(!BN_is_zero(second.get()) && BN_cmp(first.get(), n) < 0 && BN_cmp(second.get(), n) < 0,
        "u1 and u2 below n, u2 nonzero");

  // R = u1 G + u2 Q
  check(EC_POINT_mul(group, point.get(), first.get(), EC_KEY_get0_public_key(key.get()),
                     second.get(), ctx.get()),
        "u1 G + u2 Q");
  if (EC_POINT_is_at_infinity(group, point.get())) return false;
  check(EC_POINT_get_affine_coordinates(group, point.get(), x.get(), nullptr, ctx.get()), "x(R)");
  check(BN_nnmod(r.get(), x.get(), n, ctx.get()), "x(R) mod n");
  if (BN_is_zero(r.get())) return false;

  // s = r / u2, e = u1 s
  check(BN_mod_inverse(s.get(), second.get(), n, ctx.get()) != nullptr, "1 / u2");
  check(BN_mod_mul(s.get(), s.get(), r.get(), n, ctx.get()), "r / u2");
  check(BN_mod_mul(e.get(), first.get(), s.get(), n, ctx.get()), "u1 s");

  digest->assign(size_t(BN_num_bytes(n)), 0);
  check(BN_bn2binpad(e.get(), digest->data(), int(digest->size())) > 0, "digest octets");
  signature->r = octets_of(r.get());
  signature->s = octets_of(s.get());
  return true;
}

int openssl_ecdsa_verify(uint8_t curve, const AffinePoint& q, const Octets& digest,
                         const Signature& signature) {
  Key key = public_key(curve, q);
  if (!key) return -1;
  Sig sig(ECDSA_SIG_new());
  check(sig != nullptr, "ECDSA_SIG_new");
  Bn r = bn_of(signature.r);
  Bn s = bn_of(signature.s);
  check(ECDSA_SIG_set0(sig.get(), r.get(), s.get()), "ECDSA_SIG_set0");
  r.release();
  s.release();
  return ECDSA_do_verify(digest.data(), int(digest.size()), sig.get(), key.get());
}

Octets openssl_ecdh(uint8_t curve, const Octets& d, const AffinePoint& q) {
  Key key = private_key(curve, d);
  const EC_GROUP* group = EC_KEY_get0_group(key.get());
  Point peer(EC_POINT_new(group));
  Bn x = bn_of(q.x);
  Bn y = bn_of(q.y);
  check(peer != nullptr, "EC_POINT_new");
  if (!EC_POINT_set_affine_coordinates(group, peer.get(), x.get(), y.get(), nullptr)) return {};
  Octets out(curve_size(curve).field_bytes);
  int length = ECDH_compute_key(out.data(), out.size(), peer.get(), key.get(), nullptr);
  if (length != int(out.size())) return {};
  return out;
}

Octets openssl_x25519(const Octets& k, const Octets& u) {
  Octets k_le = pad_octets(k, kX25519Bytes);
  Octets u_le = pad_octets(u, kX25519Bytes);
  std::reverse(k_le.begin(), k_le.end());
  std::reverse(u_le.begin(), u_le.end());
  Pkey own(EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, k_le.data(), k_le.size()));
  Pkey peer(EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, u_le.data(), u_le.size()));
  check(own && peer, "X25519 keys");
  PkeyCtx ctx(EVP_PKEY_CTX_new(own.get(), nullptr));
  check(ctx && EVP_PKEY_derive_init(ctx.get()) == 1, "EVP_PKEY_derive_init");
  check(EVP_PKEY_derive_set_peer(ctx.get(), peer.get()) == 1, "EVP_PKEY_derive_set_peer");
  Octets out(kX25519Bytes);
  size_t length = out.size();
  if (EVP_PKEY_derive(ctx.get(), out.data(), &length) != 1 || length != kX25519Bytes) return {};
  std::reverse(out.begin(), out.end());
  return out;
}

}  // namespace pri
