// =============================================================================
// test_trace.cpp : operand-memory request traces of secret ladders
// =============================================================================

#include <openssl/bn.h>

#include <array>
#include <memory>

#include "ecc_bench.h"
#include "openssl_ptr.h"
#include "opmem_requests.h"
#include "shards.h"

namespace tb {
namespace {

using pri::Bn;
using pri::Ctx;

constexpr uint64_t kJobBound = 3000000;

// =============================================================================
// Big numbers
// =============================================================================

Bn bn_of(const Bytes& bytes) { return Bn(BN_bin2bn(bytes.data(), int(bytes.size()), nullptr)); }

Bn bn_word(uint64_t value) {
  Bn out(BN_new());
  BN_set_word(out.get(), value);
  return out;
}

Bn bn_copy(const BIGNUM* value) { return Bn(BN_dup(value)); }

Bytes bytes_of(const BIGNUM* value) {
  Bytes out(size_t(BN_num_bytes(value)));
  if (!out.empty()) BN_bn2bin(value, out.data());
  return out;
}

uint64_t low_word(const BIGNUM* value) {
  Bytes bytes = bytes_of(value);
  uint64_t word = 0;
  for (size_t i = bytes.size() > 8 ? bytes.size() - 8 : 0; i < bytes.size(); ++i)
    word = word << 8 | bytes[i];
  return word;
}

std::string bn_hex(const BIGNUM* value) {
  char* text = BN_bn2hex(value);
  std::string out = text ? text : "?";
  OPENSSL_free(text);
  return out;
}

// =============================================================================
// Ladder bit patterns
// =============================================================================

enum Pattern { PATTERN_ZEROS, PATTERN_ONES, PATTERN_EVEN, PATTERN_ODD };
const Pattern kPatterns[] = {PATTERN_ZEROS, PATTERN_ONES, PATTERN_EVEN, PATTERN_ODD};
const char* const kPatternNames[] = {"zeros", "ones", "even_bits", "odd_bits"};

// Bits top..0 of the pattern
Bn pattern_value(Pattern pattern, int top) {
  Bn out(BN_new());
  BN_zero(out.get());
  for (int bit = 0; bit <= top; ++bit) {
    bool set = pattern == PATTERN_ONES || (pattern == PATTERN_EVEN && bit % 2 == 0) ||
               (pattern == PATTERN_ODD && bit % 2 == 1);
    if (set) BN_set_bit(out.get(), bit);
  }
  return out;
}

// Ladder bits top..low of value that equal those of the pattern
unsigned agreeing_bits(const BIGNUM* value, const BIGNUM* pattern, int top, int low = 0) {
  unsigned count = 0;
  for (int bit = low; bit <= top; ++bit)
    if (BN_is_bit_set(value, bit) == BN_is_bit_set(pattern, bit)) ++count;
  return count;
}

// The value in [low, high] that agrees with the pattern in the most of bits
// top..0, by a walk over the bits that tracks whether the value still
// equals the prefix of either bound
Bn closest_in(const BIGNUM* low, const BIGNUM* high, const BIGNUM* pattern, int top) {
  TB_CHECK(BN_cmp(low, high) <= 0 && BN_num_bits(high) <= top + 1, "bad interval for bit %d", top);
  const int states = 4;  // bit 0: equal to low so far, bit 1: equal to high so far
  std::vector<std::array<int, states>> best(size_t(top) + 2);
  best[0].fill(0);
  auto allowed = [&](int bit, int state, int value) {
    if ((state & 1) && value < BN_is_bit_set(low, bit)) return false;
    if ((state & 2) && value > BN_is_bit_set(high, bit)) return false;
    return true;
  };
  auto next_state = [&](int bit, int state, int value) {
    int next = 0;
    if ((state & 1) && value == BN_is_bit_set(low, bit)) next |= 1;
    if ((state & 2) && value == BN_is_bit_set(high, bit)) next |= 2;
    return next;
  };
  // best[i][state]: most agreeing bits among bits i-1..0
  for (int bit = 0; bit <= top; ++bit) {
    for (int state = 0; state < states; ++state) {
      int score = -1;
      for (int value = 0; value < 2; ++value) {
        if (!allowed(bit, state, value)) continue;
        int below = best[size_t(bit)][size_t(next_state(bit, state, value))];
        if (below < 0) continue;
        score = std::max(score, below + (value == BN_is_bit_set(pattern, bit) ? 1 : 0));
      }
      best[size_t(bit) + 1][size_t(state)] = score;
    }
  }
  TB_CHECK(best[size_t(top) + 1][3] >= 0, "empty interval");
  Bn value(BN_new());
  BN_zero(value.get());
  int state = 3;
  for (int bit = top; bit >= 0; --bit) {
    int chosen = -1;
    int wanted = BN_is_bit_set(pattern, bit);
    for (int pick : {wanted, 1 - wanted}) {
      if (!allowed(bit, state, pick)) continue;
      int below = best[size_t(bit)][size_t(next_state(bit, state, pick))];
      int want = best[size_t(bit) + 1][size_t(state)] -
                 (pick == BN_is_bit_set(pattern, bit) ? 1 : 0);
      if (below >= 0 && below == want) {
        chosen = pick;
        break;
      }
    }
    TB_CHECK(chosen >= 0, "no bit value at %d", bit);
    if (chosen) BN_set_bit(value.get(), bit);
    state = next_state(bit, state, chosen);
  }
  return value;
}

// =============================================================================
// Traces of one operation
// =============================================================================

struct Verdicts {
  std::vector<std::string> problems;

