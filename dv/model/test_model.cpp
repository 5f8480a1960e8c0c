// =============================================================================
// test_model.cpp : reference model checked against OpenSSL
// =============================================================================

#include <openssl/bn.h>
#include <openssl/core_names.h>
#include <openssl/evp.h>
#include <openssl/param_build.h>
#include <openssl/rsa.h>

#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "corpus.h"
#include "pri_model.h"

namespace {

using Bytes = std::vector<uint8_t>;

constexpr uint64_t kSeed = 0x5052494d524f5345ull;  // "PRIMROSE"

constexpr uint64_t kIn0Addr = 0x10000;
constexpr uint64_t kIn1Addr = 0x20000;
constexpr uint64_t kIn2Addr = 0x30000;
constexpr uint64_t kResultAddr = 0x40000;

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

// =============================================================================
// BIGNUM helpers
// =============================================================================

struct BnFree {
  void operator()(BIGNUM* bn) const { BN_free(bn); }
};
using Bn = std::unique_ptr<BIGNUM, BnFree>;

struct CtxFree {
  void operator()(BN_CTX* ctx) const { BN_CTX_free(ctx); }
};
using Ctx = std::unique_ptr<BN_CTX, CtxFree>;

Bn bn_new() {
  return Bn(BN_new());
}

Bn bn_word(uint64_t value) {
  Bn bn = bn_new();
  BN_set_word(bn.get(), value);
  return bn;
}

Bn bn_copy(const BIGNUM* source) {
  return Bn(BN_dup(source));
}

std::mt19937_64 g_random(kSeed);

// Uniform value of exactly `bits` bits (top bit set), odd when asked
Bn random_bits(unsigned bits, bool odd) {
  unsigned bytes = (bits + 7) / 8;
  Bytes buffer(bytes);
  for (auto& byte : buffer) byte = uint8_t(g_random());
  unsigned spare = bytes * 8 - bits;
  buffer[0] &= uint8_t(0xff >> spare);
  buffer[0] |= uint8_t(0x80 >> spare);
  if (odd) buffer[bytes - 1] |= 1;
  Bn bn = bn_new();
  BN_bin2bn(buffer.data(), int(bytes), bn.get());
  return bn;
}

// Uniform value below limit
Bn random_below(const BIGNUM* limit) {
  unsigned bits = unsigned(BN_num_bits(limit));
  Bn value = bn_new();
  do {
    unsigned bytes = (bits + 7) / 8;
    Bytes buffer(bytes);
    for (auto& byte : buffer) byte = uint8_t(g_random());
    buffer[0] &= uint8_t(0xff >> (bytes * 8 - bits));
    BN_bin2bn(buffer.data(), int(bytes), value.get());
  } while (BN_cmp(value.get(), limit) >= 0);
  return value;
}

// Deterministic prime: the first prime at or above a seeded odd start
Bn seeded_prime(unsigned bits, BN_CTX* ctx) {
  for (;;) {
    Bn candidate = random_bits(bits, true);
    BN_set_bit(candidate.get(), int(bits) - 2);
    for (unsigned step = 0; step < 20 * bits; ++step) {
      if (unsigned(BN_num_bits(candidate.get())) != bits) break;
      if (BN_check_prime(candidate.get(), ctx, nullptr) == 1) return candidate;
      BN_add_word(candidate.get(), 2);
    }
  }
}

Bytes to_bytes(const BIGNUM* value, size_t length) {
  Bytes bytes(length);
  if (BN_bn2binpad(value, bytes.data(), int(length)) < 0) bytes.clear();
  return bytes;
}

Bytes minimal_bytes(const BIGNUM* value) {
  return to_bytes(value, size_t(BN_num_bytes(value)));
}

std::string hex(const BIGNUM* value) {
  char* text = BN_bn2hex(value);
  std::string result(text ? text : "?");
  OPENSSL_free(text);
  return result;
}

// =============================================================================
// Jobs
// =============================================================================

struct Job {
  pri::Descriptor fields;
  pri::MemoryHost host;
};

Job make_job(uint8_t opcode, unsigned size_bits, const Bytes& in0, const Bytes& in1,
             const Bytes& in2) {
  Job job;
  job.fields.opcode = opcode;
  job.fields.size_bits = uint16_t(size_bits);
  job.fields.tag = uint32_t(g_random());
  job.fields.in0_addr = kIn0Addr;
  job.fields.in0_len = uint32_t(in0.size());
  job.fields.in1_addr = kIn1Addr;
  job.fields.in1_len = uint32_t(in1.size());
  bool uses_in2 =
      opcode == pri::OP_RSA_PUB || opcode == pri::OP_MOD_MUL || opcode == pri::OP_MOD_EXP;
  if (uses_in2) {
    job.fields.in2_addr = kIn2Addr;
    job.fields.in2_len = uint32_t(in2.size());
  }
  job.fields.result_addr = kResultAddr;
  job.fields.result_len = (size_bits + 7) / 8;
  job.host.write(kIn0Addr, in0);
  job.host.write(kIn1Addr, in1);
  job.host.write(kIn2Addr, in2);
  return job;
}

pri::Expected run(const pri::Model& model, const Job& job, unsigned ring = 0, uint16_t index = 0) {
  auto desc = pri::Model::encode(job.fields);
  return model.predict(ring, index, desc.data(), job.host);
}

bool same_value(const pri::Expected& got, const BIGNUM* want, unsigned size_bits) {
  if (got.status != pri::ST_OK || !got.result_written) return false;
  return got.result == to_bytes(want, (size_bits + 7) / 8);
}

// =============================================================================
// RSA_PUB against OpenSSL RSA
// =============================================================================

struct PkeyFree {
  void operator()(EVP_PKEY* key) const { EVP_PKEY_free(key); }
};
struct PkeyCtxFree {
  void operator()(EVP_PKEY_CTX* ctx) const { EVP_PKEY_CTX_free(ctx); }
};

// Raw RSA with no padding through the EVP interface, public key only
bool openssl_rsa_public(const BIGNUM* modulus, const BIGNUM* exponent, const Bytes& message,
                        Bytes& output) {
  OSSL_PARAM_BLD* builder = OSSL_PARAM_BLD_new();
  OSSL_PARAM_BLD_push_BN(builder, OSSL_PKEY_PARAM_RSA_N, modulus);
  OSSL_PARAM_BLD_push_BN(builder, OSSL_PKEY_PARAM_RSA_E, exponent);
  OSSL_PARAM* params = OSSL_PARAM_BLD_to_param(builder);
  OSSL_PARAM_BLD_free(builder);

  std::unique_ptr<EVP_PKEY_CTX, PkeyCtxFree> from(
      EVP_PKEY_CTX_new_from_name(nullptr, "RSA", nullptr));
  EVP_PKEY* raw_key = nullptr;
  bool ok = from && EVP_PKEY_fromdata_init(from.get()) == 1 &&
            EVP_PKEY_fromdata(from.get(), &raw_key, EVP_PKEY_PUBLIC_KEY, params) == 1;
  OSSL_PARAM_free(params);
  std::unique_ptr<EVP_PKEY, PkeyFree> key(raw_key);
  if (!ok) return false;

  std::unique_ptr<EVP_PKEY_CTX, PkeyCtxFree> ctx(EVP_PKEY_CTX_new(key.get(), nullptr));
  size_t length = 0;
  if (!ctx || EVP_PKEY_encrypt_init(ctx.get()) != 1 ||
      EVP_PKEY_CTX_set_rsa_padding(ctx.get(), RSA_NO_PADDING) != 1 ||
      EVP_PKEY_encrypt(ctx.get(), nullptr, &length, message.data(), message.size()) != 1)
    return false;
  output.assign(length, 0);
  if (EVP_PKEY_encrypt(ctx.get(), output.data(), &length, message.data(), message.size()) != 1)
    return false;
  output.resize(length);
  return true;
}

void test_rsa_pub(BN_CTX* ctx) {
  for (unsigned size : {1024u, 2048u, 3072u, 4096u}) {
    Bn p, q, modulus;
    do {
      p = seeded_prime(size / 2, ctx);
      q = seeded_prime(size - size / 2, ctx);
      modulus = bn_new();
      BN_mul(modulus.get(), p.get(), q.get(), ctx);
    } while (unsigned(BN_num_bits(modulus.get())) != size);

    // Private exponent for 65537 serves as the large exponent where OpenSSL allows one
    Bn p1 = bn_copy(p.get()), q1 = bn_copy(q.get()), phi = bn_new(), gcd = bn_new();
    BN_sub_word(p1.get(), 1);
    BN_sub_word(q1.get(), 1);
    BN_mul(phi.get(), p1.get(), q1.get(), ctx);
    Bn e65537 = bn_word(65537);
    Bn private_exponent(BN_mod_inverse(nullptr, e65537.get(), phi.get(), ctx));

    std::vector<Bn> exponents;
    exponents.push_back(bn_word(3));
    exponents.push_back(bn_word(65537));
    exponents.push_back(bn_word(0xf7a3c1d5e9b0246bull));
    if (size <= OPENSSL_RSA_SMALL_MODULUS_BITS && private_exponent)
      exponents.push_back(bn_copy(private_exponent.get()));

    for (const Bn& exponent : exponents) {
      for (unsigned trial = 0; trial < 3; ++trial) {
        Bn message = trial == 0 ? bn_copy(modulus.get()) : random_below(modulus.get());
        if (trial == 0) BN_sub_word(message.get(), 1);

        Bytes message_bytes = to_bytes(message.get(), size / 8);
        Bytes want;
        bool reference_ok = openssl_rsa_public(modulus.get(), exponent.get(), message_bytes, want);
        expect(reference_ok, "OpenSSL RSA public operation at " + std::to_string(size));
        if (!reference_ok) continue;

        pri::Model model;
        Job job = make_job(pri::OP_RSA_PUB, size, minimal_bytes(modulus.get()), message_bytes,
                           minimal_bytes(exponent.get()));
        pri::Expected got = run(model, job);
        expect(got.status == pri::ST_OK && got.result_written && got.result == want,
               "RSA_PUB " + std::to_string(size) + " e=" + hex(exponent.get()).substr(0, 16) +
                   " status " + pri::status_name(got.status));
      }
    }

    // Sign with the private exponent and recover the message with e = 65537
    if (private_exponent) {
      pri::Model model;
      Bn message = random_below(modulus.get());
      Job sign = make_job(pri::OP_MOD_EXP, size, minimal_bytes(modulus.get()),
                          minimal_bytes(message.get()), minimal_bytes(private_exponent.get()));
      pri::Expected signature = run(model, sign);
      Job verify = make_job(pri::OP_RSA_PUB, size, minimal_bytes(modulus.get()), signature.result,
                            minimal_bytes(e65537.get()));
      pri::Expected recovered = run(model, verify);
      expect(same_value(recovered, message.get(), size),
             "RSA round trip at " + std::to_string(size));
    }
  }
}

// =============================================================================
// Raw operations against plain BIGNUM arithmetic
// =============================================================================

// Square and multiply over BN_mul and BN_div, no Montgomery form
Bn schoolbook_exp(const BIGNUM* base, const BIGNUM* exponent, const BIGNUM* modulus, BN_CTX* ctx) {
  Bn accumulator = bn_word(1);
  Bn product = bn_new();
  for (int bit = BN_num_bits(exponent) - 1; bit >= 0; --bit) {
    BN_mul(product.get(), accumulator.get(), accumulator.get(), ctx);
    BN_div(nullptr, accumulator.get(), product.get(), modulus, ctx);
    if (BN_is_bit_set(exponent, bit)) {
      BN_mul(product.get(), accumulator.get(), base, ctx);
      BN_div(nullptr, accumulator.get(), product.get(), modulus, ctx);
    }
  }
  BN_div(nullptr, accumulator.get(), accumulator.get(), modulus, ctx);
  return accumulator;
}

Bn all_ones(unsigned bits) {
  Bn value = bn_new();
  BN_set_bit(value.get(), int(bits));
  BN_sub_word(value.get(), 1);
  return value;
}

void check_raw(const pri::Model& model, BN_CTX* ctx, unsigned size, const BIGNUM* modulus,
               const BIGNUM* a, const BIGNUM* b, const std::string& label) {
  Bytes n_bytes = minimal_bytes(modulus);
  Bn want = bn_new(), product = bn_new();

  // MOD_MUL
  BN_mul(product.get(), a, b, ctx);
  BN_div(nullptr, want.get(), product.get(), modulus, ctx);
  expect(same_value(run(model, make_job(pri::OP_MOD_MUL, size, n_bytes, minimal_bytes(a),
                                        minimal_bytes(b))),
                    want.get(), size),
         "MOD_MUL " + label);

  // MOD_EXP, exponent nonzero
  if (!BN_is_zero(b)) {
    Bn exp_want = schoolbook_exp(a, b, modulus, ctx);
    expect(same_value(run(model, make_job(pri::OP_MOD_EXP, size, n_bytes, minimal_bytes(a),
                                          minimal_bytes(b))),
                      exp_want.get(), size),
           "MOD_EXP " + label);
  }

  // MOD_RED of a double-width value
  Bn wide = bn_new();
  BN_mul(wide.get(), a, b, ctx);
  BN_add(wide.get(), wide.get(), a);
  if (unsigned(BN_num_bits(wide.get())) <= 2 * size) {
    Bn remainder = bn_new();
    BN_div(nullptr, remainder.get(), wide.get(), modulus, ctx);
    expect(same_value(
               run(model, make_job(pri::OP_MOD_RED, size, n_bytes, minimal_bytes(wide.get()), {})),
               remainder.get(), size),
           "MOD_RED " + label);
  }
}

void test_raw(BN_CTX* ctx) {
  pri::Model model;
  for (unsigned size : {129u, 130u, 192u, 193u, 255u, 256u, 257u, 384u, 521u, 1024u, 1536u, 1537u,
                        2048u, 2560u, 2561u, 3072u, 4095u, 4096u}) {
    std::string tag = std::to_string(size);

    Bn modulus = random_bits(size, true);
    for (unsigned trial = 0; trial < 3; ++trial) {
      Bn a = random_below(modulus.get()), b = random_below(modulus.get());
      check_raw(model, ctx, size, modulus.get(), a.get(), b.get(), tag + " random");
    }

    // Operands at N - 1, zero and one
    Bn top = bn_copy(modulus.get());
    BN_sub_word(top.get(), 1);
    Bn zero = bn_word(0), one = bn_word(1);
    check_raw(model, ctx, size, modulus.get(), top.get(), top.get(), tag + " N-1");
    check_raw(model, ctx, size, modulus.get(), zero.get(), top.get(), tag + " zero base");
    check_raw(model, ctx, size, modulus.get(), one.get(), one.get(), tag + " one");

    // All-ones modulus
    Bn ones = all_ones(size);
    Bn a = random_below(ones.get());
    Bn ones_top = bn_copy(ones.get());
    BN_sub_word(ones_top.get(), 1);
    check_raw(model, ctx, size, ones.get(), a.get(), ones_top.get(), tag + " all-ones N");

    // Largest MOD_RED input
    Bn widest = all_ones(2 * size), remainder = bn_new();
    BN_div(nullptr, remainder.get(), widest.get(), modulus.get(), ctx);
    expect(same_value(run(model, make_job(pri::OP_MOD_RED, size, minimal_bytes(modulus.get()),
                                          minimal_bytes(widest.get()), {})),
                      remainder.get(), size),
           "MOD_RED widest " + tag);

    // MOD_INV on a composite modulus is a^(N-2), not an inverse
    Bn exponent = bn_copy(modulus.get());
    BN_sub_word(exponent.get(), 2);
    Bn fermat = schoolbook_exp(a.get(), exponent.get(), modulus.get(), ctx);
    Bn a_small = random_below(modulus.get());
    Bn fermat_small = schoolbook_exp(a_small.get(), exponent.get(), modulus.get(), ctx);
    expect(same_value(run(model, make_job(pri::OP_MOD_INV, size, minimal_bytes(modulus.get()),
                                          minimal_bytes(a_small.get()), {})),
                      fermat_small.get(), size),
           "MOD_INV composite " + tag);
  }

  // MOD_INV against BN_mod_inverse on primes
  for (unsigned size : {129u, 192u, 256u, 384u, 521u, 1024u, 2048u}) {
    Bn prime = seeded_prime(size, ctx);
    for (unsigned trial = 0; trial < 4; ++trial) {
      Bn a = trial == 0 ? bn_copy(prime.get()) : random_below(prime.get());
      if (trial == 0) BN_sub_word(a.get(), 1);
      if (BN_is_zero(a.get())) BN_one(a.get());
      Bn inverse(BN_mod_inverse(nullptr, a.get(), prime.get(), ctx));
      expect(inverse &&
                 same_value(run(model, make_job(pri::OP_MOD_INV, size, minimal_bytes(prime.get()),
                                                minimal_bytes(a.get()), {})),
                            inverse.get(), size),
             "MOD_INV prime " + std::to_string(size));
    }
  }
}

// =============================================================================
// Operand encodings
// =============================================================================

void test_encodings(BN_CTX* ctx) {
  pri::Model model;
  unsigned size = 1024;
  Bn modulus = random_bits(size, true);
  Bn a = random_below(modulus.get()), b = random_below(modulus.get());
  Bn want = bn_new();
  BN_mod_mul(want.get(), a.get(), b.get(), modulus.get(), ctx);

  // Leading zero bytes up to the 512-byte limit
  Job padded = make_job(pri::OP_MOD_MUL, size, to_bytes(modulus.get(), 512), to_bytes(a.get(), 512),
                        to_bytes(b.get(), 300));
  expect(same_value(run(model, padded), want.get(), size), "leading zero bytes stripped");

  // Zero-length operand is zero
  Job empty =
      make_job(pri::OP_MOD_MUL, size, minimal_bytes(modulus.get()), {}, minimal_bytes(b.get()));
  Bn zero = bn_word(0);
  expect(same_value(run(model, empty), zero.get(), size), "empty operand reads as zero");

  // Result longer than needed: exactly ceil(size/8) bytes are written
  Job longer = make_job(pri::OP_MOD_MUL, size, minimal_bytes(modulus.get()), minimal_bytes(a.get()),
                        minimal_bytes(b.get()));
  longer.fields.result_len = 4096;
  pri::Expected got = run(model, longer);
  expect(got.result.size() == 128 && got.result_bytes == 128, "result length is ceil(size/8)");

  // Descriptor layout round trip
  pri::Descriptor fields;
  fields.opcode = 0x5a;
  fields.slot = 0xc;
  fields.curve = 0x9;
  fields.size_bits = 0x1abc;
  fields.reserved0 = 0x5;
  fields.tag = 0xdeadbeef;
  fields.in0_addr = 0x0102030405060708ull;
  fields.in0_len = 0x11223344;
  fields.in1_len = 0x55667788;
  fields.in1_addr = 0x1112131415161718ull;
  fields.in2_addr = 0x2122232425262728ull;
  fields.in2_len = 0x99aabbcc;
  fields.result_len = 0xddeeff00;
  fields.result_addr = 0x3132333435363738ull;
  fields.reserved7 = 0x4142434445464748ull;
  auto desc = pri::Model::encode(fields);
  pri::Descriptor back = pri::Model::decode(desc.data());
  expect(desc[0] == 0x5a && desc[1] == 0x9c && desc[2] == 0xbc && desc[3] == 0xba &&
             desc[4] == 0xef && desc[7] == 0xde && desc[8] == 0x08 && desc[16] == 0x44 &&
             desc[20] == 0x88 && desc[44] == 0x00 && desc[47] == 0xdd && desc[63] == 0x41,
         "descriptor byte layout");
  expect(back.opcode == fields.opcode && back.slot == fields.slot && back.curve == fields.curve &&
             back.size_bits == fields.size_bits && back.reserved0 == fields.reserved0 &&
             back.tag == fields.tag && back.in0_addr == fields.in0_addr &&
             back.in0_len == fields.in0_len && back.in1_len == fields.in1_len &&
             back.in1_addr == fields.in1_addr && back.in2_addr == fields.in2_addr &&
             back.in2_len == fields.in2_len && back.result_len == fields.result_len &&
             back.result_addr == fields.result_addr && back.reserved7 == fields.reserved7,
         "descriptor round trip");
}

// =============================================================================
// Error codes on handcrafted descriptors
// =============================================================================

struct ErrorCase {
  std::string name;
  uint8_t status;
  std::function<void(Job&)> mutate;
};

void test_errors() {
  unsigned size = 1024;
  Bn modulus = random_bits(size, true);
  Bn a = random_below(modulus.get()), b = random_below(modulus.get());
  Bytes n_bytes = minimal_bytes(modulus.get());
  Bytes a_bytes = minimal_bytes(a.get());
  Bytes b_bytes = minimal_bytes(b.get());
  Bn big = bn_copy(modulus.get());
  BN_set_bit(big.get(), int(size));
  Bn even = bn_copy(modulus.get());
  BN_sub_word(even.get(), 1);
  Bn shorter = random_bits(size - 1, true);
  Bn equal_n = bn_copy(modulus.get());

  auto base = [&](uint8_t opcode) { return make_job(opcode, size, n_bytes, a_bytes, b_bytes); };

  std::vector<std::pair<uint8_t, ErrorCase>> cases = {
      {pri::OP_MOD_MUL,
       {"reserved word 0", pri::ST_RESERVED_BITS, [](Job& job) { job.fields.reserved0 = 4; }}},
      {pri::OP_MOD_MUL,
       {"reserved word 7", pri::ST_RESERVED_BITS,
        [](Job& job) { job.fields.reserved7 = 1ull << 63; }}},
      {pri::OP_RSA_PUB,
       {"slot on keyless op", pri::ST_RESERVED_BITS, [](Job& job) { job.fields.slot = 3; }}},
      {pri::OP_MOD_INV,
       {"in2 length on MOD_INV", pri::ST_RESERVED_BITS, [](Job& job) { job.fields.in2_len = 16; }}},
      {pri::OP_MOD_RED,
       {"in2 address on MOD_RED", pri::ST_RESERVED_BITS,
        [](Job& job) { job.fields.in2_addr = 0x100; }}},
      {pri::OP_MOD_MUL,
       {"reserved before opcode", pri::ST_RESERVED_BITS,
        [](Job& job) {
          job.fields.reserved0 = 1;
          job.fields.opcode = 0x77;
        }}},
      {pri::OP_MOD_MUL,
       {"opcode zero", pri::ST_BAD_OPCODE, [](Job& job) { job.fields.opcode = 0; }}},
      {pri::OP_MOD_MUL,
       {"RSA_CRT with in1", pri::ST_RESERVED_BITS,
        [](Job& job) { job.fields.opcode = pri::OP_RSA_CRT; }}},
      {pri::OP_MOD_MUL,
       {"DH with in1", pri::ST_RESERVED_BITS, [](Job& job) { job.fields.opcode = pri::OP_DH; }}},
      {pri::OP_MOD_MUL,
       {"ECDSA_SIGN with in1", pri::ST_RESERVED_BITS,
        [](Job& job) { job.fields.opcode = pri::OP_ECDSA_SIGN; }}},
      {pri::OP_MOD_MUL,
       {"ECDSA_VERIFY with a result", pri::ST_RESERVED_BITS,
        [](Job& job) { job.fields.opcode = pri::OP_ECDSA_VERIFY; }}},
      {pri::OP_MOD_MUL,
       {"ECDH with in1", pri::ST_RESERVED_BITS, [](Job& job) { job.fields.opcode = pri::OP_ECDH; }}},
      {pri::OP_MOD_MUL,
       {"X25519 with in1", pri::ST_RESERVED_BITS,
        [](Job& job) { job.fields.opcode = pri::OP_X25519; }}},
      {pri::OP_MOD_MUL,
       {"opcode 0xff", pri::ST_BAD_OPCODE, [](Job& job) { job.fields.opcode = 0xff; }}},
      {pri::OP_MOD_MUL,
       {"unbuilt opcode ignores slot", pri::ST_BAD_OPCODE,
        [](Job& job) {
          job.fields.opcode = 0x14;
          job.fields.slot = 5;
        }}},
      {pri::OP_MOD_MUL,
       {"opcode before curve", pri::ST_BAD_OPCODE,
        [](Job& job) {
          job.fields.opcode = 0x30;
          job.fields.curve = 2;
        }}},
      {pri::OP_RSA_PUB,
       {"curve on RSA_PUB", pri::ST_RESERVED_BITS, [](Job& job) { job.fields.curve = 1; }}},
      {pri::OP_MOD_EXP,
       {"curve before size", pri::ST_RESERVED_BITS,
        [](Job& job) {
          job.fields.curve = 15;
          job.fields.size_bits = 5;
        }}},
      {pri::OP_RSA_PUB,
       {"RSA_PUB 1023 bits", pri::ST_SIZE_RANGE, [](Job& job) { job.fields.size_bits = 1023; }}},
      {pri::OP_RSA_PUB,
       {"RSA_PUB 4097 bits", pri::ST_SIZE_RANGE, [](Job& job) { job.fields.size_bits = 4097; }}},
      {pri::OP_MOD_MUL,
       {"MOD_MUL 128 bits", pri::ST_SIZE_RANGE, [](Job& job) { job.fields.size_bits = 128; }}},
      {pri::OP_MOD_RED,
       {"MOD_RED 8191 bits", pri::ST_SIZE_RANGE, [](Job& job) { job.fields.size_bits = 8191; }}},
      {pri::OP_MOD_MUL,
       {"size before alignment", pri::ST_SIZE_RANGE,
        [](Job& job) {
          job.fields.size_bits = 0;
          job.fields.in0_addr += 4;
        }}},
      {pri::OP_MOD_MUL,
       {"in0 misaligned", pri::ST_MISALIGNED, [](Job& job) { job.fields.in0_addr += 8; }}},
      {pri::OP_MOD_MUL,
       {"in1 misaligned", pri::ST_MISALIGNED, [](Job& job) { job.fields.in1_addr += 1; }}},
      {pri::OP_MOD_MUL,
       {"in2 misaligned", pri::ST_MISALIGNED, [](Job& job) { job.fields.in2_addr += 15; }}},
      {pri::OP_MOD_MUL,
       {"result misaligned", pri::ST_MISALIGNED, [](Job& job) { job.fields.result_addr += 2; }}},
      {pri::OP_MOD_MUL,
       {"empty input misaligned", pri::ST_MISALIGNED,
        [](Job& job) {
          job.fields.in1_len = 0;
          job.fields.in1_addr = 0x20004;
        }}},
      {pri::OP_MOD_MUL,
       {"alignment before length", pri::ST_MISALIGNED,
        [](Job& job) {
          job.fields.in0_addr += 8;
          job.fields.in2_len = 513;
        }}},
      {pri::OP_MOD_MUL,
       {"in0 513 bytes", pri::ST_OPERAND_LONG,
        [&](Job& job) {
          job.host.write(kIn0Addr, to_bytes(modulus.get(), 513));
          job.fields.in0_len = 513;
        }}},
      {pri::OP_MOD_MUL,
       {"in0 512 bytes", pri::ST_OK,
        [&](Job& job) {
          job.host.write(kIn0Addr, to_bytes(modulus.get(), 512));
          job.fields.in0_len = 512;
        }}},
      {pri::OP_MOD_RED,
       {"MOD_RED in1 1024 bytes", pri::ST_OK,
        [&](Job& job) {
          job.host.write(kIn1Addr, to_bytes(a.get(), 1024));
          job.fields.in1_len = 1024;
        }}},
      {pri::OP_MOD_EXP,
       {"in2 length huge", pri::ST_OPERAND_LONG,
        [](Job& job) { job.fields.in2_len = 0xffffffff; }}},
      {pri::OP_MOD_RED,
       {"MOD_RED in1 1025 bytes", pri::ST_OPERAND_LONG,
        [&](Job& job) {
          job.host.write(kIn1Addr, to_bytes(a.get(), 1025));
          job.fields.in1_len = 1025;
        }}},
      {pri::OP_MOD_INV,
       {"MOD_INV in1 513 bytes", pri::ST_OPERAND_LONG,
        [&](Job& job) {
          job.host.write(kIn1Addr, to_bytes(a.get(), 513));
          job.fields.in1_len = 513;
        }}},
      {pri::OP_MOD_MUL,
       {"length before result length", pri::ST_OPERAND_LONG,
        [](Job& job) {
          job.fields.in1_len = 600;
          job.fields.result_len = 0;
        }}},
      {pri::OP_MOD_MUL,
       {"result one byte short", pri::ST_RESULT_LENGTH,
        [](Job& job) { job.fields.result_len = 127; }}},
      {pri::OP_MOD_MUL,
       {"result length zero", pri::ST_RESULT_LENGTH, [](Job& job) { job.fields.result_len = 0; }}},
      {pri::OP_MOD_MUL,
       {"result length before load", pri::ST_RESULT_LENGTH,
        [](Job& job) {
          job.fields.result_len = 1;
          job.host.add_read_error(kIn0Addr, 16);
        }}},
      {pri::OP_MOD_MUL,
       {"in0 read error", pri::ST_AXI_READ,
        [](Job& job) { job.host.add_read_error(kIn0Addr + 64, 1); }}},
      {pri::OP_MOD_MUL,
       {"in2 read error last beat", pri::ST_AXI_READ,
        [&](Job& job) { job.host.add_read_error(kIn2Addr + b_bytes.size() - 1, 1); }}},
      {pri::OP_MOD_MUL,
       {"read error outranks long value", pri::ST_AXI_READ,
        [&](Job& job) {
          job.host.write(kIn1Addr, minimal_bytes(big.get()));
          job.fields.in1_len = uint32_t(BN_num_bytes(big.get()));
          job.host.add_read_error(kIn1Addr, 1);
        }}},
      {pri::OP_MOD_MUL,
       {"in0 long before in1 read error", pri::ST_OPERAND_LONG,
        [&](Job& job) {
          job.host.write(kIn0Addr, minimal_bytes(big.get()));
          job.fields.in0_len = uint32_t(BN_num_bytes(big.get()));
          job.host.add_read_error(kIn1Addr, 1);
        }}},
      {pri::OP_MOD_MUL,
       {"in1 value too long", pri::ST_OPERAND_LONG,
        [&](Job& job) {
          job.host.write(kIn1Addr, minimal_bytes(big.get()));
          job.fields.in1_len = uint32_t(BN_num_bytes(big.get()));
        }}},
      {pri::OP_MOD_MUL,
       {"error beyond length ignored", pri::ST_OK,
        [&](Job& job) {
          job.host.add_read_error(kIn0Addr + ((n_bytes.size() + 15) & ~size_t(15)), 16);
        }}},
      {pri::OP_MOD_MUL,
       {"zero modulus", pri::ST_ZERO_MODULUS, [](Job& job) { job.fields.in0_len = 0; }}},
      {pri::OP_MOD_MUL,
       {"zero modulus as zero bytes", pri::ST_ZERO_MODULUS,
        [](Job& job) { job.host.write(kIn0Addr, Bytes(128, 0)); }}},
      {pri::OP_MOD_MUL,
       {"even modulus", pri::ST_EVEN_MODULUS,
        [&](Job& job) { job.host.write(kIn0Addr, minimal_bytes(even.get())); }}},
      {pri::OP_MOD_MUL,
       {"even before length", pri::ST_EVEN_MODULUS,
        [&](Job& job) {
          Bn value = bn_word(2);
          job.host.write(kIn0Addr, to_bytes(value.get(), 128));
        }}},
      {pri::OP_MOD_MUL,
       {"short modulus", pri::ST_MODULUS_LENGTH,
        [&](Job& job) { job.host.write(kIn0Addr, to_bytes(shorter.get(), 128)); }}},
      {pri::OP_MOD_MUL,
       {"length before range", pri::ST_MODULUS_LENGTH,
        [&](Job& job) {
          job.host.write(kIn0Addr, to_bytes(shorter.get(), 128));
          job.host.write(kIn1Addr, to_bytes(modulus.get(), a_bytes.size()));
        }}},
      {pri::OP_MOD_MUL,
       {"a equal to N", pri::ST_OPERAND_RANGE,
        [&](Job& job) {
          job.host.write(kIn1Addr, minimal_bytes(equal_n.get()));
          job.fields.in1_len = uint32_t(BN_num_bytes(equal_n.get()));
        }}},
      {pri::OP_MOD_MUL,
       {"b equal to N", pri::ST_OPERAND_RANGE,
        [&](Job& job) {
          job.host.write(kIn2Addr, minimal_bytes(equal_n.get()));
          job.fields.in2_len = uint32_t(BN_num_bytes(equal_n.get()));
        }}},
      {pri::OP_RSA_PUB,
       {"message equal to N", pri::ST_OPERAND_RANGE,
        [&](Job& job) {
          job.host.write(kIn1Addr, minimal_bytes(equal_n.get()));
          job.fields.in1_len = uint32_t(BN_num_bytes(equal_n.get()));
        }}},
      {pri::OP_MOD_EXP,
       {"base above N", pri::ST_OPERAND_RANGE,
        [&](Job& job) {
          Bn value = all_ones(1024);
          job.host.write(kIn1Addr, minimal_bytes(value.get()));
          job.fields.in1_len = 128;
        }}},
      {pri::OP_MOD_INV,
       {"MOD_INV a equal to N", pri::ST_OPERAND_RANGE,
        [&](Job& job) {
          job.host.write(kIn1Addr, minimal_bytes(equal_n.get()));
          job.fields.in1_len = uint32_t(BN_num_bytes(equal_n.get()));
        }}},
      {pri::OP_MOD_EXP,
       {"range before zero exponent", pri::ST_OPERAND_RANGE,
        [&](Job& job) {
          job.host.write(kIn1Addr, minimal_bytes(equal_n.get()));
          job.fields.in1_len = uint32_t(BN_num_bytes(equal_n.get()));
          job.fields.in2_len = 0;
        }}},
      {pri::OP_MOD_EXP,
       {"exponent above N accepted", pri::ST_OK,
        [&](Job& job) {
          Bn value = all_ones(1024);
          job.host.write(kIn2Addr, minimal_bytes(value.get()));
          job.fields.in2_len = 128;
        }}},
      {pri::OP_MOD_RED,
       {"MOD_RED x above N accepted", pri::ST_OK,
        [&](Job& job) {
          Bn value = all_ones(2048);
          job.host.write(kIn1Addr, minimal_bytes(value.get()));
          job.fields.in1_len = 256;
        }}},
      {pri::OP_RSA_PUB,
       {"RSA_PUB zero exponent", pri::ST_ZERO_EXPONENT, [](Job& job) { job.fields.in2_len = 0; }}},
      {pri::OP_MOD_EXP,
       {"MOD_EXP zero exponent bytes", pri::ST_ZERO_EXPONENT,
        [](Job& job) {
          job.host.write(kIn2Addr, Bytes(16, 0));
          job.fields.in2_len = 16;
        }}},
      {pri::OP_MOD_INV,
       {"MOD_INV of zero", pri::ST_NOT_INVERTIBLE, [](Job& job) { job.fields.in1_len = 0; }}},
      {pri::OP_MOD_MUL,
       {"result write error", pri::ST_AXI_WRITE,
        [](Job& job) { job.host.add_write_error(kResultAddr + 100, 1); }}},
      {pri::OP_MOD_RED,
       {"write error after good checks", pri::ST_AXI_WRITE,
        [](Job& job) { job.host.add_write_error(kResultAddr, 16); }}},
      {pri::OP_MOD_MUL,
       {"write error beyond result ignored", pri::ST_OK,
        [](Job& job) { job.host.add_write_error(kResultAddr + 128, 16); }}},
      {pri::OP_MOD_EXP,
       {"input error before write error", pri::ST_ZERO_EXPONENT,
        [](Job& job) {
          job.fields.in2_len = 0;
          job.host.add_write_error(kResultAddr, 16);
        }}},
  };

  pri::Model model;
  for (auto& entry : cases) {
    Job job = base(entry.first);
    entry.second.mutate(job);
    pri::Expected got = run(model, job, 5, 77);
    bool ok = got.status == entry.second.status && got.ring == 5 && got.index == 77 &&
              got.tag == job.fields.tag &&
              got.result_written == (entry.second.status == pri::ST_OK) &&
              got.fault == (entry.second.status >= 0x40) &&
              got.result_zeroed == (entry.second.status == pri::ST_AXI_WRITE);
    expect(ok, entry.second.name + ": want " + pri::status_name(entry.second.status) + ", got " +
                   pri::status_name(got.status) + " (" + got.note + ")");
  }

  // Aborted job keeps its tag and writes nothing
  Job aborted = base(pri::OP_MOD_EXP);
  auto aborted_desc = pri::Model::encode(aborted.fields);
  pri::Expected cancelled =
      pri::Model::predict_cancelled(2, 40, aborted_desc.data(), pri::ST_ABORTED);
  expect(cancelled.status == pri::ST_ABORTED && cancelled.tag == aborted.fields.tag &&
             cancelled.ring == 2 && cancelled.index == 40 && cancelled.fault &&
             !cancelled.result_written,
         "aborted job");

  // Descriptor read error
  pri::Expected desc_error = pri::Model::predict_desc_read_error(3, 9);
  expect(desc_error.status == pri::ST_AXI_READ && desc_error.tag == 0 && desc_error.ring == 3 &&
             desc_error.index == 9 && desc_error.fault && !desc_error.result_written,
         "descriptor read error");
}

// =============================================================================
// Key slots and registers
// =============================================================================

uint64_t key_header(uint8_t type, unsigned size_bits, unsigned curve, unsigned words) {
  return uint64_t(type) | (uint64_t(size_bits) << 8) | (uint64_t(curve) << 24) |
         (uint64_t(words) << 32);
}

std::vector<uint64_t> key_beats(uint64_t header, unsigned data_words) {
  std::vector<uint64_t> beats{header};
  for (unsigned i = 0; i < data_words; ++i) beats.push_back(g_random());
  return beats;
}

void test_keys() {
  pri::Model model;

  // Valid loads of every type
  struct KeyCase {
    std::string name;
    uint8_t type;
    unsigned size;
    unsigned curve;
    unsigned words;
  };
  std::vector<KeyCase> valid = {
      {"RSA_CRT 1024", pri::KEY_RSA_CRT, 1024, 0, 5 * 8 + 16 + 1},
      {"RSA_CRT 1025", pri::KEY_RSA_CRT, 1025, 0, 5 * 9 + 17 + 1},
      {"RSA_CRT 2048", pri::KEY_RSA_CRT, 2048, 0, 5 * 16 + 32 + 1},
      {"RSA_CRT 4096", pri::KEY_RSA_CRT, 4096, 0, 225},
      {"DH 1024", pri::KEY_DH, 1024, 0, 32},
      {"DH 3000", pri::KEY_DH, 3000, 0, 94},
      {"ECC P-256", pri::KEY_ECC, 0, 0, 4},
      {"ECC P-384", pri::KEY_ECC, 0, 1, 6},
      {"ECC P-521", pri::KEY_ECC, 0, 2, 9},
      {"X25519", pri::KEY_X25519, 0, 3, 4},
  };
  unsigned slot = 0;
  for (const KeyCase& key : valid) {
    auto beats = key_beats(key_header(key.type, key.size, key.curve, key.words), key.words);
    bool loaded = model.key_load(slot, beats);
    expect(loaded && model.slot_loaded(slot) && model.slot(slot).key_type == key.type &&
               model.slot(slot).data.size() == key.words,
           "key load " + key.name);
    ++slot;
  }
  expect(model.slot_status() == 0x03ff, "SLOT_STATUS after ten loads");

  // Invalid loads leave the slot empty, even one that was loaded
  std::vector<std::pair<std::string, std::vector<uint64_t>>> invalid = {
      {"type 0", key_beats(key_header(0, 1024, 0, 32), 32)},
      {"type 5", key_beats(key_header(5, 1024, 0, 32), 32)},
      {"RSA size 1023", key_beats(key_header(pri::KEY_RSA_CRT, 1023, 0, 57), 57)},
      {"DH size 4097", key_beats(key_header(pri::KEY_DH, 4097, 0, 130), 130)},
      {"RSA with curve", key_beats(key_header(pri::KEY_RSA_CRT, 1024, 1, 57), 57)},
      {"ECC curve 3", key_beats(key_header(pri::KEY_ECC, 0, 3, 4), 4)},
      {"ECC with size", key_beats(key_header(pri::KEY_ECC, 256, 0, 4), 4)},
      {"X25519 curve 0", key_beats(key_header(pri::KEY_X25519, 0, 0, 4), 4)},
      {"words too few", key_beats(key_header(pri::KEY_DH, 1024, 0, 31), 31)},
      {"words too many", key_beats(key_header(pri::KEY_DH, 1024, 0, 33), 33)},
      {"beats short of header", key_beats(key_header(pri::KEY_DH, 1024, 0, 32), 31)},
      {"beats beyond header", key_beats(key_header(pri::KEY_DH, 1024, 0, 32), 33)},
      {"reserved 23:21", key_beats(key_header(pri::KEY_DH, 1024, 0, 32) | (1ull << 22), 32)},
      {"reserved 31:28", key_beats(key_header(pri::KEY_DH, 1024, 0, 32) | (1ull << 30), 32)},
      {"reserved 63:40", key_beats(key_header(pri::KEY_DH, 1024, 0, 32) | (1ull << 63), 32)},
      {"header only", {key_header(pri::KEY_X25519, 0, 3, 4)}},
  };
  for (auto& entry : invalid) {
    bool loaded = model.key_load(4, entry.second);
    expect(!loaded && !model.slot_loaded(4), "key load rejects " + entry.first);
  }
  expect(model.slot_status() == 0x03ef, "failed load empties its slot");

  // SLOT_CLEAR and grants through the register mirror
  model.write_reg(0x024, 0x0011);
  expect(model.slot_status() == 0x03ee, "SLOT_CLEAR bits 0 and 4");
  model.write_reg(0x040 + 4 * 7, 0x1a5);
  expect(model.slot_grant(7) == 0xa5, "SLOT_GRANT keeps bits 7:0");
  model.write_reg(0x01c, 0xff);
  expect(model.width_reg() == 7, "WIDTH keeps bits 2:0");
  model.reset();
  expect(model.slot_status() == 0 && model.slot_grant(7) == 0 && model.width_reg() == 6,
         "reset state");
}

// Widths worked by hand from the window budget: (8 + 2^(w-1)) * pad4(s) <= 1024
void test_widths() {
  for (unsigned words = 3; words <= 64; ++words) {
    unsigned want = words <= 24 ? 6 : words <= 40 ? 5 : 4;
    expect(pri::Model::max_width(words) == want, "max_width s=" + std::to_string(words));
  }
  pri::Model model;
  model.write_reg(0x01c, 0);
  expect(model.effective_width(1024) == 2, "WIDTH 0 clamps to 2");
  model.write_reg(0x01c, 7);
  expect(model.effective_width(1024) == 6 && model.effective_width(2048) == 5 &&
             model.effective_width(4096) == 4,
         "WIDTH 7 clamps to 6 and to the size limit");
  model.write_reg(0x01c, 3);
  expect(model.effective_width(4096) == 3, "WIDTH 3 below every limit");

  // Limit by exponent length, from the product count of the table and the
  // windows: a row's width is taken once 2^(w-1) + b / (w + 1) is no more
  // than the same count at w - 1, compared in whole numbers
  for (unsigned bits = 0; bits <= 4096; ++bits) {
    unsigned want = 2;
    for (unsigned w = 3; w <= 6; ++w) {
      unsigned wider = (1u << (w - 1)) * w * (w + 1) + bits * w;
      unsigned narrower = (1u << (w - 2)) * w * (w + 1) + bits * (w + 1);
      if (wider <= narrower) want = w;
    }
    expect(pri::Model::exponent_width(bits) == want, "exponent_width b=" + std::to_string(bits));
  }
  model.write_reg(0x01c, 6);
  expect(model.job_width(2048, 17) == 2 && model.job_width(1024, 17) == 2,
         "e = 65537 takes width 2 at WIDTH 6");
  expect(model.job_width(1024, 1024) == 6 && model.job_width(2048, 2048) == 5 &&
             model.job_width(4096, 4096) == 4,
         "full-length exponents keep the size limit");
  expect(model.job_width(1024, 160) == 4 && model.job_width(1024, 672) == 6,
         "160-bit exponent takes width 4, 672 bits width 6");
  model.write_reg(0x01c, 3);
  expect(model.job_width(1024, 1024) == 3 && model.job_width(1024, 23) == 2,
         "WIDTH 3 limited to 2 by a 23-bit exponent only");

  // Exponent scanned: e, or N - 2 for MOD_INV, one bit shorter than N only
  // for N = 2^(k - 1) + 1
  Bytes n240(30, 0);
  n240[0] = 0x80;
  n240[29] = 0x01;
  Bytes n240_other = n240;
  n240_other[29] = 0x03;
  Bytes e65537 = {0x01, 0x00, 0x01};
  expect(pri::Model::scanned_bits(pri::OP_RSA_PUB, n240, e65537) == 17 &&
             pri::Model::scanned_bits(pri::OP_MOD_EXP, n240, e65537) == 17,
         "e = 65537 scans 17 bits");
  expect(pri::Model::scanned_bits(pri::OP_MOD_INV, n240, {}) == 239,
         "MOD_INV with N = 2^239 + 1 scans 239 bits");
  expect(pri::Model::scanned_bits(pri::OP_MOD_INV, n240_other, {}) == 240,
         "MOD_INV with N = 2^239 + 3 scans 240 bits");
  model.write_reg(0x01c, 6);
  expect(model.job_width(240, pri::Model::scanned_bits(pri::OP_MOD_INV, n240, {})) == 4 &&
             model.job_width(240, pri::Model::scanned_bits(pri::OP_MOD_INV, n240_other, {})) == 5,
         "MOD_INV at 240 bits takes width 4 or 5 by the length of N - 2");
}

// =============================================================================
// Check order, pair by pair
// =============================================================================

// Defects listed in the specification's check order. Each pair of defects on
// one descriptor must report the earlier one, unless both touch one field.
struct OrderedDefect {
  const char* name;
  uint8_t status;
  const char* field;
  std::function<void(Job&)> apply;
};

void test_check_order() {
  unsigned size = 1024;
  Bn modulus = random_bits(size, true);
  Bn base = random_below(modulus.get());
  Bn exponent = random_bits(size - 3, true);
  Bn even = bn_copy(modulus.get());
  BN_sub_word(even.get(), 1);
  Bn shorter = random_bits(size - 5, true);
  Bn long_exponent = random_bits(size + 1, true);
  Bytes n_bytes = minimal_bytes(modulus.get());
  Bytes e_bytes = minimal_bytes(exponent.get());

  auto put = [](Job& job, unsigned input, uint64_t addr, const Bytes& bytes) {
    job.host.write(addr, bytes);
    if (input == 0) job.fields.in0_len = uint32_t(bytes.size());
    if (input == 1) job.fields.in1_len = uint32_t(bytes.size());
    if (input == 2) job.fields.in2_len = uint32_t(bytes.size());
  };

  std::vector<OrderedDefect> defects = {
      {"reserved", pri::ST_RESERVED_BITS, "reserved", [](Job& job) { job.fields.reserved0 = 2; }},
      {"opcode", pri::ST_BAD_OPCODE, "opcode", [](Job& job) { job.fields.opcode = 0x30; }},
      {"curve", pri::ST_RESERVED_BITS, "curve", [](Job& job) { job.fields.curve = 2; }},
      {"size", pri::ST_SIZE_RANGE, "size", [](Job& job) { job.fields.size_bits = 8000; }},
      {"alignment", pri::ST_MISALIGNED, "in1 address", [](Job& job) { job.fields.in1_addr += 8; }},
      {"length", pri::ST_OPERAND_LONG, "in2",
       [&](Job& job) { put(job, 2, kIn2Addr, to_bytes(exponent.get(), 600)); }},
      {"result length", pri::ST_RESULT_LENGTH, "result length",
       [](Job& job) { job.fields.result_len = 10; }},
      {"in0 read", pri::ST_AXI_READ, "in0 error",
       [](Job& job) { job.host.add_read_error(kIn0Addr, 1); }},
      {"in2 value", pri::ST_OPERAND_LONG, "in2",
       [&](Job& job) { put(job, 2, kIn2Addr, minimal_bytes(long_exponent.get())); }},
      {"zero modulus", pri::ST_ZERO_MODULUS, "in0",
       [&](Job& job) { put(job, 0, kIn0Addr, Bytes(n_bytes.size(), 0)); }},
      {"even modulus", pri::ST_EVEN_MODULUS, "in0",
       [&](Job& job) { put(job, 0, kIn0Addr, minimal_bytes(even.get())); }},
      {"modulus length", pri::ST_MODULUS_LENGTH, "in0",
       [&](Job& job) { put(job, 0, kIn0Addr, to_bytes(shorter.get(), n_bytes.size())); }},
      {"operand range", pri::ST_OPERAND_RANGE, "in1",
       [&](Job& job) { put(job, 1, kIn1Addr, n_bytes); }},
      {"zero exponent", pri::ST_ZERO_EXPONENT, "in2",
       [&](Job& job) { put(job, 2, kIn2Addr, Bytes(8, 0)); }},
      {"write", pri::ST_AXI_WRITE, "write error",
       [](Job& job) { job.host.add_write_error(kResultAddr, 16); }},
  };

  pri::Model model;
  unsigned pairs = 0;
  for (size_t first = 0; first < defects.size(); ++first) {
    Job alone = make_job(pri::OP_MOD_EXP, size, n_bytes, minimal_bytes(base.get()), e_bytes);
    defects[first].apply(alone);
    pri::Expected single = run(model, alone);
    expect(single.status == defects[first].status,
           std::string("order: ") + defects[first].name + " alone gives " +
               pri::status_name(single.status));

    for (size_t second = first + 1; second < defects.size(); ++second) {
      if (std::string(defects[first].field) == defects[second].field) continue;
      for (bool reversed : {false, true}) {
        Job job = make_job(pri::OP_MOD_EXP, size, n_bytes, minimal_bytes(base.get()), e_bytes);
        defects[reversed ? second : first].apply(job);
        defects[reversed ? first : second].apply(job);
        pri::Expected got = run(model, job);
        expect(got.status == defects[first].status,
               std::string("order: ") + defects[first].name + " with " + defects[second].name +
                   " gives " + pri::status_name(got.status));
        ++pairs;
      }
    }
  }
  std::printf("check order: %zu defects, %u ordered pairs\n", defects.size(), pairs);
}

// =============================================================================
// Malformed-input corpus
// =============================================================================

void check_corpus(const pri::CorpusConfig& config, unsigned minimum) {
  pri::Model model;
  if (config.private_ops) {
    for (const pri::CorpusSlot& slot : pri::corpus_slots(config)) {
      bool loaded = model.key_load(slot.slot, slot.beats);
      expect(loaded, "corpus key for slot " + std::to_string(slot.slot));
      model.write_reg(0x040 + 4 * slot.slot, slot.grant);
    }
  }
  std::vector<pri::CorpusCase> corpus = pri::make_corpus(config, model);
  std::printf("corpus %s: %zu cases\n", config.seed_name.c_str(), corpus.size());
  expect(corpus.size() >= config.count, "corpus holds every case asked for");

  std::map<uint8_t, unsigned> seen;
  std::map<uint8_t, unsigned> combination_seen;
  for (const pri::CorpusCase& entry : corpus) {
    ++seen[entry.status];
    expect(entry.status != pri::ST_OK, entry.name + " is not malformed");
    bool listed = false;
    for (uint8_t code : entry.defect_codes) listed = listed || code == entry.status;
    expect(listed, entry.name + " (" + entry.error_class + ") status " +
                       pri::status_name(entry.status) + " is none of its defects");
    if (entry.intended != pri::ST_OK) {
      expect(entry.status == entry.intended, entry.name + ": want " +
                                                 pri::status_name(entry.intended) + ", got " +
                                                 pri::status_name(entry.status));
    } else {
      ++combination_seen[entry.status];
    }
    pri::Expected again = entry.predict(model, 6, 1234);
    expect(again.status == entry.status && again.ring == 6 && again.index == 1234 &&
               !again.result_written,
           entry.name + " prediction repeats");
  }
  unsigned private_cases = 0;
  for (const pri::CorpusCase& entry : corpus) {
    uint8_t opcode = entry.desc[0];
    if (opcode == pri::OP_RSA_CRT || opcode == pri::OP_DH) ++private_cases;
  }
  if (config.private_ops)
    expect(private_cases >= config.count / 4, "a quarter of the cases are RSA_CRT or DH");
  for (uint8_t code : pri::corpus_codes(config))
    expect(seen[code] >= minimum, std::string("corpus covers ") + pri::status_name(code));
  expect(combination_seen.size() >= 8, "combinations end on at least eight different checks");

  for (auto& [code, count] : seen)
    std::printf("  %-16s %5u (combinations %u)\n", pri::status_name(code), count,
                combination_seen[code]);

  // Same seed name, same corpus
  std::vector<pri::CorpusCase> repeat = pri::make_corpus(config, model);
  bool same = repeat.size() == corpus.size();
  for (size_t i = 0; same && i < corpus.size(); ++i)
    same = repeat[i].desc == corpus[i].desc && repeat[i].status == corpus[i].status;
  expect(same, "corpus is reproducible from its seed name");
}

void test_corpus() {
  pri::CorpusConfig config;
  check_corpus(config, 50);
  config.seed_name = "primrose-corpus-private";
  config.count = 1000;
  config.private_ops = true;
  check_corpus(config, 15);
  config.seed_name = "primrose-corpus-extended";
  config.count = 12000;
  config.private_compute = true;
  check_corpus(config, 50);
}


// =============================================================================
// RSA_CRT against OpenSSL RSA, DH against BN_mod_exp
// =============================================================================

struct CrtKey {
  unsigned size = 0;
  Bn p, q, dp, dq, qinv, n, e, d;
};

// p and q of half the size each, product of exactly `size` bits
CrtKey make_crt_key(unsigned size, BN_CTX* ctx, bool p_below_q) {
  CrtKey key;
  key.size = size;
  do {
    key.p = seeded_prime((size + 1) / 2, ctx);
    key.q = seeded_prime(size / 2, ctx);
    key.n = bn_new();
    BN_mul(key.n.get(), key.p.get(), key.q.get(), ctx);
  } while (unsigned(BN_num_bits(key.n.get())) != size ||
           BN_cmp(key.p.get(), key.q.get()) == (p_below_q ? 1 : -1));
  key.e = bn_word(65537);
  Bn p1 = bn_copy(key.p.get()), q1 = bn_copy(key.q.get()), phi = bn_new();
  BN_sub_word(p1.get(), 1);
  BN_sub_word(q1.get(), 1);
  BN_mul(phi.get(), p1.get(), q1.get(), ctx);
  key.d = Bn(BN_mod_inverse(nullptr, key.e.get(), phi.get(), ctx));
  key.dp = bn_new();
  key.dq = bn_new();
  BN_nnmod(key.dp.get(), key.d.get(), p1.get(), ctx);
  BN_nnmod(key.dq.get(), key.d.get(), q1.get(), ctx);
  key.qinv = Bn(BN_mod_inverse(nullptr, key.q.get(), key.p.get(), ctx));
  return key;
}

// Value as `words` little-endian words
std::vector<uint64_t> to_words(const BIGNUM* value, unsigned words) {
  Bytes bytes = to_bytes(value, 8 * words);
  std::vector<uint64_t> out(words, 0);
  for (unsigned word = 0; word < words; ++word)
    for (unsigned byte = 0; byte < 8; ++byte)
      out[word] |= uint64_t(bytes[8 * (words - 1 - word) + 7 - byte]) << (8 * byte);
  return out;
}

std::vector<uint64_t> crt_beats(const CrtKey& key) {
  unsigned sn = (key.size + 63) / 64;
  unsigned sp = ((key.size + 1) / 2 + 63) / 64;
  std::vector<uint64_t> beats{key_header(pri::KEY_RSA_CRT, key.size, 0, 5 * sp + sn + 1)};
  for (const BIGNUM* part : {key.p.get(), key.q.get(), key.dp.get(), key.dq.get(), key.qinv.get()}) {
    auto words = to_words(part, sp);
    beats.insert(beats.end(), words.begin(), words.end());
  }
  auto n = to_words(key.n.get(), sn);
  beats.insert(beats.end(), n.begin(), n.end());
  beats.push_back(to_words(key.e.get(), 1)[0]);
  return beats;
}

std::vector<uint64_t> dh_key_beats(unsigned size, const BIGNUM* p, const BIGNUM* x) {
  unsigned sn = (size + 63) / 64;
  std::vector<uint64_t> beats{key_header(pri::KEY_DH, size, 0, 2 * sn)};
  for (const BIGNUM* part : {p, x}) {
    auto words = to_words(part, sn);
    beats.insert(beats.end(), words.begin(), words.end());
  }
  return beats;
}

// m^d mod N by the private-key code of OpenSSL, without padding
bool openssl_rsa_private(const CrtKey& key, const Bytes& message, Bytes& output) {
  OSSL_PARAM_BLD* builder = OSSL_PARAM_BLD_new();
  OSSL_PARAM_BLD_push_BN(builder, OSSL_PKEY_PARAM_RSA_N, key.n.get());
  OSSL_PARAM_BLD_push_BN(builder, OSSL_PKEY_PARAM_RSA_E, key.e.get());
  OSSL_PARAM_BLD_push_BN(builder, OSSL_PKEY_PARAM_RSA_D, key.d.get());
  OSSL_PARAM_BLD_push_BN(builder, OSSL_PKEY_PARAM_RSA_FACTOR1, key.p.get());
  OSSL_PARAM_BLD_push_BN(builder, OSSL_PKEY_PARAM_RSA_FACTOR2, key.q.get());
  OSSL_PARAM_BLD_push_BN(builder, OSSL_PKEY_PARAM_RSA_EXPONENT1, key.dp.get());
  OSSL_PARAM_BLD_push_BN(builder, OSSL_PKEY_PARAM_RSA_EXPONENT2, key.dq.get());
  OSSL_PARAM_BLD_push_BN(builder, OSSL_PKEY_PARAM_RSA_COEFFICIENT1, key.qinv.get());
  OSSL_PARAM* params = OSSL_PARAM_BLD_to_param(builder);
  OSSL_PARAM_BLD_free(builder);

  std::unique_ptr<EVP_PKEY_CTX, PkeyCtxFree> from(
      EVP_PKEY_CTX_new_from_name(nullptr, "RSA", nullptr));
  EVP_PKEY* raw_key = nullptr;
  bool ok = from && EVP_PKEY_fromdata_init(from.get()) == 1 &&
            EVP_PKEY_fromdata(from.get(), &raw_key, EVP_PKEY_KEYPAIR, params) == 1;
  OSSL_PARAM_free(params);
  std::unique_ptr<EVP_PKEY, PkeyFree> pkey(raw_key);
  if (!ok) return false;

  std::unique_ptr<EVP_PKEY_CTX, PkeyCtxFree> ctx(EVP_PKEY_CTX_new(pkey.get(), nullptr));
  size_t length = 0;
  if (!ctx || EVP_PKEY_decrypt_init(ctx.get()) != 1 ||
      EVP_PKEY_CTX_set_rsa_padding(ctx.get(), RSA_NO_PADDING) != 1 ||
      EVP_PKEY_decrypt(ctx.get(), nullptr, &length, message.data(), message.size()) != 1)
    return false;
  output.assign(length, 0);
  if (EVP_PKEY_decrypt(ctx.get(), output.data(), &length, message.data(), message.size()) != 1)
    return false;
  output.resize(length);
  return true;
}

Job make_private_job(uint8_t opcode, unsigned size, unsigned slot, const Bytes& in0) {
  Job job;
  job.fields.opcode = opcode;
  job.fields.slot = uint8_t(slot);
  job.fields.size_bits = uint16_t(size);
  job.fields.tag = uint32_t(g_random());
  job.fields.in0_addr = kIn0Addr;
  job.fields.in0_len = uint32_t(in0.size());
  job.fields.result_addr = kResultAddr;
  job.fields.result_len = (size + 7) / 8;
  job.host.write(kIn0Addr, in0);
  return job;
}

void test_private_results(BN_CTX* ctx) {
  unsigned checked = 0;
  for (unsigned size : {1024u, 1152u, 2048u, 3072u, 4096u}) {
    for (bool p_below_q : {false, true}) {
      if (p_below_q && size > 2048) continue;
      CrtKey key = make_crt_key(size, ctx, p_below_q);
      pri::Model model;
      expect(model.key_load(3, crt_beats(key)), "RSA_CRT key load " + std::to_string(size));
      model.write_reg(0x040 + 4 * 3, 0x10);

      Bn top = bn_copy(key.n.get());
      BN_sub_word(top.get(), 1);
      std::vector<Bn> messages;
      messages.push_back(bn_word(0));
      messages.push_back(bn_word(1));
      messages.push_back(bn_copy(top.get()));
      messages.push_back(random_below(key.n.get()));
      messages.push_back(random_below(key.n.get()));
      for (const Bn& message : messages) {
        Bytes padded = to_bytes(message.get(), (size + 7) / 8);
        Bytes want;
        bool reference_ok = openssl_rsa_private(key, padded, want);
        expect(reference_ok, "OpenSSL RSA private operation at " + std::to_string(size));
        if (!reference_ok) continue;
        Job job = make_private_job(pri::OP_RSA_CRT, size, 3, minimal_bytes(message.get()));
        pri::Expected got = run(model, job, 4, 7);
        expect(got.status == pri::ST_OK && got.result_written && got.result == want,
               "RSA_CRT " + std::to_string(size) + (p_below_q ? " p<q" : " p>q") + " m=" +
                   hex(message.get()).substr(0, 16) + " status " + pri::status_name(got.status));
        ++checked;
      }
    }

    // DH against BN_mod_exp
    Bn prime = seeded_prime(size, ctx);
    Bn secret = random_below(prime.get());
    pri::Model model;
    expect(model.key_load(9, dh_key_beats(size, prime.get(), secret.get())),
           "DH key load " + std::to_string(size));
    model.write_reg(0x040 + 4 * 9, 0x01);
    Bn top = bn_copy(prime.get());
    BN_sub_word(top.get(), 1);
    std::vector<Bn> bases;
    bases.push_back(bn_word(0));
    bases.push_back(bn_word(1));
    bases.push_back(bn_word(2));
    bases.push_back(bn_copy(top.get()));
    bases.push_back(random_below(prime.get()));
    for (const Bn& base : bases) {
      Bn want = bn_new();
      BN_mod_exp(want.get(), base.get(), secret.get(), prime.get(), ctx);
      Job job = make_private_job(pri::OP_DH, size, 9, minimal_bytes(base.get()));
      pri::Expected got = run(model, job, 0, 1);
      expect(same_value(got, want.get(), size),
             "DH " + std::to_string(size) + " g=" + hex(base.get()).substr(0, 16) + " status " +
                 pri::status_name(got.status));
      ++checked;
    }
  }
  std::printf("private-key results: %u checked against OpenSSL\n", checked);
}

// Every code of the private-key operations, and their order
void test_private_checks(BN_CTX* ctx) {
  const unsigned size = 1024;
  const unsigned sp = 8;
  const unsigned sn = 16;
  CrtKey key = make_crt_key(size, ctx, false);
  std::vector<uint64_t> good = crt_beats(key);
  Bn prime = seeded_prime(size, ctx);
  Bn secret = random_below(prime.get());
  std::vector<uint64_t> dh_good = dh_key_beats(size, prime.get(), secret.get());

  // Slot words of one component replaced
  auto spoilt = [](std::vector<uint64_t> beats, unsigned offset, unsigned words,
                   const std::function<void(std::vector<uint64_t>&)>& change) {
    std::vector<uint64_t> part(beats.begin() + 1 + offset, beats.begin() + 1 + offset + words);
    change(part);
    std::copy(part.begin(), part.end(), beats.begin() + 1 + offset);
    return beats;
  };
  auto zero = [](std::vector<uint64_t>& words) { std::fill(words.begin(), words.end(), 0); };
  auto even = [](std::vector<uint64_t>& words) { words[0] &= ~1ull; };
  auto shorten = [](std::vector<uint64_t>& words) { words.back() >>= 1; };
  auto bump = [](std::vector<uint64_t>& words) { words[0] += 2; };

  struct KeyCase {
    const char* name;
    uint8_t opcode;
    std::vector<uint64_t> beats;
    uint8_t status;
  };
  std::vector<KeyCase> cases = {
      {"p zero", pri::OP_RSA_CRT, spoilt(good, 0, sp, zero), pri::ST_ZERO_MODULUS},
      {"q zero", pri::OP_RSA_CRT, spoilt(good, sp, sp, zero), pri::ST_ZERO_MODULUS},
      {"N zero", pri::OP_RSA_CRT, spoilt(good, 5 * sp, sn, zero), pri::ST_ZERO_MODULUS},
      {"p even", pri::OP_RSA_CRT, spoilt(good, 0, sp, even), pri::ST_EVEN_MODULUS},
      {"q even", pri::OP_RSA_CRT, spoilt(good, sp, sp, even), pri::ST_EVEN_MODULUS},
      {"N even", pri::OP_RSA_CRT, spoilt(good, 5 * sp, sn, even), pri::ST_EVEN_MODULUS},
      {"N short", pri::OP_RSA_CRT, spoilt(good, 5 * sp, sn, shorten), pri::ST_MODULUS_LENGTH},
      {"dp zero", pri::OP_RSA_CRT, spoilt(good, 2 * sp, sp, zero), pri::ST_ZERO_EXPONENT},
      {"dq zero", pri::OP_RSA_CRT, spoilt(good, 3 * sp, sp, zero), pri::ST_ZERO_EXPONENT},
      {"e zero", pri::OP_RSA_CRT, spoilt(good, 5 * sp + sn, 1, zero), pri::ST_ZERO_EXPONENT},
      {"qinv wrong", pri::OP_RSA_CRT, spoilt(good, 4 * sp, sp, bump), pri::ST_VERIFY_FAIL},
      {"N not p q", pri::OP_RSA_CRT, spoilt(good, 5 * sp, sn, bump), pri::ST_VERIFY_FAIL},
      {"dp wrong", pri::OP_RSA_CRT, spoilt(good, 2 * sp, sp, bump), pri::ST_VERIFY_FAIL},
      {"p zero and N short", pri::OP_RSA_CRT,
       spoilt(spoilt(good, 0, sp, zero), 5 * sp, sn, shorten), pri::ST_ZERO_MODULUS},
      {"q even and dp zero", pri::OP_RSA_CRT,
       spoilt(spoilt(good, sp, sp, even), 2 * sp, sp, zero), pri::ST_EVEN_MODULUS},
      {"N short and e zero", pri::OP_RSA_CRT,
       spoilt(spoilt(good, 5 * sp, sn, shorten), 5 * sp + sn, 1, zero), pri::ST_MODULUS_LENGTH},
      {"DH p zero", pri::OP_DH, spoilt(dh_good, 0, sn, zero), pri::ST_ZERO_MODULUS},
      {"DH p even", pri::OP_DH, spoilt(dh_good, 0, sn, even), pri::ST_EVEN_MODULUS},
      {"DH p short", pri::OP_DH, spoilt(dh_good, 0, sn, shorten), pri::ST_MODULUS_LENGTH},
      {"DH x zero", pri::OP_DH, spoilt(dh_good, sn, sn, zero), pri::ST_ZERO_EXPONENT},
      {"DH p even and x zero", pri::OP_DH, spoilt(spoilt(dh_good, 0, sn, even), sn, sn, zero),
       pri::ST_EVEN_MODULUS},
  };
  Bn message = random_below(key.n.get());
  Bn base = random_below(prime.get());
  for (const KeyCase& entry : cases) {
    pri::Model model;
    model.key_load(2, entry.beats);
    model.write_reg(0x040 + 4 * 2, 0xff);
    const BIGNUM* input = entry.opcode == pri::OP_RSA_CRT ? message.get() : base.get();
    pri::Expected got = run(model, make_private_job(entry.opcode, size, 2, minimal_bytes(input)));
    expect(got.status == entry.status && !got.result_written,
           std::string("private check ") + entry.name + " gives " + pri::status_name(got.status));
  }

  // m of 0 and 1 opens under any key with nonzero exponents
  {
    pri::Model model;
    model.key_load(2, spoilt(good, 4 * sp, sp, bump));
    model.write_reg(0x040 + 4 * 2, 0xff);
    for (uint64_t small : {0ull, 1ull}) {
      pri::Expected got =
          run(model, make_private_job(pri::OP_RSA_CRT, size, 2, minimal_bytes(bn_word(small).get())));
      expect(got.status == pri::ST_OK && got.result_written &&
                 got.result == to_bytes(bn_word(small).get(), size / 8),
             "RSA_CRT m=" + std::to_string(small) + " with a wrong qinv");
    }
  }

  // Check order over one job: each defect alone, then every pair that
  // touches different fields must report the earlier one
  struct Defect {
    const char* name;
    uint8_t status;
    const char* field;
    std::function<void(Job&, pri::Model&)> apply;
  };
  Bytes m_bytes = minimal_bytes(message.get());
  Bytes n_bytes = minimal_bytes(key.n.get());
  Bytes long_m = minimal_bytes(random_bits(size + 1, false).get());
  auto load = [&](pri::Model& model, const std::vector<uint64_t>& beats) {
    model.key_load(5, beats);
  };
  std::vector<Defect> defects = {
      {"reserved", pri::ST_RESERVED_BITS, "reserved",
       [](Job& job, pri::Model&) { job.fields.in1_len = 16; }},
      {"size", pri::ST_SIZE_RANGE, "size", [](Job& job, pri::Model&) { job.fields.size_bits = 1000; }},
      {"alignment", pri::ST_MISALIGNED, "in0 address",
       [](Job& job, pri::Model&) { job.fields.in0_addr += 4; }},
      {"length", pri::ST_OPERAND_LONG, "in0",
       [&](Job& job, pri::Model&) {
         Bytes padded = to_bytes(message.get(), 513);
         job.host.write(kIn0Addr, padded);
         job.fields.in0_len = 513;
       }},
      {"result length", pri::ST_RESULT_LENGTH, "result length",
       [](Job& job, pri::Model&) { job.fields.result_len = 127; }},
      {"slot empty", pri::ST_SLOT_EMPTY, "slot",
       [](Job&, pri::Model& model) { model.write_reg(0x024, 1u << 5); }},
      {"slot ungranted", pri::ST_SLOT_UNGRANTED, "grant",
       [](Job&, pri::Model& model) { model.write_reg(0x040 + 4 * 5, 0xfe); }},
      {"slot type", pri::ST_SLOT_TYPE, "slot",
       [&](Job&, pri::Model& model) { load(model, dh_good); }},
      {"in0 read", pri::ST_AXI_READ, "in0 error",
       [](Job& job, pri::Model&) { job.host.add_read_error(kIn0Addr, 1); }},
      {"in0 value", pri::ST_OPERAND_LONG, "in0",
       [&](Job& job, pri::Model&) {
         job.host.write(kIn0Addr, long_m);
         job.fields.in0_len = uint32_t(long_m.size());
       }},
      {"entropy", pri::ST_ENTROPY, "entropy",
       [](Job&, pri::Model& model) { model.set_entropy_fail(true); }},
      {"zero modulus", pri::ST_ZERO_MODULUS, "slot",
       [&](Job&, pri::Model& model) { load(model, spoilt(good, sp, sp, zero)); }},
      {"even modulus", pri::ST_EVEN_MODULUS, "slot",
       [&](Job&, pri::Model& model) { load(model, spoilt(good, 0, sp, even)); }},
      {"modulus length", pri::ST_MODULUS_LENGTH, "slot",
       [&](Job&, pri::Model& model) { load(model, spoilt(good, 5 * sp, sn, shorten)); }},
      {"operand range", pri::ST_OPERAND_RANGE, "in0",
       [&](Job& job, pri::Model&) {
         job.host.write(kIn0Addr, n_bytes);
         job.fields.in0_len = uint32_t(n_bytes.size());
       }},
      {"zero exponent", pri::ST_ZERO_EXPONENT, "slot",
       [&](Job&, pri::Model& model) { load(model, spoilt(good, 3 * sp, sp, zero)); }},
      {"verify", pri::ST_VERIFY_FAIL, "slot",
       [&](Job&, pri::Model& model) { load(model, spoilt(good, 4 * sp, sp, bump)); }},
      {"write", pri::ST_AXI_WRITE, "write error",
       [](Job& job, pri::Model&) { job.host.add_write_error(kResultAddr + 64, 16); }},
  };
  auto fresh = [&](pri::Model& model) {
    model.reset();
    load(model, good);
    model.write_reg(0x040 + 4 * 5, 0xff);
    return make_private_job(pri::OP_RSA_CRT, size, 5, m_bytes);
  };
  unsigned pairs = 0;
  for (size_t first = 0; first < defects.size(); ++first) {
    pri::Model model;
    Job alone = fresh(model);
    defects[first].apply(alone, model);
    pri::Expected single = run(model, alone);
    expect(single.status == defects[first].status,
           std::string("private order: ") + defects[first].name + " alone gives " +
               pri::status_name(single.status));
    for (size_t second = first + 1; second < defects.size(); ++second) {
      if (std::string(defects[first].field) == defects[second].field) continue;
      for (bool reversed : {false, true}) {
        Job job = fresh(model);
        defects[reversed ? second : first].apply(job, model);
        defects[reversed ? first : second].apply(job, model);
        pri::Expected got = run(model, job);
        expect(got.status == defects[first].status,
               std::string("private order: ") + defects[first].name + " with " +
                   defects[second].name + " gives " + pri::status_name(got.status));
        ++pairs;
      }
    }
  }
  std::printf("private check order: %zu defects, %u ordered pairs\n", defects.size(), pairs);

  // A size other than the slot's is a type mismatch, as is the other key type
  pri::Model model;
  model.key_load(1, good);
  model.key_load(2, dh_good);
  model.write_reg(0x040 + 4 * 1, 0xff);
  model.write_reg(0x040 + 4 * 2, 0xff);
  Job resized = make_private_job(pri::OP_RSA_CRT, 1040, 1, m_bytes);
  expect(run(model, resized).status == pri::ST_SLOT_TYPE, "RSA_CRT size differs from the slot");
  Job crossed = make_private_job(pri::OP_DH, size, 1, minimal_bytes(base.get()));
  expect(run(model, crossed).status == pri::ST_SLOT_TYPE, "DH on an RSA_CRT slot");
  Job dh_ok = make_private_job(pri::OP_DH, size, 2, minimal_bytes(base.get()));
  expect(run(model, dh_ok).status == pri::ST_OK, "DH on its own slot");
  Job with_curve = make_private_job(pri::OP_DH, size, 2, minimal_bytes(base.get()));
  with_curve.fields.curve = 1;
  expect(run(model, with_curve).status == pri::ST_RESERVED_BITS, "curve on DH");
}

// Blinded predictions from given random words: unchanged results for prime
// moduli, k + r (m - 1) worked by plain arithmetic for a composite DH p, and
// a composite RSA_CRT prime that passes its verify only unblinded
void test_private_blinding(BN_CTX* ctx) {
  unsigned checked = 0;
  auto blinded = [&](const BIGNUM* exponent, const BIGNUM* modulus, uint64_t r) {
    Bn value = bn_copy(modulus);
    Bn factor = bn_new();
    BN_sub_word(value.get(), 1);
    BN_set_word(factor.get(), r);
    BN_mul(value.get(), value.get(), factor.get(), ctx);
    BN_add(value.get(), value.get(), exponent);
    return value;
  };

  // Prime moduli: every set of words gives the unblinded result
  for (unsigned size : {1024u, 1152u}) {
    CrtKey key = make_crt_key(size, ctx, false);
    pri::Model model;
    model.key_load(3, crt_beats(key));
    model.write_reg(0x040 + 4 * 3, 0x01);
    Bn message = random_below(key.n.get());
    Bytes want;
    expect(openssl_rsa_private(key, to_bytes(message.get(), (size + 7) / 8), want),
           "OpenSSL RSA private operation for blinding");
    for (const std::vector<uint64_t>& words :
         {std::vector<uint64_t>{~0ull, ~0ull}, std::vector<uint64_t>{g_random(), g_random()}}) {
      model.set_random_words(words);
      pri::Expected got =
          run(model, make_private_job(pri::OP_RSA_CRT, size, 3, minimal_bytes(message.get())));
      expect(got.status == pri::ST_OK && got.result == want,
             "blinded RSA_CRT " + std::to_string(size) + " differs from OpenSSL");
      ++checked;
    }
  }

  // Composite DH p: the result follows the random word, and a secret chosen
  // against the word carries the blinded exponent through its low sn words
  {
    const unsigned size = 1024;
    const unsigned sn = 16;
    Bn p = bn_new();
    do {
      Bn a = seeded_prime(512, ctx);
      Bn b = seeded_prime(512, ctx);
      BN_mul(p.get(), a.get(), b.get(), ctx);
    } while (unsigned(BN_num_bits(p.get())) != size);
    Bn base = random_below(p.get());
    Bn secret = random_below(p.get());
    uint64_t r = g_random();
    Bn low = blinded(bn_word(0).get(), p.get(), r);
    BN_mask_bits(low.get(), 64 * sn);
    Bn carried = bn_new();
    BN_set_bit(carried.get(), 64 * sn);
    BN_sub(carried.get(), carried.get(), low.get());

    for (const BIGNUM* x : {secret.get(), carried.get()}) {
      pri::Model model;
      model.key_load(9, dh_key_beats(size, p.get(), x));
      model.write_reg(0x040 + 4 * 9, 0x01);
      Job job = make_private_job(pri::OP_DH, size, 9, minimal_bytes(base.get()));
      Bn unblinded = schoolbook_exp(base.get(), x, p.get(), ctx);
      expect(same_value(run(model, job), unblinded.get(), size), "DH without words");
      model.set_random_words({r});
      Bn exponent = blinded(x, p.get(), r);
      Bn want = schoolbook_exp(base.get(), exponent.get(), p.get(), ctx);
      expect(BN_cmp(want.get(), unblinded.get()) != 0, "composite p hides the blinding");
      expect(same_value(run(model, job), want.get(), size), "blinded DH on a composite p");
      checked += 2;
    }
    Bn top = blinded(carried.get(), p.get(), r);
    Bn low_words = bn_copy(top.get());
    BN_mask_bits(low_words.get(), 64 * sn);
    expect(BN_is_zero(low_words.get()) && BN_num_bits(top.get()) > int(64 * sn),
           "carried secret does not carry into word sn");
  }

  // Composite p of an RSA_CRT key with dp reduced by lcm(a - 1, b - 1): the
  // verify passes with zero words and fails with a nonzero r_p
  {
    const unsigned size = 1024;
    CrtKey key;
    key.size = size;
    Bn a, b, lambda_p = bn_new(), lambda = bn_new(), gcd = bn_new();
    do {
      a = seeded_prime(256, ctx);
      b = seeded_prime(256, ctx);
      key.p = bn_new();
      BN_mul(key.p.get(), a.get(), b.get(), ctx);
      key.q = seeded_prime(512, ctx);
      key.n = bn_new();
      BN_mul(key.n.get(), key.p.get(), key.q.get(), ctx);
    } while (unsigned(BN_num_bits(key.n.get())) != size || BN_cmp(key.p.get(), key.q.get()) < 0);
    auto lcm = [&](BIGNUM* out, const BIGNUM* x, const BIGNUM* y) {
      BN_gcd(gcd.get(), x, y, ctx);
      BN_mul(out, x, y, ctx);
      BN_div(out, nullptr, out, gcd.get(), ctx);
    };
    Bn a1 = bn_copy(a.get()), b1 = bn_copy(b.get()), q1 = bn_copy(key.q.get());
    BN_sub_word(a1.get(), 1);
    BN_sub_word(b1.get(), 1);
    BN_sub_word(q1.get(), 1);
    lcm(lambda_p.get(), a1.get(), b1.get());
    lcm(lambda.get(), lambda_p.get(), q1.get());
    key.e = bn_word(65537);
    key.d = Bn(BN_mod_inverse(nullptr, key.e.get(), lambda.get(), ctx));
    key.dp = bn_new();
    key.dq = bn_new();
    BN_nnmod(key.dp.get(), key.d.get(), lambda_p.get(), ctx);
    BN_nnmod(key.dq.get(), key.d.get(), q1.get(), ctx);
    key.qinv = Bn(BN_mod_inverse(nullptr, key.q.get(), key.p.get(), ctx));
    expect(key.d && key.qinv, "composite-prime RSA key");

    pri::Model model;
    model.key_load(4, crt_beats(key));
    model.write_reg(0x040 + 4 * 4, 0x01);
    Bn message = random_below(key.n.get());
    Job job = make_private_job(pri::OP_RSA_CRT, size, 4, minimal_bytes(message.get()));
    Bn want = schoolbook_exp(message.get(), key.d.get(), key.n.get(), ctx);
    model.set_random_words({0, 0});
    expect(same_value(run(model, job), want.get(), size), "composite p with zero words");
    model.set_random_words({g_random() | 1, 0});
    pri::Expected got = run(model, job);
    expect(got.status == pri::ST_VERIFY_FAIL && !got.result_written,
           std::string("composite p with a nonzero r_p gives ") + pri::status_name(got.status));
    checked += 2;
  }
  std::printf("private-key blinding: %u predictions checked\n", checked);
}

}  // namespace

int main() {
  std::printf("test-model seed 0x%016" PRIx64 "\n", kSeed);
  std::unique_ptr<BN_CTX, CtxFree> ctx(BN_CTX_new());
  try {
    test_encodings(ctx.get());
    test_errors();
    test_keys();
    test_widths();
    test_check_order();
    test_corpus();
    test_raw(ctx.get());
    test_rsa_pub(ctx.get());
    test_private_results(ctx.get());
    test_private_checks(ctx.get());
    test_private_blinding(ctx.get());
  } catch (const std::exception& error) {
    std::printf("FAIL test-model: exception %s\n", error.what());
    return 1;
  }
  std::printf("test-model checks %u, failures %u\n", g_checks, g_failures);
  if (g_failures) {
    std::printf("FAIL test-model: %s\n", g_first_failure.c_str());
    return 1;
  }
  std::printf("PASS test-model\n");
  return 0;
}
