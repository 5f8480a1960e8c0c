// =============================================================================
// test_ecc.cpp : ECDSA, ECDH and X25519 at the top level
// =============================================================================

#include <openssl/bn.h>

#include <algorithm>
#include <map>
#include <set>

#include "curve_corpus.h"
#include "curve_openssl.h"
#include "ecc_bench.h"
#include "shards.h"

namespace tb {
namespace {

constexpr uint64_t kJobBound = 3000000;

const uint8_t kNistCurves[] = {pri::CURVE_P256, pri::CURVE_P384, pri::CURVE_P521};

void expect_model(const Job& job, uint8_t code) {
  TB_CHECK(job.expected.status == code, "case %s: the model gives %s (%s), the case was built for %s",
           job.name.c_str(), pri::status_name(job.expected.status), job.expected.note.c_str(),
           pri::status_name(code));
}

void expect_status(const Job& job, uint8_t code) {
  TB_CHECK(job.done && job.status == code, "job %s ended with %s, expected %s", job.name.c_str(),
           pri::status_name(job.status), pri::status_name(code));
}

// Neither an input error nor SIG_INVALID or SIGN_RETRY raises JOB_FAULT or
// the error interrupt, and only codes from 0x10 up count as error events
// A record reaches memory before its write response returns, and CQ_TAIL,
// the interrupt bits and the error log follow the response
void settle(Bench& bench) {
  Harness& h = bench.h;
  for (unsigned r = 0; r < 8; ++r) {
    const Software::Ring& ring = bench.sw.rings[r];
    if (!ring.configured) continue;
    uint32_t mask = (1u << ring.size_log2) - 1;
    h.wait([&] { return (h.reg_read(reg::ring(r, reg::kCqTail)) & mask) == (ring.cq_head & mask); },
           20000, format("CQ_TAIL of ring %u", r));
  }
}

void check_no_fault(Bench& bench, uint32_t error_events) {
  Harness& h = bench.h;
  settle(bench);
  uint32_t irq = h.reg_read(reg::kIrqStatus);
  TB_CHECK(!(irq & reg::kIrqJobFault), "JOB_FAULT set (IRQ_STATUS %08x)", irq);
  TB_CHECK(!h.irq_error(), "error interrupt raised");
  uint32_t count = h.reg_read(reg::kErrCount);
  TB_CHECK(count == error_events, "ERR_COUNT %u, expected %u", count, error_events);
}

uint32_t error_events(const Software& sw) {
  uint32_t count = 0;
  for (const auto& job : sw.jobs)
    if (job->done && !job->abandoned && job->status >= 0x10) ++count;
  return count;
}

Octets tampered(const Octets& bytes, Rng& rng, size_t first, size_t last) {
  Octets out = bytes;
  size_t at = first + rng.range(0, last - first - 1);
  out[at] ^= uint8_t(1u << rng.range(0, 7));
  return out;
}

void print_checked() { std::printf("curve results checked by OpenSSL: %u\n", curve_checked()); }

// =============================================================================
// One job of every opcode
// =============================================================================

TOP_TEST(ecc_smoke, 4000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  script.restart();
  bring_up(bench);
  enable_error_irqs(h);
  sw.setup_ring(0, 3);

  CurveKey key = make_curve_key(h.rng, pri::CURVE_P256);
  CurveKey x_key = make_curve_key(h.rng, pri::CURVE_X25519);
  load_curve_key(bench, 0, key, 0x01);
  load_curve_key(bench, 1, x_key, 0x01);

  Octets digest = h.rng.bytes(32);
  pri::Signature sig = seeded_signature(h.rng, pri::CURVE_P256, key.scalar, digest);
  CurveKey peer = make_curve_key(h.rng, pri::CURVE_P256);

  std::vector<Job*> jobs = {
      &submit_curve(bench, script, 0, sign_fields(bench, pri::CURVE_P256, 0, digest), "sign"),
      &submit_curve(bench, script, 0,
                    verify_fields(bench, pri::CURVE_P256, point_pair(pri::CURVE_P256, key.pub),
                                  digest, pri::pair_octets(pri::CURVE_P256, sig.r, sig.s)),
                    "verify"),
      &submit_curve(bench, script, 0,
                    ecdh_fields(bench, pri::CURVE_P256, 0, point_pair(pri::CURVE_P256, peer.pub)),
                    "ecdh"),
      &submit_curve(bench, script, 0, x25519_fields(bench, 1, h.rng.bytes(32)), "x25519")};
  for (Job* job : jobs) expect_model(*job, pri::ST_OK);
  sw.wait_jobs(jobs, kJobBound);
  for (Job* job : jobs) measure("ecc_smoke_" + job->name + "_compute_cycles", job->cycles);
  for (Job* job : jobs) expect_status(*job, pri::ST_OK);
  check_no_fault(bench, 0);
  print_checked();
}

// =============================================================================
// Every input check in order, on P-256 and Curve25519
// =============================================================================

TOP_TEST(ecc_checks, 8000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  script.restart();

  // The first job takes the first six words, each with the health flag
  for (unsigned i = 0; i < pri::curve_random_words(pri::OP_ECDSA_SIGN, pri::CURVE_P256); ++i)
    h.ent.fail_words.insert(script.next + i);
  bring_up(bench);
  enable_error_irqs(h);
  sw.setup_ring(0, 6);
  sw.setup_ring(1, 3);

  const uint8_t curve = pri::CURVE_P256;
  const pri::CurveParams& params = pri::curve_params(curve);
  CurveKey key = make_curve_key(h.rng, curve);
  CurveKey x_key = make_curve_key(h.rng, pri::CURVE_X25519);
  CurveKey p384 = make_curve_key(h.rng, pri::CURVE_P384);
  CurveKey zero_d{curve, {}, {}};
  CurveKey order_d{curve, params.n, {}};
  load_curve_key(bench, 0, key, 0x03);
  load_curve_key(bench, 1, x_key, 0x01);
  load_curve_key(bench, 2, key, 0x02);
  load_curve_key(bench, 3, zero_d, 0x01);
  load_curve_key(bench, 4, order_d, 0x01);
  load_curve_key(bench, 5, p384, 0x01);

  Octets digest = h.rng.bytes(32);
  pri::Signature sig = seeded_signature(h.rng, curve, key.scalar, digest);
  Octets sig_pair = pri::pair_octets(curve, sig.r, sig.s);
  Octets q_pair = point_pair(curve, key.pub);
  CurveKey peer = make_curve_key(h.rng, curve);
  Octets peer_pair = point_pair(curve, peer.pub);

  std::vector<std::pair<pri::Descriptor, uint8_t>> cases;
  std::vector<std::string> names;
  auto add = [&](const pri::Descriptor& fields, uint8_t code, const std::string& name) {
    cases.push_back({fields, code});
    names.push_back(name);
  };
  auto sign = [&] { return sign_fields(bench, curve, 0, digest); };
  auto verify = [&] { return verify_fields(bench, curve, q_pair, digest, sig_pair); };
  auto ecdh = [&] { return ecdh_fields(bench, curve, 0, peer_pair); };
  auto x25519 = [&] { return x25519_fields(bench, 1, h.rng.bytes(32)); };

  // Random words with the health flag, then validation
  add(sign(), pri::ST_ENTROPY, "entropy_flag");
  pri::Descriptor f = sign();
  f.reserved0 = 1;
  add(f, pri::ST_RESERVED_BITS, "reserved_word0");
  f = ecdh();
  f.reserved7 = 1ull << 63;
  f.curve = 9;
  add(f, pri::ST_RESERVED_BITS, "reserved_word7_before_curve");
  f = verify();
  f.slot = 1;
  add(f, pri::ST_RESERVED_BITS, "slot_on_verify");
  f = verify();
  f.result_addr = sw.alloc(64);
  f.result_len = 64;
  add(f, pri::ST_RESERVED_BITS, "result_on_verify");
  f = sign();
  f.in1_addr = sw.alloc(16);
  add(f, pri::ST_RESERVED_BITS, "in1_on_sign");
  f = ecdh();
  f.in2_len = 16;
  add(f, pri::ST_RESERVED_BITS, "in2_on_ecdh");
  f = x25519();
  f.in1_len = 32;
  add(f, pri::ST_RESERVED_BITS, "in1_on_x25519");
  for (uint8_t bad : {3, 4, 15}) {
    f = sign();
    f.curve = bad;
    add(f, pri::ST_BAD_CURVE, format("sign_curve_%u", bad));
  }
  f = verify();
  f.curve = 3;
  add(f, pri::ST_BAD_CURVE, "verify_curve_3");
  f = x25519();
  f.curve = 0;
  add(f, pri::ST_BAD_CURVE, "x25519_curve_0");
  f = ecdh();
  f.curve = 12;
  f.size_bits = 256;
  add(f, pri::ST_BAD_CURVE, "curve_before_size");
  f = sign();
  f.size_bits = 256;
  add(f, pri::ST_SIZE_RANGE, "size_256");
  f = x25519();
  f.size_bits = 255;
  f.in0_addr += 4;
  add(f, pri::ST_SIZE_RANGE, "size_before_alignment");
  f = verify();
  f.in2_addr += 8;
  f.in0_len = 63;
  add(f, pri::ST_MISALIGNED, "in2_misaligned_before_length");
  f = sign();
  f.in0_len = 0;
  f.in0_addr += 1;
  add(f, pri::ST_MISALIGNED, "empty_digest_misaligned");
  f = ecdh();
  f.result_addr += 4;
  add(f, pri::ST_MISALIGNED, "result_misaligned");
  f = sign();
  f.in0_len = 65;
  f.result_len = 1;
  add(f, pri::ST_OPERAND_LONG, "digest_65_before_result_length");
  for (uint32_t length : {0u, 63u, 65u, 128u}) {
    f = verify();
    f.in0_len = length;
    add(f, pri::ST_OPERAND_LONG, format("q_length_%u", length));
  }
  f = verify();
  f.in2_len = 48;
  add(f, pri::ST_OPERAND_LONG, "signature_length_48");
  f = x25519();
  f.in0_len = 33;
  add(f, pri::ST_OPERAND_LONG, "u_length_33");
  f = sign();
  f.result_len = 63;
  f.slot = 9;
  add(f, pri::ST_RESULT_LENGTH, "sign_result_63_before_slot");
  f = ecdh();
  f.result_len = 31;
  add(f, pri::ST_RESULT_LENGTH, "ecdh_result_31");
  f = x25519();
  f.result_len = 0;
  add(f, pri::ST_RESULT_LENGTH, "x25519_result_0");
  f = sign();
  f.slot = 9;
  add(f, pri::ST_SLOT_EMPTY, "slot_empty");
  f = ecdh();
  f.slot = 2;
  add(f, pri::ST_SLOT_UNGRANTED, "slot_ungranted");
  f = sign();
  f.slot = 1;
  add(f, pri::ST_SLOT_TYPE, "x25519_slot_on_sign");
  f = x25519();
  f.slot = 0;
  add(f, pri::ST_SLOT_TYPE, "ecc_slot_on_x25519");
  f = sign();
  f.slot = 5;
  add(f, pri::ST_SLOT_TYPE, "p384_slot_on_p256");

  // Load
  f = verify();
  h.mem.add_read_error(f.in1_addr + 16, f.in1_addr + 32);
  add(f, pri::ST_AXI_READ, "digest_read_error");
  f = ecdh();
  h.mem.add_read_error(f.in0_addr + 48, f.in0_addr + 64, kRespDecerr);
  add(f, pri::ST_AXI_READ, "q_read_error");

  // Compute input checks
  f = sign();
  f.slot = 3;
  add(f, pri::ST_SCALAR_RANGE, "d_zero");
  f = ecdh_fields(bench, curve, 4, pri::pair_octets(curve, params.p, {}));
  add(f, pri::ST_SCALAR_RANGE, "d_n_before_q_range");
  f = verify_fields(bench, curve, pri::pair_octets(curve, params.p, {}), digest,
                    pri::pair_octets(curve, {}, sig.s));
  add(f, pri::ST_SIG_RANGE, "r_zero_before_q_range");
  f = verify_fields(bench, curve, q_pair, digest, pri::pair_octets(curve, sig.r, params.n));
  add(f, pri::ST_SIG_RANGE, "s_equal_n");
  f = verify_fields(bench, curve, q_pair, digest, pri::pair_octets(curve, {}, {}));
  add(f, pri::ST_SIG_RANGE, "r_and_s_zero");
  f = ecdh_fields(bench, curve, 0, pri::pair_octets(curve, peer.pub.x, params.p));
  add(f, pri::ST_OPERAND_RANGE, "y_equal_p");
  f = verify_fields(bench, curve, pri::pair_octets(curve, Octets(32, 0xff), {}), digest, sig_pair);
  add(f, pri::ST_OPERAND_RANGE, "x_all_ones");
  f = ecdh_fields(bench, curve, 0, Octets(64, 0));
  add(f, pri::ST_POINT_INFINITY, "ecdh_infinity");
  f = verify_fields(bench, curve, Octets(64, 0), digest, sig_pair);
  add(f, pri::ST_POINT_INFINITY, "verify_infinity");
  Octets y_plus_one = peer.pub.y;
  for (size_t i = y_plus_one.size(); i-- > 0 && ++y_plus_one[i] == 0;) {
  }
  f = ecdh_fields(bench, curve, 0, pri::pair_octets(curve, peer.pub.x, y_plus_one));
  add(f, pri::ST_POINT_OFF_CURVE, "ecdh_off_curve");
  f = verify_fields(bench, curve, pri::pair_octets(curve, {}, {1}), digest, sig_pair);
  add(f, pri::ST_POINT_OFF_CURVE, "verify_0_1");

  // A tampered signature, then good jobs on both rings
  f = verify_fields(bench, curve, q_pair, digest,
                    tampered(sig_pair, h.rng, 0, sig_pair.size()));
  add(f, pri::ST_SIG_INVALID, "tampered_signature");
  add(x25519(), pri::ST_OK, "good_x25519");

  for (size_t i = 0; i < cases.size(); ++i) {
    if (i == 0) h.model.set_entropy_fail(true);
    Job& job = submit_curve(bench, script, 0, cases[i].first, names[i]);
    expect_model(job, cases[i].second);
    if (i == 0) {
      sw.wait_all(kJobBound);
      h.model.set_entropy_fail(false);
    }
  }
  // Ring 1 only after ring 0 has taken its words, so the queue order holds
  sw.wait_all(kJobBound);
  Job& other = submit_curve(bench, script, 1, ecdh_fields(bench, curve, 2, peer_pair), "good_ring1");
  expect_model(other, pri::ST_OK);
  sw.wait_all(kJobBound);

  // ST_ENTROPY and ST_AXI_READ are faults, every other code here is not
  settle(bench);
  uint32_t irq = h.reg_read(reg::kIrqStatus);
  TB_CHECK(irq & reg::kIrqJobFault, "the fault codes did not set JOB_FAULT (IRQ_STATUS %08x)", irq);
  h.reg_write(reg::kIrqStatus, reg::kIrqJobFault);
  size_t faults = 0;
  size_t expected_faults = 0;
  for (const auto& job : sw.jobs) {
    faults += job->status >= 0x40 ? 1 : 0;
    expected_faults += job->expected.fault ? 1 : 0;
  }
  TB_CHECK(faults == expected_faults, "%zu jobs ended with a fault code, %zu expected", faults,
           expected_faults);
  check_no_fault(bench, error_events(sw));
  print_checked();
}

// =============================================================================
// ST_SIGN_RETRY from k = 0 and from s = 0, between RSA-1024 CRT jobs
// =============================================================================

// An RSA_CRT job first, then the three signatures, then RSA_CRT again. The
// first signature follows an RSA_CRT job and the others a signature, and the
// last RSA_CRT follows a signature, so each opcode must give one count
// whichever opcode ran before it.

TOP_TEST(ecc_retry, 4000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  const uint8_t curve = pri::CURVE_P256;
  const pri::CurveParams& params = pri::curve_params(curve);
  const unsigned words = pri::curve_random_words(pri::OP_ECDSA_SIGN, curve);
  const unsigned nonce_words = pri::curve_size(curve).words + 1;
  WordScript script(h, bench.seed);
  script.restart();

  const unsigned crt_words = 2;

  // First signature: v = n, so k = 0. Third: v = n + 1, so k = 1.
  std::vector<uint64_t> n_words = pri::scalar_words(params.n, nonce_words);
  for (unsigned i = 0; i < nonce_words; ++i)
    script.overrides[script.next + crt_words + i] = n_words[i];
  n_words[0] += 1;
  for (unsigned i = 0; i < nonce_words; ++i)
    script.overrides[script.next + crt_words + 2 * words + i] = n_words[i];
  bring_up(bench);
  enable_error_irqs(h);
  sw.setup_ring(0, 3);
  CurveKey key = make_curve_key(h.rng, curve);
  load_curve_key(bench, 0, key, 0x01);
  RsaKey rsa = seeded_rsa_key(h.rng, 1024);
  TB_CHECK(h.key_load(1, rsa_crt_beats(rsa, 1024)), "the model refused the RSA key");
  h.reg_write(reg::kSlotGrant + 4, 0x01);
  auto crt = [&](const std::string& name) -> Job& {
    h.model.set_random_words(script.peek(crt_words));
    Job& job = submit_op(bench, 0, pri::OP_RSA_CRT, 1024, {random_below(h.rng, rsa.n)}, name,
                         JobOptions().key_slot(1));
    expect_model(job, pri::ST_OK);
    script.advance(crt_words);
    return job;
  };
  Job& crt_first = crt("crt_first");

  Job& k_zero = submit_curve(bench, script, 0, sign_fields(bench, curve, 0, h.rng.bytes(32)),
                             "k_zero");
  expect_model(k_zero, pri::ST_SIGN_RETRY);

  // s = k^-1 (e + r d) is zero for e = -r d mod n. With a zero digest the
  // model's s0 = k^-1 r d, so e = n - s0 k mod n.
  std::vector<uint64_t> s_words = script.peek(words);
  Octets k = pri::ecdsa_nonce(curve, s_words);
  pri::Signature probe;
  TB_CHECK(pri::ecdsa_sign_model(curve, key.scalar, Octets(32, 0), k, &probe) == pri::ST_OK,
           "probe signature with a zero digest");
  Octets e(32, 0);
  {
    BN_CTX* ctx = BN_CTX_new();
    BIGNUM* s_bn = BN_bin2bn(probe.s.data(), int(probe.s.size()), nullptr);
    BIGNUM* k_bn = BN_bin2bn(k.data(), int(k.size()), nullptr);
    BIGNUM* n_bn = BN_bin2bn(params.n.data(), int(params.n.size()), nullptr);
    BIGNUM* value = BN_new();
    BN_mod_mul(value, s_bn, k_bn, n_bn, ctx);
    BN_mod_sub(value, n_bn, value, n_bn, ctx);
    BN_bn2binpad(value, e.data(), 32);
    for (BIGNUM* bn : {s_bn, k_bn, n_bn, value}) BN_free(bn);
    BN_CTX_free(ctx);
  }
  Job& s_zero = submit_curve(bench, script, 0, sign_fields(bench, curve, 0, e), "s_zero");
  expect_model(s_zero, pri::ST_SIGN_RETRY);
  std::string word_list;
  for (uint64_t word : s_words) word_list += format(" %016llx", (unsigned long long)word);
  std::printf("s_zero: d %s, digest %s, words%s\n", hex(key.scalar, 200).c_str(),
              hex(e, 200).c_str(), word_list.c_str());
  Job& k_one = submit_curve(bench, script, 0, sign_fields(bench, curve, 0, h.rng.bytes(32)),
                            "k_one");
  expect_model(k_one, pri::ST_OK);
  Job& crt_after_sign = crt("crt_after_sign");
  sw.wait_all(kJobBound);

  expect_status(crt_first, pri::ST_OK);
  expect_status(crt_after_sign, pri::ST_OK);
  expect_status(k_zero, pri::ST_SIGN_RETRY);
  expect_status(s_zero, pri::ST_SIGN_RETRY);
  expect_status(k_one, pri::ST_OK);
  check_no_fault(bench, 0);
  measure("ecc_retry_k_zero_compute_cycles", k_zero.cycles);
  measure("ecc_retry_s_zero_compute_cycles", s_zero.cycles);
  measure("ecc_retry_k_one_compute_cycles", k_one.cycles);
  measure("ecc_retry_crt_first_compute_cycles", crt_first.cycles);
  measure("ecc_retry_crt_after_sign_compute_cycles", crt_after_sign.cycles);
  print_checked();

  // Both retries passed their input checks, so they take a signature's time
  TB_CHECK(k_zero.cycles == k_one.cycles && s_zero.cycles == k_one.cycles,
           "retry compute cycles %u (k = 0, after RSA_CRT) and %u (s = 0), signature %u",
           k_zero.cycles, s_zero.cycles, k_one.cycles);
  TB_CHECK(crt_first.cycles == crt_after_sign.cycles,
           "RSA_CRT compute cycles %u first and %u after a signature", crt_first.cycles,
           crt_after_sign.cycles);
}

// =============================================================================
// P-256 targets at 100-cycle host latency
// =============================================================================

struct VerifyCase {
  std::string name;
  Octets q_pair;
  Octets digest;
  Octets signature_pair;
};

struct Figures {
  uint32_t compute = 0;
  uint64_t latency = 0;  // doorbell to record
};

// Recoded u1 and u2 with one nonzero digit every few positions give the most
// window additions. u2 is offset by two bits, so the additions of u1 and u2
// fall on different doublings.
struct ScalarPattern {
  const char* name;
  unsigned u1_start, u1_step;
  unsigned u2_start, u2_step;
};

const ScalarPattern kDensePatterns[] = {
    {"bits4", 0, 4, 2, 4},      // 0x1111...1, 0x4444...4
    {"bits5", 0, 5, 2, 5},
    {"bits6", 0, 6, 2, 6},
    {"alternate", 1, 2, 0, 2},  // 0xaaaa...a, 0x5555...5
    {"nibble8", 3, 4, 3, 4},    // 0x8888...8 twice
};

// Bits start, start + step and so on of a 256-bit value, reduced below n
Octets spaced_bits(unsigned start, unsigned step) {
  const Octets& n = pri::curve_params(pri::CURVE_P256).n;
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* value = BN_new();
  BIGNUM* order = BN_bin2bn(n.data(), int(n.size()), nullptr);
  for (unsigned bit = start; bit < 256; bit += step) BN_set_bit(value, int(bit));
  BN_nnmod(value, value, order, ctx);
  Octets out(32);
  BN_bn2binpad(value, out.data(), 32);
  for (BIGNUM* bn : {value, order}) BN_free(bn);
  BN_CTX_free(ctx);
  return out;
}

// =============================================================================
// Signed-digit patterns
// =============================================================================

// Digit i of a scalar stands at index i, from 0 up to 256
using Digits = std::vector<int>;
constexpr unsigned kDigits = 257;

// A string with no two adjacent nonzero digits and a positive value is its
// own canonical recoding, so u recodes to the digits it was built from.
// Every string has +1 at its top, because u is positive. The negative
// patterns put u2 two digits above u1, as the positive ones do.
struct DigitPattern {
  std::string name;
  Digits u1, u2;
};

// +1 at top, then nonzero digits at next, next - step and so on down to
// digit 0, all -1 or alternating from -1
Digits spaced_digits(unsigned top, unsigned next, unsigned step, bool alternate) {
  Digits digits(kDigits, 0);
  digits[top] = 1;
  int sign = -1;
  for (int at = int(next); at >= 0; at -= int(step)) {
    digits[at] = sign;
    if (alternate) sign = -sign;
  }
  return digits;
}

std::vector<DigitPattern> negative_patterns() {
  std::vector<DigitPattern> patterns;
  for (unsigned w : {4u, 5u, 6u}) {
    unsigned top1 = 255 - 255 % w;
    unsigned top2 = 2 + (253 / w) * w;
    patterns.push_back({format("minus%u", w), spaced_digits(top1, top1 - w, w, false),
                        spaced_digits(top2, top2 - w, w, false)});
    patterns.push_back({format("mixed%u", w), spaced_digits(top1, top1 - w, w, true),
                        spaced_digits(top2, top2 - w, w, true)});

    // u1 has ceil(257 / w) nonzero digits, the most windows a scalar can have
    patterns.push_back({format("carry%u", w), spaced_digits(256, 256 - w, w, false),
                        spaced_digits(256, 254, w, false)});
  }
  return patterns;
}

// u = sum d_i 2^i mod n
Octets digits_value(const Digits& digits) {
  const Octets& n = pri::curve_params(pri::CURVE_P256).n;
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* plus = BN_new();
  BIGNUM* minus = BN_new();
  BIGNUM* value = BN_new();
  BIGNUM* order = BN_bin2bn(n.data(), int(n.size()), nullptr);
  for (unsigned i = 0; i < digits.size(); ++i) {
    if (digits[i] > 0) BN_set_bit(plus, int(i));
    if (digits[i] < 0) BN_set_bit(minus, int(i));
  }
  BN_mod_sub(value, plus, minus, order, ctx);
  Octets out(32);
  BN_bn2binpad(value, out.data(), 32);
  for (BIGNUM* bn : {plus, minus, value, order}) BN_free(bn);
  BN_CTX_free(ctx);
  return out;
}

// Canonical recoding of a big-endian value, least significant digit first
Digits canonical_digits(const Octets& value) {
  BIGNUM* rest = BN_bin2bn(value.data(), int(value.size()), nullptr);
  Digits digits;
  while (!BN_is_zero(rest)) {
    int digit = 0;
    if (BN_is_odd(rest)) {
      digit = BN_mod_word(rest, 4) == 1 ? 1 : -1;
      if (digit > 0)
        BN_sub_word(rest, 1);
      else
        BN_add_word(rest, 1);
    }
    digits.push_back(digit);
    BN_rshift1(rest, rest);
  }
  BN_free(rest);
  digits.resize(std::max<size_t>(digits.size(), kDigits), 0);
  return digits;
}

unsigned nonzero_digits(const Digits& digits) {
  return unsigned(std::count_if(digits.begin(), digits.end(), [](int d) { return d != 0; }));
}

unsigned top_digit(const Digits& digits) {
  unsigned top = 0;
  for (unsigned i = 0; i < digits.size(); ++i)
    if (digits[i] != 0) top = i;
  return top;
}

// Scalar of one negative pattern, checked against its own recoding
Octets recoded_scalar(const std::string& name, const char* which, const Digits& intended) {
  Octets u = digits_value(intended);
  Digits recoded = canonical_digits(u);
  unsigned want = nonzero_digits(intended);
  unsigned got = nonzero_digits(recoded);
  TB_CHECK(got == want, "pattern %s: %s %s recodes to %u nonzero digits, built with %u", name.c_str(),
           which, hex(u, 32).c_str(), got, want);
  TB_CHECK(recoded == intended, "pattern %s: %s %s recodes to other digits than it was built from",
           name.c_str(), which, hex(u, 32).c_str());
  return u;
}

// =============================================================================
// Verification set
// =============================================================================

// R = u1 G + u2 Q by OpenSSL's point arithmetic, which must then pass its own
// ECDSA_do_verify
VerifyCase scalar_case(const std::string& name, const CurveKey& key, const Octets& u1,
                       const Octets& u2) {
  const uint8_t curve = pri::CURVE_P256;
  Octets e;
  pri::Signature built;
  TB_CHECK(pri::openssl_ecdsa_for_scalars(curve, key.pub, u1, u2, &e, &built),
           "pattern %s gives r = 0 or R at infinity", name.c_str());
  TB_CHECK(pri::openssl_ecdsa_verify(curve, key.pub, e, built) == 1,
           "ECDSA_do_verify refuses the signature of pattern %s", name.c_str());
  std::printf("pattern %s: u1 %s, u2 %s\n", name.c_str(), hex(u1, 32).c_str(), hex(u2, 32).c_str());
  return {name, point_pair(curve, key.pub), e, pri::pair_octets(curve, built.r, built.s)};
}

// A random signature of the digest, one signature for each dense pattern and
// one for each negative pattern, all under the key's Q
std::vector<VerifyCase> p256_verify_set(Rng& rng, const CurveKey& key, const Octets& digest) {
  const uint8_t curve = pri::CURVE_P256;
  std::vector<VerifyCase> cases;
  pri::Signature sig = seeded_signature(rng, curve, key.scalar, digest);
  cases.push_back({"random", point_pair(curve, key.pub), digest, pri::pair_octets(curve, sig.r, sig.s)});

  for (const ScalarPattern& pattern : kDensePatterns)
    cases.push_back(scalar_case(pattern.name, key, spaced_bits(pattern.u1_start, pattern.u1_step),
                                spaced_bits(pattern.u2_start, pattern.u2_step)));

  for (const DigitPattern& pattern : negative_patterns()) {
    Octets u1 = recoded_scalar(pattern.name, "u1", pattern.u1);
    Octets u2 = recoded_scalar(pattern.name, "u2", pattern.u2);
    std::printf("pattern %s: %u and %u nonzero digits, top digits %u and %u\n",
                pattern.name.c_str(), nonzero_digits(pattern.u1), nonzero_digits(pattern.u2),
                top_digit(canonical_digits(u1)), top_digit(canonical_digits(u2)));
    cases.push_back(scalar_case(pattern.name, key, u1, u2));
  }
  return cases;
}

// One job alone on an idle engine, so its latency holds no queueing
Figures verify_alone(Bench& bench, WordScript& script, const VerifyCase& verify,
                     const std::string& name) {
  Job& job = submit_curve(
      bench, script, 0,
      verify_fields(bench, pri::CURVE_P256, verify.q_pair, verify.digest, verify.signature_pair),
      name);
  expect_model(job, pri::ST_OK);
  bench.sw.wait_all(kJobBound);
  expect_status(job, pri::ST_OK);
  return {job.cycles, job.record_cycle - job.doorbell_cycle};
}

void measure_figures(const std::string& prefix, const Figures& figures) {
  measure(prefix + "_compute_cycles", figures.compute);
  measure(prefix + "_doorbell_to_completion", figures.latency);
}

// Both targets are judged from doorbell to record at the WIDTH reset value
TOP_TEST(perf_ecdsa256, 3000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  script.restart();
  bring_up(bench);
  h.mem.config.latency_min = h.mem.config.latency_max = 100;
  sw.setup_ring(0, 2);
  const uint8_t curve = pri::CURVE_P256;
  CurveKey key = make_curve_key(h.rng, curve);
  load_curve_key(bench, 0, key, 0x01);

  // Signature
  Octets digest = h.rng.bytes(32);
  Job& sign = submit_curve(bench, script, 0, sign_fields(bench, curve, 0, digest), "sign");
  expect_model(sign, pri::ST_OK);
  sw.wait_all(kJobBound);
  expect_status(sign, pri::ST_OK);
  Figures signature{sign.cycles, sign.record_cycle - sign.doorbell_cycle};
  measure_figures("p256_sign", signature);
  measure("p256_sign_target", 90000);

  // The whole set is too long for the CI build, so at WIDTH 4 to 6 the random
  // signature runs with the alternating pattern, the positive and the
  // negative pattern that were the slowest of their kind at that width in
  // perf_ecdsa256_width. Any other width runs every pattern.
  std::vector<VerifyCase> cases = p256_verify_set(h.rng, key, digest);
  uint32_t width = h.reg_read(reg::kWidth);
  measure("p256_verify_width", width);
  bool every = width < 4 || width > 6;
  std::set<std::string> chosen = {"random", "alternate", format("bits%u", width),
                                  format("carry%u", width)};

  // Verifications, one at a time
  Figures worst;
  std::string worst_name;
  for (const VerifyCase& verify : cases) {
    if (!every && !chosen.count(verify.name)) {
      std::printf("pattern %s not run at WIDTH %u\n", verify.name.c_str(), width);
      continue;
    }
    Figures figures = verify_alone(bench, script, verify, "verify_" + verify.name);
    measure_figures("p256_verify_" + verify.name, figures);
    if (figures.latency > worst.latency) {
      worst = figures;
      worst_name = verify.name;
    }
  }
  measure("p256_verify_worst_doorbell_to_completion", worst.latency);
  measure("p256_verify_target", 110000);
  print_checked();

  TB_CHECK(signature.latency <= 90000 && worst.latency <= 110000,
           "P-256 sign took %llu cycles from doorbell to record (target 90000), worst "
           "verification %llu (target 110000) by %s",
           (unsigned long long)signature.latency, (unsigned long long)worst.latency,
           worst_name.c_str());
}

// The verification set of perf_ecdsa256 and RSA_PUB with e = 65537 at WIDTH 4,
// 5 and 6, each written while the engine is idle. Figures only, beside the
// clamp of RSA-2048 to width 5.
TOP_TEST(perf_ecdsa256_width, 8000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  script.restart();
  bring_up(bench);
  h.mem.config.latency_min = h.mem.config.latency_max = 100;
  sw.setup_ring(0, 2);
  CurveKey key = make_curve_key(h.rng, pri::CURVE_P256);
  std::vector<VerifyCase> cases = p256_verify_set(h.rng, key, h.rng.bytes(32));

  std::map<unsigned, Bytes> moduli;
  std::map<unsigned, Bytes> messages;
  for (unsigned bits : {1024u, 2048u}) {
    moduli[bits] = random_bits(h.rng, bits, true, true);
    messages[bits] = random_below(h.rng, moduli[bits]);
  }

  std::map<unsigned, uint32_t> rsa2048_cycles;
  for (unsigned width : {4u, 5u, 6u}) {
    h.reg_write(reg::kWidth, width);
    TB_CHECK(h.reg_read(reg::kWidth) == width, "WIDTH reads %u after writing %u",
             h.reg_read(reg::kWidth), width);

    Figures worst;
    for (const VerifyCase& verify : cases) {
      std::string name = format("p256_w%u_verify_%s", width, verify.name.c_str());
      Figures figures = verify_alone(bench, script, verify, name);
      measure_figures(name, figures);
      if (figures.latency > worst.latency) worst = figures;
    }
    measure(format("p256_w%u_verify_worst_doorbell_to_completion", width), worst.latency);

    for (unsigned bits : {1024u, 2048u}) {
      std::string name = format("rsa%u_w%u_pub", bits, width);
      Job& job = submit_op(bench, 0, pri::OP_RSA_PUB, uint16_t(bits),
                           {moduli[bits], messages[bits], from_u64(65537)}, name);
      expect_model(job, pri::ST_OK);
      sw.wait_all(kJobBound);
      expect_status(job, pri::ST_OK);
      measure_figures(name, {job.cycles, job.record_cycle - job.doorbell_cycle});
      if (bits == 2048) rsa2048_cycles[width] = job.cycles;
    }
  }
  print_checked();

  // RSA-2048 is clamped to width 5 (interface specification, section 7.4)
  TB_CHECK(rsa2048_cycles[6] == rsa2048_cycles[5],
           "RSA_PUB-2048 took %u compute cycles at WIDTH 6 and %u at WIDTH 5, its largest",
           rsa2048_cycles[6], rsa2048_cycles[5]);
}

// X25519 at 100-cycle host latency. The requirements set no X25519 target,
// so the figures are printed for the README only.
TOP_TEST(perf_x25519, 2000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  script.restart();
  bring_up(bench);
  h.mem.config.latency_min = h.mem.config.latency_max = 100;
  sw.setup_ring(0, 2);
  CurveKey key = make_curve_key(h.rng, pri::CURVE_X25519);
  load_curve_key(bench, 0, key, 0x01);
  Job& job = submit_curve(bench, script, 0, x25519_fields(bench, 0, h.rng.bytes(32)), "x25519");
  expect_model(job, pri::ST_OK);
  sw.wait_all(kJobBound);
  measure("x25519_compute_cycles", job.cycles);
  measure("x25519_doorbell_to_completion", job.record_cycle - job.doorbell_cycle);
  expect_status(job, pri::ST_OK);
}

// =============================================================================
// Units of the split tests
// =============================================================================

// A unit starts from reset with a seed of its own for the harness draws and
// words of its own counted from the reset, so it runs the same keys, inputs
// and nonces alone in a shard as in the whole test
void start_unit(Bench& bench, WordScript& script, unsigned unit) {
  Harness& h = bench.h;
  uint64_t seed = unit_seed(bench.seed, unit);
  h.rng = Rng(seed);
  script.restart();
  for (uint64_t i = 0; i < 4096; ++i)
    script.overrides[script.next + i] = unit_seed(seed, unsigned(i));
  bring_up(bench);
  bench.sw.forget();
  enable_error_irqs(h);
}

// =============================================================================
// Every opcode on every curve with random keys
// =============================================================================

// One unit for each NIST curve and window width, and one for X25519. The
// WIDTH write of a unit comes before its jobs load, so its verifications
// run at that width.
TOP_TEST(ecc_curves, 60000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  const std::vector<uint64_t> curve_cost = {3, 8, 20};
  std::vector<uint64_t> costs;
  for (uint8_t curve : kNistCurves)
    for (unsigned trial = 0; trial < 3; ++trial) costs.push_back(curve_cost[curve]);
  costs.push_back(2);
  Shard shard = shard_of(h);

  std::map<std::string, uint32_t> cycles;
  for (unsigned unit : shard_units(shard, costs)) {
    start_unit(bench, script, unit);
    sw.setup_ring(0, 5);
    sw.setup_ring(2, 5);
    std::vector<Job*> jobs;

    if (unit < 9) {
      uint8_t curve = kNistCurves[unit / 3];
      unsigned trial = unit % 3;
      pri::CurveSize size = pri::curve_size(curve);
      std::string name = pri::curve_name(curve);
      unsigned field_digest = std::min(size.field_bytes, 64u);
      CurveKey key = make_curve_key(h.rng, curve);
      load_curve_key(bench, 0, key, 0x01);
      h.reg_write(reg::kWidth, 2 + 2 * trial);

      // Digests of L octets, 64 (truncated below P-521), none and 20
      std::vector<unsigned> lengths = trial == 0 ? std::vector<unsigned>{field_digest}
                                      : trial == 1 ? std::vector<unsigned>{64u}
                                                   : std::vector<unsigned>{0u, 20u};
      for (unsigned length : lengths) {
        jobs.push_back(&submit_curve(bench, script, 0, sign_fields(bench, curve, 0, h.rng.bytes(length)),
                                     format("%s_sign_digest_%u", name.c_str(), length)));
        expect_model(*jobs.back(), pri::ST_OK);
      }

      // OpenSSL signatures, good and tampered, on ring 2
      CurveKey signer = make_curve_key(h.rng, curve);
      Octets digest = h.rng.bytes(trial == 2 ? 64 : field_digest);
      pri::Signature sig = seeded_signature(h.rng, curve, signer.scalar, digest);
      Octets pair = pri::pair_octets(curve, sig.r, sig.s);
      jobs.push_back(&submit_curve(bench, script, 2,
                                   verify_fields(bench, curve, point_pair(curve, signer.pub), digest, pair),
                                   format("%s_verify_width_%u", name.c_str(), 2 + 2 * trial)));
      expect_model(*jobs.back(), pri::ST_OK);
      Octets bad_digest = tampered(digest, h.rng, 0, std::min<size_t>(digest.size(), size.field_bytes));
      jobs.push_back(&submit_curve(bench, script, 2,
                                   verify_fields(bench, curve, point_pair(curve, signer.pub), bad_digest, pair),
                                   format("%s_verify_tampered_width_%u", name.c_str(), 2 + 2 * trial)));
      expect_model(*jobs.back(), pri::ST_SIG_INVALID);

      CurveKey peer = make_curve_key(h.rng, curve);
      jobs.push_back(&submit_curve(bench, script, 0, ecdh_fields(bench, curve, 0, point_pair(curve, peer.pub)),
                                   format("%s_ecdh_%u", name.c_str(), trial)));
      expect_model(*jobs.back(), pri::ST_OK);
    } else {
      CurveKey x_key = make_curve_key(h.rng, pri::CURVE_X25519);
      load_curve_key(bench, 0, x_key, 0x01);
      for (unsigned trial = 0; trial < 5; ++trial) {
        Octets u = h.rng.bytes(trial == 4 ? 17 : 32);
        if (trial % 2 == 1) u[0] |= 0x80;
        jobs.push_back(&submit_curve(bench, script, 0, x25519_fields(bench, 0, u),
                                     format("x25519_%u", trial)));
        expect_model(*jobs.back(), pri::ST_OK);
      }
    }
    sw.wait_jobs(jobs, kJobBound);

    for (Job* job : jobs) {
      TB_CHECK(job->status == job->expected.status, "job %s ended with %s", job->name.c_str(),
               pri::status_name(job->status));
      std::string label = job->name.substr(0, job->name.find('_', 6));
      if (job->status == pri::ST_OK) cycles[label] = std::max(cycles[label], job->cycles);
      std::printf("job %s: %s, %u compute cycles\n", job->name.c_str(),
                  pri::status_name(job->status), job->cycles);
    }
    check_no_fault(bench, 0);
    std::printf("UNIT %u\n", unit);
  }
  for (const auto& [label, value] : cycles) measure("ecc_curves_" + label + "_compute_cycles", value);
  print_checked();
}

// =============================================================================
// Special points: x = 0 on P-256, small orders on Curve25519, wide P-521 pairs
// =============================================================================

// u of a point of order 8 on Curve25519, as l P for a random curve point P
Octets order_eight_u(Rng& rng) {
  BIGNUM* l = nullptr;
  BN_dec2bn(&l, "7237005577332262213973186563042994240857116359379907606001950938285454250989");
  Octets l_octets(size_t(BN_num_bytes(l)));
  BN_bn2bin(l, l_octets.data());
  BN_free(l);
  const Octets& p = pri::curve_params(pri::CURVE_X25519).p;
  for (;;) {
    Octets u = random_scalar(rng, p);
    Octets torsion = pri::x25519_ladder(l_octets, u, 253);
    // P on the twist gives a point of another order, which 2 T can tell
    if (torsion.empty()) continue;
    Octets doubled = pri::x25519_ladder({2}, torsion, 2);
    Octets eight = pri::x25519_ladder({8}, torsion, 4);
    if (!doubled.empty() && eight.empty()) return torsion;
  }
}

TOP_TEST(ecc_points, 20000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  script.restart();
  bring_up(bench);
  enable_error_irqs(h);
  sw.setup_ring(0, 5);

  // P-256 peer point (0, sqrt(b))
  CurveKey key = make_curve_key(h.rng, pri::CURVE_P256);
  load_curve_key(bench, 0, key, 0x01);
  Octets root = pri::ec_lift_x(pri::CURVE_P256, {});
  TB_CHECK(!root.empty(), "P-256 has no point with x = 0");
  Job& zero_x = submit_curve(bench, script, 0,
                             ecdh_fields(bench, pri::CURVE_P256, 0, pri::pair_octets(pri::CURVE_P256, {}, root)),
                             "ecdh_x_zero");
  expect_model(zero_x, pri::ST_OK);
  Octets p256 = pri::curve_params(pri::CURVE_P256).p;
  BIGNUM* neg = BN_bin2bn(root.data(), int(root.size()), nullptr);
  BIGNUM* pbn = BN_bin2bn(p256.data(), int(p256.size()), nullptr);
  BN_sub(neg, pbn, neg);
  Octets other_root(size_t(BN_num_bytes(neg)));
  BN_bn2bin(neg, other_root.data());
  BN_free(neg);
  BN_free(pbn);
  Job& zero_x_neg = submit_curve(
      bench, script, 0,
      ecdh_fields(bench, pri::CURVE_P256, 0, pri::pair_octets(pri::CURVE_P256, {}, other_root)),
      "ecdh_x_zero_negated");
  expect_model(zero_x_neg, pri::ST_OK);

  // A write error on the second beat of the secret, and of a signature's s
  {
    CurveKey peer = make_curve_key(h.rng, pri::CURVE_P256);
    pri::Descriptor fields = ecdh_fields(bench, pri::CURVE_P256, 0, point_pair(pri::CURVE_P256, peer.pub));
    h.mem.add_write_error(fields.result_addr + 16, fields.result_addr + 32);
    expect_model(submit_curve(bench, script, 0, fields, "ecdh_write_error"), pri::ST_AXI_WRITE);
    fields = sign_fields(bench, pri::CURVE_P256, 0, h.rng.bytes(32));
    h.mem.add_write_error(fields.result_addr + 48, fields.result_addr + 64);
    expect_model(submit_curve(bench, script, 0, fields, "sign_write_error"), pri::ST_AXI_WRITE);
  }

  // Q = G with e = r, so u1 = u2 and the double scalar loop adds equal points
  for (uint8_t curve : {pri::CURVE_P256, pri::CURVE_P384}) {
    const pri::CurveParams& params = pri::curve_params(curve);
    Octets k = random_scalar(h.rng, params.n);
    Octets x1 = pri::ec_base_multiply(curve, k).x;
    BIGNUM* r_bn = BN_bin2bn(x1.data(), int(x1.size()), nullptr);
    BIGNUM* n_bn = BN_bin2bn(params.n.data(), int(params.n.size()), nullptr);
    BN_CTX* ctx = BN_CTX_new();
    BN_nnmod(r_bn, r_bn, n_bn, ctx);
    Octets digest(pri::curve_size(curve).field_bytes);
    BN_bn2binpad(r_bn, digest.data(), int(digest.size()));
    BN_free(r_bn);
    BN_free(n_bn);
    BN_CTX_free(ctx);
    pri::Signature sig;
    TB_CHECK(pri::openssl_ecdsa_sign_nonce(curve, {1}, digest, k, &sig), "signature with d = 1");
    Job& job = submit_curve(bench, script, 0,
                            verify_fields(bench, curve, pri::pair_octets(curve, params.gx, params.gy),
                                          digest, pri::pair_octets(curve, sig.r, sig.s)),
                            std::string(pri::curve_name(curve)) + "_verify_q_g_e_r");
    expect_model(job, pri::ST_OK);
  }

  // Curve25519: small orders, non-canonical forms and bit 255
  CurveKey x_key = make_curve_key(h.rng, pri::CURVE_X25519);
  load_curve_key(bench, 1, x_key, 0x01);
  const Octets& p = pri::curve_params(pri::CURVE_X25519).p;
  Octets eight = pri::pad_octets(order_eight_u(h.rng), 32);
  auto with_top = [](Octets value) {
    value = pri::pad_octets(value, 32);
    value[0] |= 0x80;
    return value;
  };
  Octets p_minus_1 = p;
  p_minus_1.back() -= 1;
  Octets p_plus_1 = p;
  p_plus_1.back() += 1;
  std::vector<std::pair<std::string, Octets>> small = {
      {"u_0", Octets(32, 0)},         {"u_1", {1}},
      {"u_p_minus_1", p_minus_1},     {"u_p", p},
      {"u_p_plus_1", p_plus_1},       {"u_order_8", eight},
      {"u_order_8_bit255", with_top(eight)}, {"u_0_bit255", with_top({})},
      {"u_1_bit255", with_top({1})},  {"u_empty", {}},
  };
  for (const auto& [name, u] : small) {
    Job& job = submit_curve(bench, script, 0, x25519_fields(bench, 1, u), name);
    expect_model(job, pri::ST_X25519_ZERO);
  }
  for (unsigned trial = 0; trial < 2; ++trial) {
    Octets u = with_top(h.rng.bytes(32));
    Job& job = submit_curve(bench, script, 0, x25519_fields(bench, 1, u),
                            format("u_bit255_%u", trial));
    expect_model(job, pri::ST_OK);
  }
  Job& base = submit_curve(bench, script, 0, x25519_fields(bench, 1, {9}), "u_9");
  expect_model(base, pri::ST_OK);

  // P-521 pairs wider than 521 bits, and P-384 and P-521 compute checks
  CurveKey p521 = make_curve_key(h.rng, pri::CURVE_P521);
  CurveKey p384 = make_curve_key(h.rng, pri::CURVE_P384);
  load_curve_key(bench, 2, p521, 0x01);
  load_curve_key(bench, 3, p384, 0x01);
  Octets wide = point_pair(pri::CURVE_P521, p521.pub);
  wide[13] = 0x01;
  expect_model(submit_curve(bench, script, 0, ecdh_fields(bench, pri::CURVE_P521, 2, wide),
                            "p521_x_529_bits"),
               pri::ST_OPERAND_LONG);
  wide = point_pair(pri::CURVE_P521, p521.pub);
  wide[80 + 14] |= 0x02;
  expect_model(submit_curve(bench, script, 0, ecdh_fields(bench, pri::CURVE_P521, 2, wide),
                            "p521_y_522_bits"),
               pri::ST_OPERAND_LONG);
  Octets digest = h.rng.bytes(64);
  pri::Signature sig = seeded_signature(h.rng, pri::CURVE_P521, p521.scalar, digest);
  Octets wide_sig = pri::pair_octets(pri::CURVE_P521, sig.r, sig.s);
  wide_sig[80] = 0x80;
  expect_model(submit_curve(bench, script, 0,
                            verify_fields(bench, pri::CURVE_P521, point_pair(pri::CURVE_P521, p521.pub),
                                          digest, wide_sig),
                            "p521_s_wide"),
               pri::ST_OPERAND_LONG);
  for (uint8_t curve : {pri::CURVE_P384, pri::CURVE_P521}) {
    std::string name = pri::curve_name(curve);
    const pri::CurveParams& params = pri::curve_params(curve);
    const CurveKey& owner = curve == pri::CURVE_P384 ? p384 : p521;
    unsigned slot = curve == pri::CURVE_P384 ? 3 : 2;
    expect_model(submit_curve(bench, script, 0,
                              ecdh_fields(bench, curve, slot, pri::pair_octets(curve, params.p, {1})),
                              name + "_x_equal_p"),
                 pri::ST_OPERAND_RANGE);
    expect_model(submit_curve(bench, script, 0,
                              ecdh_fields(bench, curve, slot, pri::pair_octets(curve, {}, {})),
                              name + "_infinity"),
                 pri::ST_POINT_INFINITY);
    Octets q = point_pair(curve, owner.pub);
    q.back() ^= 1;
    expect_model(submit_curve(bench, script, 0, ecdh_fields(bench, curve, slot, q),
                              name + "_off_curve"),
                 pri::ST_POINT_OFF_CURVE);
    expect_model(submit_curve(bench, script, 0,
                              verify_fields(bench, curve, point_pair(curve, owner.pub), digest,
                                            pri::pair_octets(curve, params.n, {1})),
                              name + "_r_equal_n"),
                 pri::ST_SIG_RANGE);
  }
  CurveKey wide_d{pri::CURVE_P521, Octets(66, 0xff), {}};
  wide_d.scalar[0] = 0x01;
  load_curve_key(bench, 4, wide_d, 0x01);
  expect_model(submit_curve(bench, script, 0, sign_fields(bench, pri::CURVE_P521, 4, digest),
                            "p521_d_all_ones"),
               pri::ST_SCALAR_RANGE);
  sw.wait_all(kJobBound);

  for (const auto& job : sw.jobs) {
    TB_CHECK(job->status == job->expected.status, "job %s ended with %s", job->name.c_str(),
             pri::status_name(job->status));
  }
  settle(bench);
  uint32_t irq = h.reg_read(reg::kIrqStatus);
  TB_CHECK(irq & reg::kIrqJobFault, "the result write errors did not set JOB_FAULT");
  h.reg_write(reg::kIrqStatus, reg::kIrqJobFault);
  check_no_fault(bench, error_events(sw));
  print_checked();
}

// =============================================================================
// Zero cycle-count spread, with another ring's job loading beside
// =============================================================================

struct SpreadPlan {
  uint8_t opcode;
  uint8_t curve;
  unsigned jobs;
  uint64_t cost;  // relative compute cycles of one job
};

// Units of four jobs of one opcode and curve on ring 0, with ring 1 kept fed
// throughout, so that jobs load in the other window during the computes
void run_spread(Bench& bench, const std::vector<SpreadPlan>& plans) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  const unsigned batch = 4;

