// =============================================================================
// tb_pri_ecc_curves.cpp : curve constant table testbench
// =============================================================================

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <stdexcept>
#include <string>

#include "Vpri_ecc_curves.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants
// =============================================================================

constexpr unsigned kCurveCodes = 16;  // 4-bit curve field, four curves defined
constexpr unsigned kConstCodes = 16;  // 4-bit constant field, thirteen defined
constexpr unsigned kDefinedConsts = 13;
constexpr unsigned kRows = 4;         // 256-bit rows of a 1,024-bit constant
constexpr unsigned kConstWords = 16;  // 64-bit words of a constant

enum Curve { kP256 = 0, kP384 = 1, kP521 = 2, kX25519 = 3 };

// Curve25519 figures of RFC 7748: p = 2^255 - 19, a24 = 121665, base u = 9
constexpr unsigned long kX25519A24 = 121665;
constexpr unsigned long kX25519BaseU = 9;

using Constant = std::array<uint64_t, kConstWords>;

struct Expected {
  bool known = false;
  bool weierstrass = false;
  bool a_minus3 = false;
  unsigned words = 0;
  unsigned ladder_top = 0;
  Constant values[kConstCodes] = {};
};

// =============================================================================
// Reference values from OpenSSL's curve parameters
// =============================================================================

struct BnCtx {
  BN_CTX* ctx = BN_CTX_new();
  ~BnCtx() { BN_CTX_free(ctx); }
};

Constant to_constant(const BIGNUM* value) {
  unsigned char bytes[kConstWords * 8];
  if (BN_bn2lebinpad(value, bytes, sizeof bytes) < 0) throw std::runtime_error("value too wide");
  Constant result{};
  for (unsigned word = 0; word < kConstWords; ++word) {
    for (int byte = 7; byte >= 0; --byte) result[word] = (result[word] << 8) | bytes[8 * word + byte];
  }
  return result;
}

// x R mod m with R = 2^(64 words)
BIGNUM* to_mont(const BIGNUM* x, const BIGNUM* m, unsigned words, BN_CTX* ctx) {
  BIGNUM* result = BN_new();
  BN_lshift(result, x, int(64 * words));
  BN_mod(result, result, m, ctx);
  return result;
}

void fill_field(Expected& row, const BIGNUM* p, BN_CTX* ctx) {
  BIGNUM* one = BN_new();
  BN_one(one);
  BIGNUM* r_mod = to_mont(one, p, row.words, ctx);
  BIGNUM* r2 = to_mont(r_mod, p, row.words, ctx);
  BIGNUM* p_minus_2 = BN_dup(p);
  BN_sub_word(p_minus_2, 2);
  row.values[0] = to_constant(p);
  row.values[7] = to_constant(r2);
  row.values[8] = to_constant(r_mod);
  row.values[11] = to_constant(p_minus_2);
  BN_free(one);
  BN_free(r_mod);
  BN_free(r2);
  BN_free(p_minus_2);
}

Expected weierstrass(int nid) {
  BnCtx bn;
  BN_CTX* ctx = bn.ctx;
  EC_GROUP* group = EC_GROUP_new_by_curve_name(nid);
  BIGNUM* p = BN_new();
  BIGNUM* a = BN_new();
  BIGNUM* b = BN_new();
  BIGNUM* gx = BN_new();
  BIGNUM* gy = BN_new();
  EC_GROUP_get_curve(group, p, a, b, ctx);
  const BIGNUM* n = EC_GROUP_get0_order(group);
  EC_POINT_get_affine_coordinates(group, EC_GROUP_get0_generator(group), gx, gy, ctx);

  Expected row;
  row.known = true;
  row.weierstrass = true;
  row.a_minus3 = true;
  row.words = unsigned(BN_num_bits(p) + 63) / 64;
  row.ladder_top = unsigned(BN_num_bits(n)) + 64;
  fill_field(row, p, ctx);

  // a = p - 3 on all three curves
  BIGNUM* minus3 = BN_dup(p);
  BN_sub_word(minus3, 3);
  if (BN_cmp(minus3, a) != 0) throw std::runtime_error("curve a is not p - 3");
  BIGNUM* a_mont = to_mont(a, p, row.words, ctx);
  BIGNUM* b_mont = to_mont(b, p, row.words, ctx);
  BIGNUM* gx_mont = to_mont(gx, p, row.words, ctx);
  BIGNUM* gy_mont = to_mont(gy, p, row.words, ctx);

  // ceil(2^(t + 65) / n) with t the bit length of n
  BIGNUM* c = BN_new();
  BIGNUM* rem = BN_new();
  BIGNUM* power = BN_new();
  BN_zero(power);
  BN_set_bit(power, BN_num_bits(n) + 65);
  BN_div(c, rem, power, n, ctx);
  if (!BN_is_zero(rem)) BN_add_word(c, 1);

  BIGNUM* one = BN_new();
  BN_one(one);
  BIGNUM* r_n = to_mont(one, n, row.words, ctx);
  BIGNUM* r2_n = to_mont(r_n, n, row.words, ctx);
  BIGNUM* n_minus_2 = BN_dup(n);
  BN_sub_word(n_minus_2, 2);

  row.values[1] = to_constant(n);
  row.values[2] = to_constant(a_mont);
  row.values[3] = to_constant(b_mont);
  row.values[4] = to_constant(gx_mont);
  row.values[5] = to_constant(gy_mont);
  row.values[6] = to_constant(c);
  row.values[9] = to_constant(r2_n);
  row.values[10] = to_constant(r_n);
  row.values[12] = to_constant(n_minus_2);

  for (BIGNUM* value : {p, a, b, gx, gy, minus3, a_mont, b_mont, gx_mont, gy_mont, c, rem, power,
                        one, r_n, r2_n, n_minus_2}) {
    BN_free(value);
  }
  EC_GROUP_free(group);
  return row;
}

