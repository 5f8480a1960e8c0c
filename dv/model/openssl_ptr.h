// =============================================================================
// openssl_ptr.h : owning pointers for OpenSSL objects of the model
// =============================================================================

#ifndef PRI_OPENSSL_PTR_H
#define PRI_OPENSSL_PTR_H

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/evp.h>

#include <memory>

namespace pri {

template <typename T, void (*Release)(T*)>
struct OpensslFree {
  void operator()(T* object) const { Release(object); }
};

using Bn = std::unique_ptr<BIGNUM, OpensslFree<BIGNUM, BN_free>>;
using Ctx = std::unique_ptr<BN_CTX, OpensslFree<BN_CTX, BN_CTX_free>>;
using Mont = std::unique_ptr<BN_MONT_CTX, OpensslFree<BN_MONT_CTX, BN_MONT_CTX_free>>;
using Point = std::unique_ptr<EC_POINT, OpensslFree<EC_POINT, EC_POINT_free>>;
using Group = std::unique_ptr<EC_GROUP, OpensslFree<EC_GROUP, EC_GROUP_free>>;
using Key = std::unique_ptr<EC_KEY, OpensslFree<EC_KEY, EC_KEY_free>>;
using Sig = std::unique_ptr<ECDSA_SIG, OpensslFree<ECDSA_SIG, ECDSA_SIG_free>>;
using Pkey = std::unique_ptr<EVP_PKEY, OpensslFree<EVP_PKEY, EVP_PKEY_free>>;
using PkeyCtx = std::unique_ptr<EVP_PKEY_CTX, OpensslFree<EVP_PKEY_CTX, EVP_PKEY_CTX_free>>;

}  // namespace pri

#endif