  struct Unit {
    const SpreadPlan* plan;
    unsigned first;
    unsigned jobs;
  };
  std::vector<Unit> units;
  std::vector<uint64_t> costs;
  for (const SpreadPlan& plan : plans) {
    for (unsigned first = 0; first < plan.jobs; first += batch) {
      units.push_back({&plan, first, std::min(batch, plan.jobs - first)});
      costs.push_back(plan.cost * units.back().jobs);
    }
  }
  // Two units in strict order: a P-256 signature then two RSA-1024 CRT jobs,
  // and one RSA_CRT then two signatures. The signatures and the RSA_CRT jobs
  // join the counts of their opcodes, so a job after the other kind of job
  // must take the same cycles as one after its own kind.
  units.push_back({nullptr, 0, 3});
  costs.push_back(6);
  units.push_back({nullptr, 1, 3});
  costs.push_back(8);
  Shard shard = shard_of(h);

  std::map<std::string, std::set<uint32_t>> counts;
  std::map<std::string, unsigned> finished;
  bool failed = false;
  auto score = [&](const Job& job, const std::string& name) {
    std::printf("job %s: %s, %u compute cycles\n", job.name.c_str(), pri::status_name(job.status),
                job.cycles);
    if (job.status != pri::ST_OK) {
      failed = true;
      return;
    }
    counts[name].insert(job.cycles);
    ++finished[name];
    std::printf("ONE %s %u\n", name.c_str(), job.cycles);
  };