  void same(const Trace& reference, const Trace& trace, size_t length = 0) {
    std::string difference = compare_traces(reference, trace, length);
    if (difference.empty()) {
      std::printf("trace %s equals %s over %zu cycles\n", trace.name.c_str(), reference.name.c_str(),
                  length ? length : trace.cycles.size());
    } else {
      std::printf("trace %s differs from %s: %s\n", trace.name.c_str(), reference.name.c_str(),
                  difference.c_str());
      problems.push_back(trace.name + " against " + reference.name);
    }
  }
};

void report(const Trace& trace, const Job& job) {
  std::printf("job %-24s %-16s %7u compute cycles, trace from cycle %llu: %s\n", job.name.c_str(),
              pri::status_name(job.status), job.cycles, (unsigned long long)trace.first,
              trace.summary().c_str());
}

Trace traced_job(Bench& bench, TraceRecorder& recorder, const std::function<Job&()>& submit,
                 uint8_t expected, uint32_t* cycles) {
  recorder.start();
  Job& job = submit();
  TB_CHECK(job.expected.status == expected, "case %s: the model gives %s (%s), the case was built for %s",
           job.name.c_str(), pri::status_name(job.expected.status), job.expected.note.c_str(),
           pri::status_name(expected));
  bench.sw.wait_jobs({&job}, kJobBound);
  Trace trace = recorder.stop(job.name);
  TB_CHECK(job.status == expected, "job %s ended with %s, expected %s", job.name.c_str(),
           pri::status_name(job.status), pri::status_name(expected));
  TB_CHECK(!trace.cycles.empty(), "job %s made no compute-side request", job.name.c_str());
  report(trace, job);
  *cycles = job.cycles;
  return trace;
}

void print_one(const char* name, const Trace& trace, uint32_t cycles) {
  std::printf("ONE %s_trace %016llx\n", name, (unsigned long long)trace.hash());
  std::printf("ONE %s_compute %u\n", name, cycles);
}

// =============================================================================
// RSA-1024 CRT
// =============================================================================

constexpr unsigned kCrtBits = 1024;
constexpr int kCrtTop = 576;      // ladder bits 576..0 of 64 sp + 65 steps, sp = 8
constexpr int kCrtKeyBits = 512;  // bits below this one come from dp

// A valid key whose primes share their top 100 bits, so one r gives both
// blinded exponents the same top bits
RsaKey close_prime_key(Rng& rng) {
  for (;;) {
    RsaKey key;
    key.p = seeded_prime(rng, kCrtBits / 2);
    Bn start = bn_of(key.p);
    Bn gap = bn_of(random_bits(rng, 410));
    BN_sub(start.get(), start.get(), gap.get());
    key.q = prime_below(bytes_of(start.get()));
    if (complete_rsa_key(key, 65537) && bit_length(key.n) == kCrtBits) return key;
  }
}

// Key whose exponents, with r_p = r_q = r, blind to exactly the target,
// dp = T - r (p - 1). e does not open the result, so the job computes the
// whole signature and verify and then fails its verify. Returns false when
// no 512-bit p fits the target with r below 2^64.
bool pattern_key(const BIGNUM* target, RsaKey* key, uint64_t* r) {
  Ctx ctx(BN_CTX_new());
  // r for p near 0.9 * 2^512
  Bn near(BN_new());
  BN_set_bit(near.get(), 512);
  Bn tenth = bn_copy(near.get());
  BN_div_word(tenth.get(), 10);
  BN_sub(near.get(), near.get(), tenth.get());
  Bn quotient(BN_new());
  BN_div(quotient.get(), nullptr, target, near.get(), ctx.get());
  if (BN_num_bits(quotient.get()) > 64 || BN_is_zero(quotient.get())) return false;
  *r = low_word(quotient.get());
  Bn factor = bn_word(*r);

  Bn limit(BN_new());
  BN_div(limit.get(), nullptr, target, factor.get(), ctx.get());
  BN_add_word(limit.get(), 2);
  key->p = prime_below(bytes_of(limit.get()));
  key->q = prime_below(key->p);
  Bn p = bn_of(key->p), q = bn_of(key->q);
  Bn exponents[2];
  for (int i = 0; i < 2; ++i) {
    Bn less = bn_copy(i ? q.get() : p.get());
    BN_sub_word(less.get(), 1);
    Bn check(BN_new());
    BN_div(check.get(), nullptr, target, less.get(), ctx.get());
    if (BN_cmp(check.get(), factor.get()) != 0) return false;
    BN_mul(less.get(), less.get(), factor.get(), ctx.get());
    exponents[i] = Bn(BN_new());
    BN_sub(exponents[i].get(), target, less.get());
    if (BN_is_zero(exponents[i].get())) return false;
  }
  Bn n(BN_new());
  BN_mul(n.get(), p.get(), q.get(), ctx.get());
  Bn qinv(BN_mod_inverse(nullptr, q.get(), p.get(), ctx.get()));
  key->n = bytes_of(n.get());
  key->e = from_u64(65537);
  key->d.clear();
  key->dp = bytes_of(exponents[0].get());
  key->dq = bytes_of(exponents[1].get());
  key->qinv = bytes_of(qinv.get());
  return bit_length(key->n) == kCrtBits;
}

Bn blinded_exponent(const Bytes& exponent, const Bytes& prime, uint64_t r) {
  Ctx ctx(BN_CTX_new());
  Bn out = bn_of(prime);
  BN_sub_word(out.get(), 1);
  BN_mul(out.get(), out.get(), bn_word(r).get(), ctx.get());
  BN_add(out.get(), out.get(), bn_of(exponent).get());
  return out;
}

Trace crt_job(Bench& bench, TraceRecorder& recorder, const RsaKey& key, const Bytes& m, uint64_t r,
              const std::string& name, uint8_t expected, uint32_t* cycles) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  h.ent.constant = r;
  size_t words_before = h.ent.accepted().size();
  bring_up(bench);
  sw.forget();
  sw.setup_ring(0, 2);
  TB_CHECK(h.key_load(0, rsa_crt_beats(key, kCrtBits)), "the model refused the key of %s",
           name.c_str());
  h.reg_write(reg::kSlotGrant, 0x01);
  h.model.set_random_words({r, r});
  Trace trace = traced_job(
      bench, recorder,
      [&]() -> Job& {
        return submit_op(bench, 0, pri::OP_RSA_CRT, kCrtBits, {m}, name, JobOptions().key_slot(0));
      },
      expected, cycles);
  h.model.clear_random_words();
  for (size_t i = words_before; i < h.ent.accepted().size(); ++i)
    TB_CHECK(h.ent.accepted()[i].data == r, "job %s: a random word %016llx entered the pool, not r", name.c_str(),
             (unsigned long long)h.ent.accepted()[i].data);
  return trace;
}

// r whose blinded exponents agree best with the target in the bits above
// the 512 that the key gives. Those follow r (p - 1), so r is tried for the
// target and for it with up to four top bits cleared, which the largest r
// may not reach, and its neighbours.
uint64_t best_blinding_word(const RsaKey& key, const BIGNUM* target) {
  Ctx ctx(BN_CTX_new());
  Bn p1 = bn_of(key.p);
  BN_sub_word(p1.get(), 1);
  Bn dp = bn_of(key.dp);
  std::vector<uint64_t> choices = {0, ~0ull};
  Bn trimmed = bn_copy(target);
  for (int cleared = 0; cleared <= 4 && !BN_is_zero(trimmed.get()); ++cleared) {
    if (BN_cmp(trimmed.get(), dp.get()) > 0) {
      Bn above(BN_new()), quotient(BN_new());
      BN_sub(above.get(), trimmed.get(), dp.get());
      BN_div(quotient.get(), nullptr, above.get(), p1.get(), ctx.get());
      if (BN_num_bits(quotient.get()) <= 64) {
        uint64_t r = low_word(quotient.get());
        for (uint64_t near : {r - 1, r, r + 1}) choices.push_back(near);
      }
    }
    BN_clear_bit(trimmed.get(), BN_num_bits(trimmed.get()) - 1);
  }
  uint64_t best = 0;
  unsigned best_agreeing = 0;
  for (uint64_t r : choices) {
    unsigned agreeing =
        agreeing_bits(blinded_exponent(key.dp, key.p, r).get(), target, kCrtTop, kCrtKeyBits) +
        agreeing_bits(blinded_exponent(key.dq, key.q, r).get(), target, kCrtTop, kCrtKeyBits);
    if (agreeing > best_agreeing) {
      best = r;
      best_agreeing = agreeing;
    }
  }
  return best;
}

void run_crt(Bench& bench, TraceRecorder& recorder, Verdicts& verdicts) {
  Harness& h = bench.h;
  RsaKey key = close_prime_key(h.rng);
  Bytes m = random_below(h.rng, key.n);
  std::printf("RSA-1024 CRT key: p %s\n                  q %s\n", hex(key.p, 64).c_str(),
              hex(key.q, 64).c_str());

  // Valid key: r sets the bits above the 512 that dp + r (p - 1) takes from
  // the key. r_p = r_q, and the primes share their top bits, so both ladders
  // get the pattern there.
  std::vector<Trace> valid;
  std::vector<uint32_t> valid_cycles;
  for (Pattern pattern : kPatterns) {
    Bn target = pattern_value(pattern, kCrtTop - 1);
    uint64_t r = best_blinding_word(key, target.get());
    Bn dp_blinded = blinded_exponent(key.dp, key.p, r);
    Bn dq_blinded = blinded_exponent(key.dq, key.q, r);
    std::printf("crt_%s: r %016llx, dp' agrees with the pattern in %u of the 65 ladder bits "
                "above the key's and %u of 577, dq' in %u and %u\n",
                kPatternNames[pattern], (unsigned long long)r,
                agreeing_bits(dp_blinded.get(), target.get(), kCrtTop, kCrtKeyBits),
                agreeing_bits(dp_blinded.get(), target.get(), kCrtTop),
                agreeing_bits(dq_blinded.get(), target.get(), kCrtTop, kCrtKeyBits),
                agreeing_bits(dq_blinded.get(), target.get(), kCrtTop));
    uint32_t cycles = 0;
    valid.push_back(crt_job(bench, recorder, key, m, r, format("crt_%s", kPatternNames[pattern]),
                            pri::ST_OK, &cycles));
    valid_cycles.push_back(cycles);
  }

  // Pattern keys: dp' and dq' are the pattern itself, dp = dq = 1 with r = 0
  // for the zeros (dp = 0 is an input error)
  std::vector<Trace> spoilt;
  for (Pattern pattern : kPatterns) {
    Bn full = pattern_value(pattern, kCrtTop - 1);
    Bn exponent = bn_copy(full.get());
    RsaKey spoilt_key = key;
    uint64_t r = 0;
    if (pattern == PATTERN_ZEROS) {
      spoilt_key.dp = from_u64(1);
      spoilt_key.dq = from_u64(1);
      spoilt_key.d.clear();
      BN_one(exponent.get());
    } else {
      while (!pattern_key(exponent.get(), &spoilt_key, &r)) {
        BN_clear_bit(exponent.get(), BN_num_bits(exponent.get()) - 1);
        TB_CHECK(!BN_is_zero(exponent.get()), "no pattern key for %s", kPatternNames[pattern]);
      }
    }
    Bn check_p = blinded_exponent(spoilt_key.dp, spoilt_key.p, r);
    Bn check_q = blinded_exponent(spoilt_key.dq, spoilt_key.q, r);
    TB_CHECK(BN_cmp(check_p.get(), exponent.get()) == 0 && BN_cmp(check_q.get(), exponent.get()) == 0,
             "pattern key %s does not blind to its exponent", kPatternNames[pattern]);
    std::printf("crt_key_%s: r %016llx, dp' = dq' = %s, %u of 577 ladder bits agree with the "
                "pattern\n",
                kPatternNames[pattern], (unsigned long long)r, bn_hex(exponent.get()).c_str(),
                agreeing_bits(exponent.get(), full.get(), kCrtTop));
    uint32_t cycles = 0;
    spoilt.push_back(crt_job(bench, recorder, spoilt_key, m, r,
                             format("crt_key_%s", kPatternNames[pattern]), pri::ST_VERIFY_FAIL,
                             &cycles));
    std::printf("ONE ct_crt1024_fail_compute %u\n", cycles);
  }

  for (size_t i = 1; i < valid.size(); ++i) verdicts.same(valid[0], valid[i]);
  for (size_t i = 0; i < valid.size(); ++i)
    if (valid_cycles[i] != valid_cycles[0])
      verdicts.problems.push_back(format("RSA_CRT compute cycles %u and %u", valid_cycles[0],
                                         valid_cycles[i]));
  for (size_t i = 1; i < spoilt.size(); ++i) verdicts.same(spoilt[0], spoilt[i]);

  // The failing jobs run the same commands up to their verify check
  for (const Trace& trace : spoilt) {
    if (trace.cycles.size() > valid[0].cycles.size()) {
      std::printf("trace %s is %zu cycles, longer than the valid key's %zu\n", trace.name.c_str(),
                  trace.cycles.size(), valid[0].cycles.size());
      verdicts.problems.push_back(trace.name + " longer than the valid trace");
    } else {
      verdicts.same(valid[0], trace, trace.cycles.size());
    }
  }
  print_one("ct_crt1024", valid[0], valid_cycles[0]);
  std::printf("ONE ct_crt1024_fail_trace %016llx\n", (unsigned long long)spoilt[0].hash());
  measure("ct_crt1024_compute_cycles", valid_cycles[0]);
  measure("ct_crt1024_trace_cycles", valid[0].cycles.size());
  measure("ct_crt1024_fail_trace_cycles", spoilt[0].cycles.size());
  h.ent.constant.reset();
}

// =============================================================================
// P-256 ECDSA_SIGN
// =============================================================================

struct BlindedNonce {
  Octets k;
  uint64_t r_word = 0;
  Bn scalar;
  unsigned agreeing = 0;
};

// Nonce k and word r_k whose ladder scalar a' = k + (r_k + c) n is closest to
// 2^(t + 65) plus the pattern. k stays at most (n - 1) / 2 so the fold keeps
// it, and m = r_k + c is odd, so m fixes the top bits and k the rest.
BlindedNonce blinded_nonce(uint8_t curve, Pattern pattern) {
  Ctx ctx(BN_CTX_new());
  const Octets& n_octets = pri::curve_params(curve).n;
  Bn n = bn_of(n_octets);
  Bn c = bn_of(pri::blinding_constant(curve));
  const int top = BN_num_bits(n.get()) + 65;
  Bn half = bn_copy(n.get());
  BN_rshift1(half.get(), half.get());
  Bn target = pattern_value(pattern, top - 1);
  BN_set_bit(target.get(), top);

  Bn m_low = bn_copy(c.get());
  if (!BN_is_odd(m_low.get())) BN_add_word(m_low.get(), 1);
  Bn m_high = bn_copy(c.get());
  Bn span(BN_new());
  BN_set_bit(span.get(), 64);
  BN_sub_word(span.get(), 1);
  BN_add(m_high.get(), m_high.get(), span.get());
  if (!BN_is_odd(m_high.get())) BN_sub_word(m_high.get(), 1);

  Bn m_near(BN_new());
  BN_div(m_near.get(), nullptr, target.get(), n.get(), ctx.get());
  std::vector<Bn> choices;
  for (int offset = -3; offset <= 3; ++offset) {
    Bn m = bn_copy(m_near.get());
    if (offset < 0) BN_sub_word(m.get(), static_cast<BN_ULONG>(-offset));
    if (offset > 0) BN_add_word(m.get(), static_cast<BN_ULONG>(offset));
    choices.push_back(std::move(m));
  }
  choices.push_back(bn_copy(m_low.get()));
  choices.push_back(bn_copy(m_high.get()));

  BlindedNonce best;
  for (const Bn& m : choices) {
    if (!BN_is_odd(m.get()) || BN_cmp(m.get(), m_low.get()) < 0 || BN_cmp(m.get(), m_high.get()) > 0)
      continue;
    Bn low(BN_new()), high(BN_new());
    BN_mul(low.get(), m.get(), n.get(), ctx.get());
    BN_add(high.get(), low.get(), half.get());
    BN_add_word(low.get(), 1);
    Bn scalar = closest_in(low.get(), high.get(), target.get(), top);
    unsigned agreeing = agreeing_bits(scalar.get(), target.get(), top - 1);
    if (best.scalar && agreeing <= best.agreeing) continue;
    Bn k(BN_new()), r(BN_new());
    BN_mul(k.get(), m.get(), n.get(), ctx.get());
    BN_sub(k.get(), scalar.get(), k.get());
    BN_sub(r.get(), m.get(), c.get());
    best.k = bytes_of(k.get());
    best.r_word = low_word(r.get());
    best.scalar = std::move(scalar);
    best.agreeing = agreeing;
  }
  TB_CHECK(best.scalar, "no nonce for the %s pattern", kPatternNames[pattern]);

  // The model forms the same ladder scalar from k and the word
  Octets model = pri::ladder_scalar(curve, best.k, best.r_word, pri::BLIND_FOLDED);
  TB_CHECK(BN_cmp(bn_of(model).get(), best.scalar.get()) == 0,
           "the model blinds k of the %s pattern to %s, not %s", kPatternNames[pattern],
           hex(model, 100).c_str(), bn_hex(best.scalar.get()).c_str());
  TB_CHECK(pri::ladder_infinity_bit(curve, model) < 0, "the %s scalar meets infinity",
           kPatternNames[pattern]);
  return best;
}

void run_sign(Bench& bench, TraceRecorder& recorder, WordScript& script, Verdicts& verdicts) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  const uint8_t curve = pri::CURVE_P256;
  const unsigned nonce_words = pri::curve_size(curve).words + 1;
  CurveKey key = make_curve_key(h.rng, curve);
  Octets digest = h.rng.bytes(32);