// Curve25519 keeps a24 R in the a slot, the base u in the Gx slot and zero
// in the slots of n
Expected x25519() {
  BnCtx bn;
  BN_CTX* ctx = bn.ctx;
  BIGNUM* p = BN_new();
  BN_zero(p);
  BN_set_bit(p, 255);
  BN_sub_word(p, 19);

  Expected row;
  row.known = true;
  row.weierstrass = false;
  row.a_minus3 = false;
  row.words = unsigned(BN_num_bits(p) + 63) / 64;
  row.ladder_top = 254;
  fill_field(row, p, ctx);

  BIGNUM* value = BN_new();
  BN_set_word(value, kX25519A24);
  BIGNUM* a24_mont = to_mont(value, p, row.words, ctx);
  BN_set_word(value, kX25519BaseU);
  BIGNUM* u_mont = to_mont(value, p, row.words, ctx);
  row.values[2] = to_constant(a24_mont);
  row.values[4] = to_constant(u_mont);
  BN_free(value);
  BN_free(a24_mont);
  BN_free(u_mont);
  BN_free(p);
  return row;
}

// =============================================================================
// Checks
// =============================================================================

struct Info {
  bool known, weierstrass, a_minus3;
  unsigned words, ladder_top;
};

// curve_info_t: known, weierstrass, a_minus3, words (7), ladder_top (10)
Info unpack_info(uint32_t raw) {
  return {bool(raw >> 19 & 1), bool(raw >> 18 & 1), bool(raw >> 17 & 1), (raw >> 10) & 0x7f,
          raw & 0x3ff};
}

bool info_matches(uint32_t raw, const Expected& want) {
  Info got = unpack_info(raw);
  if (!want.known) return raw == 0;
  return got.known && got.weierstrass == want.weierstrass && got.a_minus3 == want.a_minus3 &&
         got.words == want.words && got.ladder_top == want.ladder_top;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vpri_ecc_curves>(context.get());

  Expected table[kCurveCodes];
  int result = 0;
  unsigned checked = 0;
  unsigned errors = 0;
  try {
    table[kP256] = weierstrass(NID_X9_62_prime256v1);
    table[kP384] = weierstrass(NID_secp384r1);
    table[kP521] = weierstrass(NID_secp521r1);
    table[kX25519] = x25519();

    // Every curve code, constant code and row, the undefined codes included,
    // which must read as zero. The info port is driven with a different
    // curve from the row port, so the two lookups are checked apart.
    for (unsigned curve = 0; curve < kCurveCodes; ++curve) {
      for (unsigned index = 0; index < kConstCodes; ++index) {
        for (unsigned row = 0; row < kRows; ++row) {
          unsigned info_curve = (curve + 1 + index) % kCurveCodes;
          dut->info_curve_i = info_curve;
          dut->row_curve_i = curve;
          dut->row_const_i = index;
          dut->row_index_i = row;
          dut->eval();
          ++checked;
          const Constant& want = table[curve].values[index];
          for (unsigned word = 0; word < 4; ++word) {
            uint64_t got = uint64_t(dut->row_o[2 * word + 1]) << 32 | dut->row_o[2 * word];
            uint64_t expect = index < kDefinedConsts ? want[4 * row + word] : 0;
            if (got != expect) {
              if (errors < 10) {
                std::printf("curve %u constant %u row %u word %u: %016llx, expected %016llx\n",
                            curve, index, row, word, (unsigned long long)got,
                            (unsigned long long)expect);
              }
              ++errors;
            }
          }
          if (!info_matches(dut->row_info_o, table[curve])) {
            std::printf("curve %u: row info %05x wrong\n", curve, dut->row_info_o);
            ++errors;
          }
          if (!info_matches(dut->info_o, table[info_curve])) {
            std::printf("curve %u: info %05x wrong\n", info_curve, dut->info_o);
            ++errors;
          }
        }
      }
    }
  } catch (const std::exception& error) {
    std::printf("FAIL pri_ecc_curves: %s\n", error.what());
    result = 1;
  }

  if (result == 0) {
    std::printf("rows: %u read over %u curve codes and %u constant codes, %u wrong\n", checked,
                kCurveCodes, kConstCodes, errors);
    if (errors != 0 || checked != kCurveCodes * kConstCodes * kRows) {
      std::printf("FAIL pri_ecc_curves: %u mismatches\n", errors);
      result = 1;
    } else {
      std::printf("PASS pri_ecc_curves\n");
    }
  }
  dut->final();
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif
  return result;
}