  for (unsigned index : shard_units(shard, costs)) {
    const Unit& unit = units[index];
    if (!unit.plan) {
      start_unit(bench, script, index);
      sw.setup_ring(0, 3);
      CurveKey key = make_curve_key(h.rng, pri::CURVE_P256);
      load_curve_key(bench, 0, key, 0x01);
      RsaKey rsa = seeded_rsa_key(h.rng, 1024);
      TB_CHECK(h.key_load(1, rsa_crt_beats(rsa, 1024)), "the model refused the RSA key");
      h.reg_write(reg::kSlotGrant + 4, 0x01);
      for (unsigned step = 0; step < 3; ++step) {
        bool sign = (step == 0) == (unit.first == 0);
        std::string name = format("mixed%u_%u", unit.first, step);
        if (sign) {
          Job& job = submit_curve(bench, script, 0, sign_fields(bench, pri::CURVE_P256, 0, h.rng.bytes(32)),
                                  name);
          expect_model(job, pri::ST_OK);
          sw.wait_jobs({&job}, kJobBound);
          score(job, "sign_P-256");
        } else {
          // RSA_CRT takes two pool words, which the next signature must skip
          h.model.set_random_words(script.peek(2));
          Job& job = submit_op(bench, 0, pri::OP_RSA_CRT, 1024, {random_below(h.rng, rsa.n)}, name,
                               JobOptions().key_slot(1));
          expect_model(job, pri::ST_OK);
          script.advance(2);
          sw.wait_jobs({&job}, kJobBound);
          score(job, "RSA_CRT-1024");
        }
      }
      check_no_fault(bench, 0);
      std::printf("UNIT %u\n", index);
      continue;
    }
    const SpreadPlan& plan = *unit.plan;
    std::string name = std::string(plan.opcode == pri::OP_X25519 ? "x25519" : "sign") + "_" +
                       pri::curve_name(plan.curve);
    start_unit(bench, script, index);
    h.mem.config.latency_min = 20;
    h.mem.config.latency_max = 600;
    sw.setup_ring(0, 3);
    sw.setup_ring(1, 3);

    // The other ring loads a 4,096-bit RSA_PUB with e = 3, which takes no
    // random words, so ring 0's words stay in order
    Bytes n = random_bits(h.rng, 4096, true, true);
    auto feed_other = [&] {
      while (sw.free_entries(1) > 4)
        submit_op(bench, 1, pri::OP_RSA_PUB, 4096, {n, random_below(h.rng, n), from_u64(3)},
                  "other_load");
    };

    std::vector<Job*> wave;
    for (unsigned i = 0; i < unit.jobs; ++i) {
      CurveKey key = make_curve_key(h.rng, plan.curve);
      load_curve_key(bench, i, key, 0x01);
      unsigned digest_bytes = std::min(pri::curve_size(plan.curve).field_bytes, 64u);
      pri::Descriptor fields = plan.opcode == pri::OP_X25519
                                   ? x25519_fields(bench, i, h.rng.bytes(32))
                                   : sign_fields(bench, plan.curve, i, h.rng.bytes(digest_bytes));
      wave.push_back(&submit_curve(bench, script, 0, fields,
                                   format("%s_%u", name.c_str(), unit.first + i)));
      expect_model(*wave.back(), pri::ST_OK);
    }
    uint64_t last_progress = h.cycle();
    size_t last_done = 0;
    for (;;) {
      feed_other();
      size_t done = 0;
      for (Job* job : wave) done += job->done ? 1 : 0;
      if (done == wave.size()) break;
      if (done != last_done) {
        last_done = done;
        last_progress = h.cycle();
      }
      TB_CHECK(h.cycle() - last_progress < kJobBound, "watchdog: %s wave from job %u stalled",
               name.c_str(), unit.first);
      h.step(64);
      sw.poll_all();
    }
    sw.wait_all(kJobBound);

    for (Job* job : wave) score(*job, name);
    std::printf("UNIT %u\n", index);
  }