  // Every job's words are placed in the script before the reset, and jobs
  // run one after another, so job i takes the words after those of job i - 1
  script.restart();
  std::vector<BlindedNonce> nonces;
  uint64_t ordinal = script.next;
  for (Pattern pattern : kPatterns) {
    BlindedNonce nonce = blinded_nonce(curve, pattern);
    std::printf("sign_%s: k %s, r_k %016llx, ladder scalar agrees with the pattern in %u of 321 "
                "ladder bits\n",
                kPatternNames[pattern], hex(nonce.k, 64).c_str(), (unsigned long long)nonce.r_word,
                nonce.agreeing);
    std::vector<uint64_t> v = pri::scalar_words(nonce.k, nonce_words);
    for (unsigned w = 0; w < nonce_words; ++w) script.overrides[ordinal++] = v[w];
    script.overrides[ordinal++] = nonce.r_word;
    nonces.push_back(std::move(nonce));
  }
  bring_up(bench);
  sw.forget();
  sw.setup_ring(0, 2);
  load_curve_key(bench, 0, key, 0x01);

  std::vector<Trace> traces;
  std::vector<uint32_t> cycles;
  for (Pattern pattern : kPatterns) {
    TB_CHECK(pri::ecdsa_nonce(curve, script.peek(nonce_words)) == nonces[pattern].k,
             "the nonce words of %s do not give k", kPatternNames[pattern]);
    uint32_t count = 0;
    traces.push_back(traced_job(
        bench, recorder,
        [&]() -> Job& {
          return submit_curve(bench, script, 0, sign_fields(bench, curve, 0, digest),
                              format("sign_%s", kPatternNames[pattern]));
        },
        pri::ST_OK, &count));
    cycles.push_back(count);
  }
  for (size_t i = 1; i < traces.size(); ++i) verdicts.same(traces[0], traces[i]);
  for (size_t i = 1; i < cycles.size(); ++i)
    if (cycles[i] != cycles[0])
      verdicts.problems.push_back(format("ECDSA_SIGN compute cycles %u and %u", cycles[0], cycles[i]));
  print_one("ct_sign256", traces[0], cycles[0]);
  measure("ct_sign256_compute_cycles", cycles[0]);
  measure("ct_sign256_trace_cycles", traces[0].cycles.size());
}