  for (const auto& [name, seen] : counts) {
    std::string list;
    for (uint32_t value : seen) list += format(" %u", value);
    std::printf("%s: %u jobs, compute cycles%s\n", name.c_str(), finished[name], list.c_str());
    measure("spread_" + name + "_cycles", *seen.rbegin());
    measure("spread_" + name + "_distinct", seen.size());
    if (seen.size() != 1) failed = true;
  }
  TB_CHECK(!failed, "an opcode showed more than one compute cycle count or a failed job");
  print_checked();
}

TOP_TEST(ecc_spread, 200000000) {
  run_spread(bench, {{pri::OP_ECDSA_SIGN, pri::CURVE_P256, 50, 3},
                     {pri::OP_X25519, pri::CURVE_X25519, 50, 2},
                     {pri::OP_ECDSA_SIGN, pri::CURVE_P384, 20, 8},
                     {pri::OP_ECDSA_SIGN, pri::CURVE_P521, 20, 20}});
}

// =============================================================================
// Pool reservation with a slow entropy source
// =============================================================================

TOP_TEST(ecc_pool, 20000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  script.restart();

  // About one word in 20,000 cycles, so fewer than ten words arrive while one
  // P-256 signature computes
  h.ent.stall = 0.99995;
  bring_up(bench);
  enable_error_irqs(h);
  sw.setup_ring(0, 3);
  sw.setup_ring(1, 2);
  CurveKey small = make_curve_key(h.rng, pri::CURVE_P256);
  CurveKey large = make_curve_key(h.rng, pri::CURVE_P521);
  load_curve_key(bench, 0, small, 0x01);
  load_curve_key(bench, 1, large, 0x02);

  // The order of the two rings' word takes is free, so each result is judged
  // by OpenSSL alone
  auto submit = [&](unsigned ring, const pri::Descriptor& fields, const std::string& name) -> Job& {
    Job& job = submit_curve(bench, script, ring, fields, name);
    job.scored = true;
    return job;
  };
  unsigned count = 0;
  auto fill_ring0 = [&] {
    while (sw.free_entries(0) > 4)
      submit(0, sign_fields(bench, pri::CURVE_P256, 0, h.rng.bytes(32)), format("p256_%u", count++));
  };
  fill_ring0();
  h.step(2000);
  Job& wide = submit(1, sign_fields(bench, pri::CURVE_P521, 1, h.rng.bytes(64)), "p521");
  uint64_t start = h.cycle();
  while (!wide.done && h.cycle() - start < 6000000) {
    h.step(64);
    sw.poll_all();
    fill_ring0();
  }
  TB_CHECK(wide.done, "ring 1's P-521 signature did not complete within 6,000,000 cycles while "
                      "ring 0 signed %u times", count);
  measure("pool_p521_wait_cycles", wide.record_cycle - start);
  h.ent.stall = 0.0;
  sw.wait_all(kJobBound);
  for (const auto& job : sw.jobs)
    TB_CHECK(job->status == pri::ST_OK, "job %s ended with %s", job->name.c_str(),
             pri::status_name(job->status));
  print_checked();
}

// =============================================================================
// Malformed curve jobs, then a good job on every ring
// =============================================================================

TOP_TEST(corpus_curve, 60000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  script.restart();
  bring_up(bench);
  enable_error_irqs(h);
  for (unsigned r = 0; r < 8; ++r) sw.setup_ring(r, 6, 1 + r % 3);
  h.mem.config.latency_min = h.mem.config.latency_max = 20;

  pri::CurveCorpusConfig config;
  for (const pri::CorpusSlot& slot : pri::curve_corpus_slots(config)) {
    TB_CHECK(h.key_load(slot.slot, slot.beats), "curve corpus key for slot %u refused", slot.slot);
    h.reg_write(reg::kSlotGrant + 4 * slot.slot, slot.grant);
  }
  std::vector<pri::CorpusCase> corpus = pri::make_curve_corpus(config, h.model);
  for (const auto& c : corpus) {
    for (const auto& region : c.regions) h.mem.poke(region.addr, region.bytes);
    for (const auto& range : c.read_errors) h.mem.add_read_error(range.addr, range.addr + range.length);
  }

  // The rings take random words in an order of their own, so the model's
  // words do not matter here: no case reaches the arithmetic
  std::map<uint8_t, unsigned> seen;
  size_t next = 0;
  uint64_t last_progress = h.cycle();
  size_t finished = 0;
  while (next < corpus.size() || sw.outstanding()) {
    for (unsigned r = 0; r < 8 && next < corpus.size(); ++r) {
      unsigned batch = 0;
      while (next < corpus.size() && sw.free_entries(r) > 0 && batch < 8) {
        const pri::CorpusCase& c = corpus[next++];
        Job& job = sw.submit_desc(r, c.desc, c.name, false);
        if (r == 0 && job.expected.status != c.status)
          fail(format("case %s: the model gives %s on the bench and %s in the corpus",
                      c.name.c_str(), pri::status_name(job.expected.status),
                      pri::status_name(c.status)));
        ++batch;
      }
      if (batch) sw.doorbell(r);
    }
    h.step(32);
    sw.poll_all();
    size_t done = 0;
    for (const auto& job : sw.jobs) done += job->done ? 1 : 0;
    if (done != finished) {
      finished = done;
      last_progress = h.cycle();
    }
    TB_CHECK(h.cycle() - last_progress < kJobBound, "watchdog: curve corpus stalled at case %zu",
             next);
  }
  for (const auto& job : sw.jobs) ++seen[job->status];

  // The next good job on every ring: ECDH, X25519 and ECDSA_VERIFY, whose
  // results do not depend on which random words they take
  CurveKey signer = make_curve_key(h.rng, pri::CURVE_P256);
  std::vector<Job*> good;
  for (unsigned r = 0; r < 8; ++r) {
    pri::Descriptor fields;
    if (r % 3 == 0) {
      CurveKey peer = make_curve_key(h.rng, pri::CURVE_P256);
      fields = ecdh_fields(bench, pri::CURVE_P256, pri::kCurveSlotP256, point_pair(pri::CURVE_P256, peer.pub));
    } else if (r % 3 == 1) {
      fields = x25519_fields(bench, pri::kCurveSlotX25519, h.rng.bytes(32));
    } else {
      Octets digest = h.rng.bytes(32);
      pri::Signature sig = seeded_signature(h.rng, pri::CURVE_P256, signer.scalar, digest);
      fields = verify_fields(bench, pri::CURVE_P256, point_pair(pri::CURVE_P256, signer.pub), digest,
                             pri::pair_octets(pri::CURVE_P256, sig.r, sig.s));
    }
    good.push_back(&submit_curve(bench, script, r, fields, format("good_%u", r)));
  }
  sw.wait_jobs(good, kJobBound);
  for (Job* job : good) expect_status(*job, pri::ST_OK);

  std::string missing;
  for (uint8_t code : pri::curve_corpus_codes()) {
    std::printf("  %-18s %u\n", pri::status_name(code), seen[code]);
    if (seen[code] == 0) missing += std::string(" ") + pri::status_name(code);
  }
  TB_CHECK(missing.empty(), "no curve corpus case returned%s", missing.c_str());

  // The read errors are faults, every other corpus code is an input error
  settle(bench);
  bool any_fault = false;
  for (const auto& job : sw.jobs) any_fault = any_fault || job->status >= 0x40;
  uint32_t irq = h.reg_read(reg::kIrqStatus);
  TB_CHECK(bool(irq & reg::kIrqJobFault) == any_fault, "JOB_FAULT %s with faults %s (IRQ_STATUS %08x)",
           irq & reg::kIrqJobFault ? "set" : "clear", any_fault ? "present" : "absent", irq);
  h.reg_write(reg::kIrqStatus, reg::kIrqJobFault);
  check_no_fault(bench, error_events(sw));
  measure("corpus_curve_cases", corpus.size());
  print_checked();
}

}  // namespace
}  // namespace tb