// =============================================================================
// X25519
// =============================================================================

// The ladder runs over bits 254..0 of the clamped key, whose bit 254 is set
// and bits 2..0 clear
void run_x25519(Bench& bench, TraceRecorder& recorder, WordScript& script, Verdicts& verdicts) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  script.restart();
  bring_up(bench);
  sw.forget();
  sw.setup_ring(0, 2);
  Octets u = h.rng.bytes(32);

  std::vector<Trace> traces;
  std::vector<uint32_t> cycles;
  for (Pattern pattern : kPatterns) {
    Bn full = pattern_value(pattern, 254);
    Bn clamped = bn_copy(full.get());
    for (int bit : {0, 1, 2}) BN_clear_bit(clamped.get(), bit);
    BN_set_bit(clamped.get(), 254);
    CurveKey key;
    key.curve = pri::CURVE_X25519;
    key.scalar = pri::pad_octets(bytes_of(clamped.get()), 32);
    load_curve_key(bench, unsigned(pattern), key, 0x01);
    std::printf("x25519_%s: k %s, %u of 255 ladder bits agree with the pattern\n",
                kPatternNames[pattern], hex(key.scalar, 64).c_str(),
                agreeing_bits(clamped.get(), full.get(), 254));
    uint32_t count = 0;
    traces.push_back(traced_job(
        bench, recorder,
        [&]() -> Job& {
          return submit_curve(bench, script, 0, x25519_fields(bench, unsigned(pattern), u),
                              format("x25519_%s", kPatternNames[pattern]));
        },
        pri::ST_OK, &count));
    cycles.push_back(count);
  }
  for (size_t i = 1; i < traces.size(); ++i) verdicts.same(traces[0], traces[i]);
  for (size_t i = 1; i < cycles.size(); ++i)
    if (cycles[i] != cycles[0])
      verdicts.problems.push_back(format("X25519 compute cycles %u and %u", cycles[0], cycles[i]));
  print_one("ct_x25519", traces[0], cycles[0]);
  measure("ct_x25519_compute_cycles", cycles[0]);
  measure("ct_x25519_trace_cycles", traces[0].cycles.size());
}

}  // namespace

// RSA-1024 CRT, P-256 ECDSA_SIGN and X25519 with ladder bits all zero, all
// one and alternating, as far as each can be forced, and the cycle-by-cycle
// compute-side requests of the operand memory compared within each operation.
// Units: the RSA_CRT jobs, the signatures, the X25519 jobs.
TOP_TEST(ct_trace, 60000000) {
  Harness& h = bench.h;
  TraceRecorder recorder(h);
  std::printf("requests read from %s\n", OpmemRequests(h).name().c_str());
  Shard shard = shard_of(h);
  std::vector<unsigned> mine = shard_units(shard, {1200, 520, 330});
  Verdicts verdicts;
  // The script drives the entropy port every cycle once made, so it is made
  // after the RSA_CRT unit, which sets its words itself
  std::unique_ptr<WordScript> script;
  for (unsigned unit : mine) {
    h.rng = Rng(unit_seed(bench.seed, unit));
    if (unit == 0) {
      TB_CHECK(!script, "the RSA_CRT unit runs first");
      run_crt(bench, recorder, verdicts);
    } else {
      if (!script) script = std::make_unique<WordScript>(h, bench.seed);
      if (unit == 1) run_sign(bench, recorder, *script, verdicts);
      if (unit == 2) run_x25519(bench, recorder, *script, verdicts);
    }
    std::printf("UNIT %u\n", unit);
  }
  std::string list;
  for (const std::string& problem : verdicts.problems) list += "; " + problem;
  TB_CHECK(verdicts.problems.empty(), "%zu differences%s", verdicts.problems.size(), list.c_str());
}

}  // namespace tb
