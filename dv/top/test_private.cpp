// =============================================================================
// test_private.cpp : RSA_CRT and DH results, checks and key handling
// =============================================================================

#include <openssl/bn.h>

#include <algorithm>
#include <map>
#include <memory>
#include <set>

#include "bench.h"
#include "shards.h"
#include "verilated.h"

namespace tb {
namespace {

unsigned prime_words(unsigned bits) { return ((bits + 1) / 2 + 63) / 64; }
unsigned modulus_words(unsigned bits) { return (bits + 63) / 64; }

// =============================================================================
// Job bounds
// =============================================================================

// Issue cycles of one product of s words on one half with no overlap: per
// four-word block an A pass, two Q cycles, an M*N pass and the review's
// 29-cycle quotient loop, then the final select
uint64_t product_cycles(unsigned words) {
  uint64_t blocks = (words + 3) / 4;
  return blocks * ((words + 6) / 2 + 2 + (words + 1) / 2 + 29) + 64;
}

// Worked cycles of one RSA_CRT or DH job, whichever is larger at this size.
// Every ladder step is counted as two products for each prime one after the
// other, which is twice the paired issue, and 512 products of the modulus
// cover R^2, Garner, the verify and the range checks.
uint64_t private_job_cycles(unsigned bits) {
  unsigned sp = prime_words(bits);
  unsigned sn = modulus_words(bits);
  uint64_t crt = 2 * (64 * sp + 65) * 2 * product_cycles(sp);
  uint64_t dh = (64 * sn + 65) * 2 * product_cycles(sn);
  return std::max(crt, dh) + 512 * product_cycles(sn);
}

// Descriptor, operand and record transfers at up to 600 cycles of host
// latency, the key copy and two random words at the slowest entropy rate
constexpr uint64_t kTransferCycles = 100000;

// Cycles without a completion before the harness gives up. A job is worked
// on in every cycle once it is the oldest in the pipeline, so the next
// completion comes within one job's worked cycles.
uint64_t job_bound(unsigned bits) { return private_job_cycles(bits) + kTransferCycles; }

// The same limit in WATCHDOG, so a job that stalls ends with ST_WATCHDOG and
// its compute cycles instead of holding the ring
uint64_t guard_jobs(Bench& bench, unsigned bits) {
  bench.h.reg_write(reg::kWatchdog, uint32_t(private_job_cycles(bits) + kTransferCycles / 2));
  return job_bound(bits);
}

// Key through the key-load port, then the slot's grant register
void load_slot(Bench& bench, unsigned slot, const std::vector<uint64_t>& beats, uint8_t grant) {
  TB_CHECK(bench.h.key_load(slot, beats), "the model refused the key for slot %u", slot);
  bench.h.reg_write(reg::kSlotGrant + 4 * slot, grant);
}

Job& crt_job(Bench& bench, unsigned ring, unsigned bits, unsigned slot, const Bytes& m,
             const std::string& name, JobOptions options = {}) {
  return submit_op(bench, ring, pri::OP_RSA_CRT, uint16_t(bits), {m}, name,
                   options.key_slot(slot));
}

Job& dh_job(Bench& bench, unsigned ring, unsigned bits, unsigned slot, const Bytes& g,
            const std::string& name, JobOptions options = {}) {
  return submit_op(bench, ring, pri::OP_DH, uint16_t(bits), {g}, name, options.key_slot(slot));
}

// A record reaches host memory one host latency before its write response,
// and CQ_TAIL, the interrupt bits and the error log follow the response
void wait_records(Bench& bench, unsigned ring) {
  Harness& h = bench.h;
  const Software::Ring& state = bench.sw.rings[ring];
  uint32_t tail = state.cq_head & ((1u << state.size_log2) - 1);
  h.wait([&] { return h.reg_read(reg::ring(ring, reg::kCqTail)) == tail; }, 20000,
         format("CQ_TAIL of ring %u", ring));
}

void expect_ok(const Job& job) {
  TB_CHECK(job.expected.status == pri::ST_OK, "case %s is not a good job for the model (%s: %s)",
           job.name.c_str(), pri::status_name(job.expected.status), job.expected.note.c_str());
}

void expect_model(const Job& job, uint8_t code) {
  TB_CHECK(job.expected.status == code, "case %s: the model gives %s, the case was built for %s",
           job.name.c_str(), pri::status_name(job.expected.status), pri::status_name(code));
}

// The signature also equals OpenSSL's RSA private operation on the same key
void check_against_openssl(Bench& bench, Job& job, const RsaKey& key, const Bytes& m) {
  Harness& h = bench.h;
  job.check = [&h, key, m](const Job& done) {
    if (done.status != pri::ST_OK) return;
    unsigned bytes = result_bytes(done.fields.size_bits);
    Bytes seen = h.mem.peek(done.fields.result_addr, bytes);
    Bytes want = openssl_rsa_decrypt(key, m);
    while (want.size() < bytes) want.insert(want.begin(), 0);
    std::printf("job %s: %u compute cycles\n", done.name.c_str(), done.cycles);
    TB_CHECK(seen == want, "job %s: signature %s, OpenSSL RSA gives %s", done.name.c_str(),
             hex(seen).c_str(), hex(want).c_str());
  };
}

// The DH result also equals BN_mod_exp
void check_dh(Bench& bench, Job& job, const Bytes& p, const Bytes& x, const Bytes& g) {
  Harness& h = bench.h;
  job.check = [&h, p, x, g](const Job& done) {
    if (done.status != pri::ST_OK) return;
    unsigned bytes = result_bytes(done.fields.size_bits);
    Bytes seen = h.mem.peek(done.fields.result_addr, bytes);
    Bytes want = openssl_mod_exp(g.empty() ? Bytes{0} : g, x, p, bytes);
    std::printf("job %s: %u compute cycles\n", done.name.c_str(), done.cycles);
    TB_CHECK(seen == want, "job %s: DH result %s, BN_mod_exp gives %s", done.name.c_str(),
             hex(seen).c_str(), hex(want).c_str());
  };
}

// RSA_CRT and DH jobs of one size with chosen inputs. The CI share runs the
// small RSA_CRT inputs and one DH job, and the long run the rest at 1,024 bits.
// Keys are drawn whatever `only` (or +only=) selects, so a job whose name
// starts with it runs on the same key as in the unfiltered run.
void run_sizes(Bench& bench, const std::vector<unsigned>& sizes, bool all_messages,
               bool extra_1024, const std::string& only = "") {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  std::string picked = h.context()->commandArgsPlusMatch("only=");
  std::string prefix = picked.empty() ? only : picked.substr(picked.find('=') + 1);
  sw.setup_ring(0, 5);
  sw.setup_ring(3, 5);
  unsigned slot = 0;
  for (unsigned bits : sizes) {
    uint64_t bound = guard_jobs(bench, bits);
    RsaKey key = seeded_rsa_key(h.rng, bits);
    load_slot(bench, slot, rsa_crt_beats(key, uint16_t(bits)), 0x01);
    std::vector<std::pair<std::string, Bytes>> messages = {
        {"random", random_below(h.rng, key.n)}, {"n_minus_1", minus_one(key.n)}};
    if (all_messages && bits == 1024) {
      messages.push_back({"zero", Bytes{}});
      messages.push_back({"one", from_u64(1)});
    }
    for (const auto& [label, m] : messages) {
      if (format("crt%u_%s", bits, label.c_str()).find(prefix) != 0) continue;
      Job& job = crt_job(bench, 0, bits, slot, m, format("crt%u_%s", bits, label.c_str()));
      expect_ok(job);
      check_against_openssl(bench, job, key, m);
    }
    ++slot;

    // A key with p below q, at 1,024 bits
    if (extra_1024 && bits == 1024) {
      RsaKey swapped = seeded_rsa_key(h.rng, bits, true);
      load_slot(bench, slot, rsa_crt_beats(swapped, uint16_t(bits)), 0x01);
      Bytes m = random_below(h.rng, swapped.n);
      std::string name = format("crt%u_p_below_q", bits);
      if (name.find(prefix) == 0) {
        Job& job = crt_job(bench, 0, bits, slot, m, name);
        expect_ok(job);
        check_against_openssl(bench, job, swapped, m);
      }
      ++slot;
    }

    Bytes p = seeded_prime(h.rng, bits);
    Bytes x = random_below(h.rng, p);
    load_slot(bench, slot, dh_beats(p, x, uint16_t(bits)), 0x08);
    std::vector<std::pair<std::string, Bytes>> bases = {{"random", random_below(h.rng, p)}};
    if (bits != 1024 || extra_1024) bases.push_back({"p_minus_1", minus_one(p)});
    if (extra_1024 && bits == 1024) {
      bases.push_back({"zero", Bytes(16, 0)});
      bases.push_back({"one", from_u64(1)});
      bases.push_back({"two", from_u64(2)});
    }
    for (const auto& [label, g] : bases) {
      if (format("dh%u_%s", bits, label.c_str()).find(prefix) != 0) continue;
      Job& job = dh_job(bench, 3, bits, slot, g, format("dh%u_%s", bits, label.c_str()));
      expect_ok(job);
      check_dh(bench, job, p, x, g);
    }
    ++slot;
    sw.wait_all(bound);
  }
}

}  // namespace

// =============================================================================
// Results at every size
// =============================================================================

TOP_TEST(private_sizes, 60000000) {
  bring_up(bench);
  run_sizes(bench, {1024}, true, false);
}

// Every job of 1,024 to 3,072 bits and the 4,096-bit jobs, in units of one
// opcode and size (one job at 3,072 and 4,096 bits for DH). Every unit starts
// from reset with the test's seed, so it draws the same keys as the others.
TOP_TEST(private_sizes_long, 900000000) {
  Harness& h = bench.h;
  struct Unit {
    const char* prefix;
    unsigned bits;
    unsigned jobs;
  };
  const Unit units[] = {{"crt1024", 1024, 3},          {"dh1024", 1024, 5},
                        {"crt2048", 2048, 2},          {"dh2048", 2048, 2},
                        {"crt3072", 3072, 2},          {"dh3072_random", 3072, 1},
                        {"dh3072_p_minus_1", 3072, 1}, {"crt4096", 4096, 2},
                        {"dh4096_random", 4096, 1},    {"dh4096_p_minus_1", 4096, 1}};
  // Ladder steps times the square of the words of a step's product
  std::vector<uint64_t> costs;
  for (const Unit& unit : units) {
    bool crt = unit.prefix[0] == 'c';
    uint64_t words = crt ? prime_words(unit.bits) : modulus_words(unit.bits);
    costs.push_back(unit.jobs * (crt ? 2 : 1) * (64 * words + 65) * words * words);
  }
  Shard shard = shard_of(h);
  for (unsigned index : shard_units(shard, costs)) {
    const Unit& unit = units[index];
    h.rng = Rng(bench.seed);
    bring_up(bench);
    bench.sw.forget();
    if (unit.bits == 4096) {
      run_sizes(bench, {4096}, false, false, unit.prefix);
    } else {
      run_sizes(bench, {1024, 2048, 3072}, false, true, unit.prefix);
    }
    std::printf("UNIT %u\n", index);
  }
}

// The 4,096-bit jobs in three processes, so that they run side by side
TOP_TEST(private_sizes_4096_crt, 400000000) {
  bring_up(bench);
  run_sizes(bench, {4096}, false, false, "crt");
}

TOP_TEST(private_sizes_4096_dh, 400000000) {
  bring_up(bench);
  run_sizes(bench, {4096}, false, false, "dh4096_random");
}

TOP_TEST(private_sizes_4096_dh_top, 400000000) {
  bring_up(bench);
  run_sizes(bench, {4096}, false, false, "dh4096_p_minus_1");
}

// =============================================================================
// All-ones words, odd word counts and operands at the top of their range
// =============================================================================

TOP_TEST(private_corners, 80000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  sw.setup_ring(1, 5);

  // Primes 2^512 - k, so p, q and the upper half of N are all-ones words
  RsaKey ones;
  ones.p = prime_below_power(512);
  ones.q = prime_below(ones.p);
  TB_CHECK(complete_rsa_key(ones, 65537), "no CRT key for the all-ones primes");
  TB_CHECK(bit_length(ones.n) == 1024, "all-ones N has %u bits", bit_length(ones.n));
  load_slot(bench, 0, rsa_crt_beats(ones, 1024), 0x02);
  for (const Bytes& m : {minus_one(ones.n), random_below(h.rng, ones.n), all_ones(1023)}) {
    Job& job = crt_job(bench, 1, 1024, 0, m, format("crt_ones_%u", unsigned(sw.jobs.size())));
    expect_ok(job);
    check_against_openssl(bench, job, ones, m);
  }

  // DH primes 2^1024 - k and 2^1088 - k (17 words)
  unsigned slot = 1;
  for (unsigned bits : {1024u, 1088u}) {
    Bytes p = prime_below_power(bits);
    Bytes x = minus_one(minus_one(p));
    load_slot(bench, slot, dh_beats(p, x, uint16_t(bits)), 0x02);
    for (const Bytes& g : {minus_one(p), random_below(h.rng, p)}) {
      Job& job = dh_job(bench, 1, bits, slot, g, format("dh_ones%u_%u", bits, unsigned(sw.jobs.size())));
      expect_ok(job);
      check_dh(bench, job, p, x, g);
    }
    ++slot;
  }

  // Primes of 9 words (1,152 and 1,100 bits) and a DH prime of 17 words
  for (unsigned bits : {1152u, 1100u}) {
    TB_CHECK(prime_words(bits) % 4 != 0, "size %u has a prime word count of %u", bits,
             prime_words(bits));
    RsaKey key = seeded_rsa_key(h.rng, bits);
    load_slot(bench, slot, rsa_crt_beats(key, uint16_t(bits)), 0x02);
    Bytes m = random_below(h.rng, key.n);
    Job& job = crt_job(bench, 1, bits, slot, m, format("crt%u_odd_words", bits));
    expect_ok(job);
    check_against_openssl(bench, job, key, m);
    ++slot;
  }
  Bytes p = seeded_prime(h.rng, 1088);
  Bytes x = random_below(h.rng, p);
  load_slot(bench, slot, dh_beats(p, x, 1088), 0x02);
  Bytes g = random_below(h.rng, p);
  check_dh(bench, dh_job(bench, 1, 1088, slot, g, "dh1088_odd_words"), p, x, g);
  sw.wait_all(job_bound(1152));
}

// =============================================================================
// Blinding whose exponent carries into its top word
// =============================================================================

// Every random word is all ones, so r (p - 1) + dp with dp close to p - 1
// carries through every word of the blinded exponent. The same jobs then run
// with all-zero and with seeded words, and every result must be the same.
TOP_TEST(private_carry, 80000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  RsaKey key = carry_rsa_key(h.rng, 1024);
  Bytes p = seeded_prime(h.rng, 1024);
  Bytes x = minus_one(minus_one(p));
  Bytes m = random_below(h.rng, key.n);
  Bytes g = random_below(h.rng, p);

  const std::optional<uint64_t> modes[] = {~0ULL, 0ULL, std::nullopt};
  std::vector<Bytes> first;
  for (const auto& mode : modes) {
    h.ent.constant = mode;
    bring_up(bench);
    sw.forget();
    sw.setup_ring(2, 4);
    load_slot(bench, 0, rsa_crt_beats(key, 1024), 0x04);
    load_slot(bench, 1, dh_beats(p, x, 1024), 0x04);
    const char* label = !mode ? "seeded" : *mode ? "ones" : "zeros";
    Job& crt = crt_job(bench, 2, 1024, 0, m, format("crt_carry_%s", label));
    Job& top = crt_job(bench, 2, 1024, 0, minus_one(key.n), format("crt_carry_top_%s", label));
    Job& dh = dh_job(bench, 2, 1024, 1, g, format("dh_carry_%s", label));
    expect_ok(crt);
    check_against_openssl(bench, crt, key, m);
    check_against_openssl(bench, top, key, minus_one(key.n));
    check_dh(bench, dh, p, x, g);
    sw.wait_jobs({&crt, &top, &dh}, job_bound(1024));
    if (mode && *mode) {
      uint64_t seen = 0;
      for (const auto& word : h.ent.accepted()) seen |= ~word.data;
      TB_CHECK(seen == 0, "a random word other than all ones was taken");
    }
  }
  h.ent.constant.reset();
}

// =============================================================================
// Blinding with seeded random words
// =============================================================================

namespace {

struct BnFree {
  void operator()(BIGNUM* bn) const { BN_free(bn); }
};
struct CtxFree {
  void operator()(BN_CTX* ctx) const { BN_CTX_free(ctx); }
};
using Bn = std::unique_ptr<BIGNUM, BnFree>;

Bn to_bn(const Bytes& bytes) { return Bn(BN_bin2bn(bytes.data(), int(bytes.size()), nullptr)); }

Bytes from_bn(const BIGNUM* value) {
  Bytes out(size_t(BN_num_bytes(value)));
  BN_bn2bin(value, out.data());
  return out;
}

// k + r (m - 1)
Bytes blinded(const Bytes& exponent, const Bytes& modulus, uint64_t r) {
  std::unique_ptr<BN_CTX, CtxFree> ctx(BN_CTX_new());
  Bn value = to_bn(modulus), factor(BN_new());
  BN_sub_word(value.get(), 1);
  BN_set_word(factor.get(), r);
  BN_mul(value.get(), value.get(), factor.get(), ctx.get());
  Bn k = to_bn(exponent);
  BN_add(value.get(), value.get(), k.get());
  return from_bn(value.get());
}

// The addition k + r (m - 1) carries out of its low `words` words
bool carries(const Bytes& exponent, const Bytes& modulus, uint64_t r, unsigned words) {
  Bn low = to_bn(blinded(Bytes{0}, modulus, r));
  BN_mask_bits(low.get(), int(64 * words));
  Bn k = to_bn(exponent);
  BN_add(low.get(), low.get(), k.get());
  return BN_num_bits(low.get()) > int(64 * words);
}

// The secret that brings the low `words` words of k + r (m - 1) to zero, so
// the carry runs through every one of them
Bytes carrying_secret(const Bytes& modulus, uint64_t r, unsigned words) {
  Bn low = to_bn(blinded(Bytes{0}, modulus, r));
  BN_mask_bits(low.get(), int(64 * words));
  Bn secret(BN_new());
  BN_set_bit(secret.get(), int(64 * words));
  BN_sub(secret.get(), secret.get(), low.get());
  return from_bn(secret.get());
}

// Odd composite of exactly `bits` bits, the product of two seeded primes
Bytes seeded_composite(Rng& rng, unsigned bits) {
  std::unique_ptr<BN_CTX, CtxFree> ctx(BN_CTX_new());
  for (;;) {
    Bn a = to_bn(seeded_prime(rng, bits / 2)), b = to_bn(seeded_prime(rng, bits - bits / 2));
    Bn product(BN_new());
    BN_mul(product.get(), a.get(), b.get(), ctx.get());
    if (unsigned(BN_num_bits(product.get())) == bits) return from_bn(product.get());
  }
}

// RSA_CRT key whose p is the product of two primes. dp is d reduced modulo
// lcm(a - 1, b - 1), so the CRT result is m^d only when r_p is zero.
RsaKey composite_p_key(Rng& rng, unsigned bits) {
  std::unique_ptr<BN_CTX, CtxFree> ctx(BN_CTX_new());
  BN_CTX* c = ctx.get();
  auto lcm = [c](const BIGNUM* x, const BIGNUM* y) {
    Bn gcd(BN_new()), out(BN_new());
    BN_gcd(gcd.get(), x, y, c);
    BN_mul(out.get(), x, y, c);
    BN_div(out.get(), nullptr, out.get(), gcd.get(), c);
    return out;
  };
  for (;;) {
    Bn a = to_bn(seeded_prime(rng, bits / 4)), b = to_bn(seeded_prime(rng, bits / 4));
    Bn q = to_bn(seeded_prime(rng, bits / 2));
    Bn p(BN_new()), n(BN_new());
    BN_mul(p.get(), a.get(), b.get(), c);
    BN_mul(n.get(), p.get(), q.get(), c);
    if (unsigned(BN_num_bits(n.get())) != bits || BN_cmp(p.get(), q.get()) <= 0) continue;
    BN_sub_word(a.get(), 1);
    BN_sub_word(b.get(), 1);
    Bn q1(BN_dup(q.get()));
    BN_sub_word(q1.get(), 1);
    Bn lambda_p = lcm(a.get(), b.get());
    Bn lambda = lcm(lambda_p.get(), q1.get());
    Bn e(BN_new());
    BN_set_word(e.get(), 65537);
    Bn d(BN_mod_inverse(nullptr, e.get(), lambda.get(), c));
    Bn qinv(BN_mod_inverse(nullptr, q.get(), p.get(), c));
    if (!d || !qinv) continue;
    Bn dp(BN_new()), dq(BN_new());
    BN_nnmod(dp.get(), d.get(), lambda_p.get(), c);
    BN_nnmod(dq.get(), d.get(), q1.get(), c);
    RsaKey key;
    key.p = from_bn(p.get());
    key.q = from_bn(q.get());
    key.n = from_bn(n.get());
    key.e = from_bn(e.get());
    key.d = from_bn(d.get());
    key.dp = from_bn(dp.get());
    key.dq = from_bn(dq.get());
    key.qinv = from_bn(qinv.get());
    return key;
  }
}

// The result equals g^(x + r (p - 1)) mod p by BN_mod_exp
void check_dh_blinded(Bench& bench, Job& job, const Bytes& p, const Bytes& exponent,
                      const Bytes& g) {
  Harness& h = bench.h;
  job.check = [&h, p, exponent, g](const Job& done) {
    if (done.status != pri::ST_OK) return;
    unsigned bytes = result_bytes(done.fields.size_bits);
    Bytes seen = h.mem.peek(done.fields.result_addr, bytes);
    Bytes want = openssl_mod_exp(g, exponent, p, bytes);
    TB_CHECK(seen == want, "job %s: DH result %s, BN_mod_exp with the blinded exponent gives %s",
             done.name.c_str(), hex(seen).c_str(), hex(want).c_str());
  };
}

}  // namespace

// The pool is full before the first job, so the jobs of one ring take the
// first accepted words in arrival order, which the specification leaves
// open. Composite moduli make the results depend on the words, and secrets
// and keys chosen against the words make each blinded exponent carry out of
// its low words.
TOP_TEST(private_blinding, 60000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  h.wait([&] { return !h.ent_ready(); }, 20000, "entropy pool full");
  TB_CHECK(h.ent.accepted().size() == pri::kPoolWords, "pool full after %zu words",
           h.ent.accepted().size());
  std::vector<uint64_t> words;
  for (const auto& word : h.ent.accepted()) words.push_back(word.data);
  sw.setup_ring(0, 4);
  uint64_t bound = guard_jobs(bench, 1024);
  const unsigned sn = modulus_words(1024);
  const unsigned sp = prime_words(1024);
  unsigned next = 0;
  auto take = [&](unsigned count) {
    std::vector<uint64_t> taken(words.begin() + next, words.begin() + next + count);
    next += count;
    h.model.set_random_words(taken);
    return taken;
  };

  // DH on a composite p, with a random secret and with one that carries
  Bytes composite = seeded_composite(h.rng, 1024);
  Bytes g = random_below(h.rng, composite);
  Bytes secrets[2] = {random_below(h.rng, composite), carrying_secret(composite, words[1], sn)};
  for (unsigned i = 0; i < 2; ++i) {
    load_slot(bench, 1 + i, dh_beats(composite, secrets[i], 1024), 0x01);
    uint64_t r = take(1)[0];
    Job& job = dh_job(bench, 0, 1024, 1 + i, g, i ? "dh_composite_carry" : "dh_composite");
    expect_ok(job);
    check_dh_blinded(bench, job, composite, blinded(secrets[i], composite, r), g);
  }
  TB_CHECK(carries(secrets[1], composite, words[1], sn), "the DH secret does not carry");

  // DH on a prime p with a carrying secret
  Bytes prime = seeded_prime(h.rng, 1024);
  Bytes secret = carrying_secret(prime, words[2], sn);
  load_slot(bench, 3, dh_beats(prime, secret, 1024), 0x01);
  take(1);
  Bytes base = random_below(h.rng, prime);
  Job& dh_prime = dh_job(bench, 0, 1024, 3, base, "dh_prime_carry");
  expect_ok(dh_prime);
  check_dh(bench, dh_prime, prime, secret, base);

  // RSA_CRT whose e is chosen so that both blinded exponents carry. The low
  // words of r (p - 1) are fixed by the key, and a key whose p - 1 lies below
  // the distance to the carry can never carry, so keys are drawn until one
  // of 64 values of e gives both carries.
  RsaKey key;
  uint64_t e = 0;
  for (bool found = false; !found;) {
    key = seeded_rsa_key(h.rng, 1024);
    for (e = 65537; e < 65537 + 128 && !found; e += 2) {
      found = complete_rsa_key(key, e) && carries(key.dp, key.p, words[3], sp) &&
              carries(key.dq, key.q, words[4], sp);
    }
  }
  e -= 2;
  std::printf("RSA_CRT key with e = %llu carries both blinded exponents\n",
              (unsigned long long)e);
  load_slot(bench, 4, rsa_crt_beats(key, 1024), 0x01);
  take(2);
  Bytes m = random_below(h.rng, key.n);
  Job& crt = crt_job(bench, 0, 1024, 4, m, "crt_seeded_carry");
  expect_ok(crt);
  check_against_openssl(bench, crt, key, m);

  // A composite p opens only unblinded, so a nonzero r_p fails the verify
  RsaKey spoilt = composite_p_key(h.rng, 1024);
  load_slot(bench, 5, rsa_crt_beats(spoilt, 1024), 0x01);
  std::vector<uint64_t> taken = take(2);
  TB_CHECK(taken[0] != 0, "r_p is zero");
  expect_model(crt_job(bench, 0, 1024, 5, random_below(h.rng, spoilt.n), "crt_composite_p"),
               pri::ST_VERIFY_FAIL);
  h.model.clear_random_words();

  sw.wait_all(bound);
}

// =============================================================================
// Every check code of RSA_CRT and DH, then a good job
// =============================================================================

TOP_TEST(private_checks, 80000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  sw.setup_ring(0, 6);
  sw.setup_ring(1, 3);
  h.reg_write(reg::kIrqEnable, reg::kIrqJobFault);

  const unsigned bits = 1024;
  const unsigned sp = prime_words(bits);
  const unsigned sn = modulus_words(bits);
  RsaKey key = seeded_rsa_key(h.rng, bits);
  Bytes dh_p = seeded_prime(h.rng, bits);
  Bytes dh_x = random_below(h.rng, dh_p);
  std::vector<uint64_t> good = rsa_crt_beats(key, bits);
  std::vector<uint64_t> dh_good = dh_beats(dh_p, dh_x, bits);
  RsaKey wide = seeded_rsa_key(h.rng, 2048);
  load_slot(bench, 0, good, 0x01);
  load_slot(bench, 1, dh_good, 0x01);
  load_slot(bench, 2, good, 0x02);
  load_slot(bench, 4, rsa_crt_beats(wide, 2048), 0x01);
  Bytes m = random_below(h.rng, key.n);
  Bytes g = random_below(h.rng, dh_p);

  // Validation
  auto spoil = [&](const std::string& name, uint8_t opcode, unsigned slot, uint8_t code,
                   const std::function<void(pri::Descriptor&)>& change) {
    Bytes input = opcode == pri::OP_RSA_CRT ? m : g;
    pri::Descriptor fields = make_descriptor(opcode, bits, uint32_t(h.rng.next()));
    fields.slot = uint8_t(slot);
    fields.in0_addr = sw.place(input);
    fields.in0_len = uint32_t(input.size());
    fields.result_len = result_bytes(bits);
    fields.result_addr = sw.alloc(fields.result_len + 16);
    h.mem.poke(fields.result_addr, h.rng.bytes(fields.result_len));
    change(fields);
    Job& job = sw.submit(0, fields, name);
    expect_model(job, code);
    return &job;
  };
  for (uint8_t opcode : {uint8_t(pri::OP_RSA_CRT), uint8_t(pri::OP_DH)}) {
    std::string op = opcode == pri::OP_RSA_CRT ? "crt" : "dh";
    unsigned slot = opcode == pri::OP_RSA_CRT ? 0 : 1;
    spoil(op + "_in1_set", opcode, slot, pri::ST_RESERVED_BITS,
          [&](pri::Descriptor& f) { f.in1_len = 16; });
    spoil(op + "_in2_addr", opcode, slot, pri::ST_RESERVED_BITS,
          [&](pri::Descriptor& f) { f.in2_addr = sw.alloc(16); });
    spoil(op + "_curve", opcode, slot, pri::ST_RESERVED_BITS,
          [](pri::Descriptor& f) { f.curve = 3; });
    spoil(op + "_reserved0", opcode, slot, pri::ST_RESERVED_BITS,
          [](pri::Descriptor& f) { f.reserved0 = 1; });
    spoil(op + "_size_1023", opcode, slot, pri::ST_SIZE_RANGE,
          [](pri::Descriptor& f) { f.size_bits = 1023; });
    spoil(op + "_size_4097", opcode, slot, pri::ST_SIZE_RANGE, [&](pri::Descriptor& f) {
      f.size_bits = 4097;
      f.result_len = 520;
      f.result_addr = sw.alloc(528);
    });
    spoil(op + "_misaligned_in0", opcode, slot, pri::ST_MISALIGNED,
          [](pri::Descriptor& f) { f.in0_addr += 8; });
    spoil(op + "_misaligned_result", opcode, slot, pri::ST_MISALIGNED,
          [](pri::Descriptor& f) { f.result_addr += 4; });
    spoil(op + "_in0_len_513", opcode, slot, pri::ST_OPERAND_LONG,
          [](pri::Descriptor& f) { f.in0_len = 513; });
    spoil(op + "_result_len_127", opcode, slot, pri::ST_RESULT_LENGTH,
          [](pri::Descriptor& f) { f.result_len = 127; });
    spoil(op + "_slot_empty", opcode, 3, pri::ST_SLOT_EMPTY, [](pri::Descriptor&) {});
    spoil(op + "_slot_ungranted", opcode, 2, pri::ST_SLOT_UNGRANTED, [](pri::Descriptor&) {});
    spoil(op + "_other_type", opcode, opcode == pri::OP_RSA_CRT ? 1 : 0, pri::ST_SLOT_TYPE,
          [](pri::Descriptor&) {});
    spoil(op + "_other_size", opcode, 4, pri::ST_SLOT_TYPE, [](pri::Descriptor&) {});

    // Load: read error, then an over-long value below
    spoil(op + "_in0_read_error", opcode, slot, pri::ST_AXI_READ, [&](pri::Descriptor& f) {
      h.mem.add_read_error(f.in0_addr, f.in0_addr + 1, kRespDecerr);
    });
  }
  sw.wait_all(job_bound(1024));
  h.mem.clear_errors();
  wait_records(bench, 0);

  // The read errors are faults, so JOB_FAULT is cleared before the input errors
  TB_CHECK(h.reg_read(reg::kIrqStatus) & reg::kIrqJobFault, "ST_AXI_READ did not set JOB_FAULT");
  h.reg_write(reg::kIrqStatus, reg::kIrqJobFault);
  auto no_fault = [&](const std::string& phase) {
    wait_records(bench, 0);
    if (h.reg_read(reg::kIrqStatus) & reg::kIrqJobFault) {
      h.defer_failure("job fault " + phase, "JOB_FAULT set by the input errors of " + phase);
      h.reg_write(reg::kIrqStatus, reg::kIrqJobFault);
    }
  };
  {
    Bytes long_value = random_bits(h.rng, bits + 1);
    Job& job = crt_job(bench, 0, bits, 0, long_value, "crt_in0_too_long");
    expect_model(job, pri::ST_OPERAND_LONG);
    sw.wait_all(job_bound(1024));
    no_fault("crt_in0_too_long");
    Job& dh = dh_job(bench, 0, bits, 1, random_bits(h.rng, bits + 5), "dh_in0_too_long");
    expect_model(dh, pri::ST_OPERAND_LONG);
    sw.wait_all(job_bound(1024));
    no_fault("dh_in0_too_long");
  }

  // Compute input checks from spoilt keys, one job at a time
  auto spoilt = [](std::vector<uint64_t> beats, unsigned offset, unsigned words,
                   const std::function<void(std::vector<uint64_t>&)>& change) {
    std::vector<uint64_t> part(beats.begin() + 1 + offset, beats.begin() + 1 + offset + words);
    change(part);
    std::copy(part.begin(), part.end(), beats.begin() + 1 + offset);
    return beats;
  };
  auto zero = [](std::vector<uint64_t>& words) { std::fill(words.begin(), words.end(), 0); };
  auto even = [](std::vector<uint64_t>& words) { words[0] &= ~1ULL; };
  auto shorten = [](std::vector<uint64_t>& words) { words.back() >>= 1; };
  auto bump = [](std::vector<uint64_t>& words) { words[0] += 2; };
  struct KeyCase {
    const char* name;
    uint8_t opcode;
    std::vector<uint64_t> beats;
    uint8_t code;
  };
  std::vector<KeyCase> cases = {
      {"crt_p_zero", pri::OP_RSA_CRT, spoilt(good, 0, sp, zero), pri::ST_ZERO_MODULUS},
      {"crt_q_zero", pri::OP_RSA_CRT, spoilt(good, sp, sp, zero), pri::ST_ZERO_MODULUS},
      {"crt_n_zero", pri::OP_RSA_CRT, spoilt(good, 5 * sp, sn, zero), pri::ST_ZERO_MODULUS},
      {"crt_p_even", pri::OP_RSA_CRT, spoilt(good, 0, sp, even), pri::ST_EVEN_MODULUS},
      {"crt_q_even", pri::OP_RSA_CRT, spoilt(good, sp, sp, even), pri::ST_EVEN_MODULUS},
      {"crt_n_even", pri::OP_RSA_CRT, spoilt(good, 5 * sp, sn, even), pri::ST_EVEN_MODULUS},
      {"crt_n_short", pri::OP_RSA_CRT, spoilt(good, 5 * sp, sn, shorten), pri::ST_MODULUS_LENGTH},
      {"crt_dp_zero", pri::OP_RSA_CRT, spoilt(good, 2 * sp, sp, zero), pri::ST_ZERO_EXPONENT},
      {"crt_dq_zero", pri::OP_RSA_CRT, spoilt(good, 3 * sp, sp, zero), pri::ST_ZERO_EXPONENT},
      {"crt_e_zero", pri::OP_RSA_CRT, spoilt(good, 5 * sp + sn, 1, zero), pri::ST_ZERO_EXPONENT},
      {"crt_p_zero_n_short", pri::OP_RSA_CRT,
       spoilt(spoilt(good, 0, sp, zero), 5 * sp, sn, shorten), pri::ST_ZERO_MODULUS},
      {"crt_q_even_dq_zero", pri::OP_RSA_CRT,
       spoilt(spoilt(good, sp, sp, even), 3 * sp, sp, zero), pri::ST_EVEN_MODULUS},
      {"dh_p_zero", pri::OP_DH, spoilt(dh_good, 0, sn, zero), pri::ST_ZERO_MODULUS},
      {"dh_p_even", pri::OP_DH, spoilt(dh_good, 0, sn, even), pri::ST_EVEN_MODULUS},
      {"dh_p_short", pri::OP_DH, spoilt(dh_good, 0, sn, shorten), pri::ST_MODULUS_LENGTH},
      {"dh_x_zero", pri::OP_DH, spoilt(dh_good, sn, sn, zero), pri::ST_ZERO_EXPONENT},
      {"dh_p_even_x_zero", pri::OP_DH, spoilt(spoilt(dh_good, 0, sn, even), sn, sn, zero),
       pri::ST_EVEN_MODULUS},
  };
  for (const KeyCase& entry : cases) {
    load_slot(bench, 5, entry.beats, 0x01);
    Job& job = submit_op(bench, 0, entry.opcode, bits, {entry.opcode == pri::OP_RSA_CRT ? m : g},
                         entry.name, JobOptions().key_slot(5));
    expect_model(job, entry.code);
    sw.wait_jobs({&job}, job_bound(1024));
    no_fault(entry.name);
  }

  // Operand range against the slot's N and p
  expect_model(crt_job(bench, 0, bits, 0, key.n, "crt_m_equals_n"), pri::ST_OPERAND_RANGE);
  expect_model(crt_job(bench, 0, bits, 0, all_ones(bits), "crt_m_all_ones"), pri::ST_OPERAND_RANGE);
  expect_model(dh_job(bench, 0, bits, 1, dh_p, "dh_g_equals_p"), pri::ST_OPERAND_RANGE);
  sw.wait_all(job_bound(1024));
  no_fault("operands not below the modulus");

  // Release: inconsistent keys fail their verify and write nothing
  load_slot(bench, 5, spoilt(good, 4 * sp, sp, bump), 0x01);
  load_slot(bench, 6, spoilt(good, 5 * sp, sn, bump), 0x01);
  expect_model(crt_job(bench, 0, bits, 5, m, "crt_qinv_wrong"), pri::ST_VERIFY_FAIL);
  expect_model(crt_job(bench, 0, bits, 6, m, "crt_n_not_pq"), pri::ST_VERIFY_FAIL);
  expect_model(crt_job(bench, 0, bits, 5, from_u64(1), "crt_qinv_wrong_m_one"), pri::ST_OK);

  sw.wait_all(job_bound(1024));
  h.wait([&] { return h.irq_error(); }, 1000, "irq_error_o after a verify failure");
  h.reg_write(reg::kIrqStatus, reg::kIrqJobFault);

  // The next good job on both rings
  Job& good_crt = crt_job(bench, 0, bits, 0, m, "crt_good_after_errors");
  Job& good_dh = dh_job(bench, 0, bits, 1, g, "dh_good_after_errors");
  Job& other_ring = crt_job(bench, 1, bits, 2, m, "crt_ring1_granted");
  check_against_openssl(bench, good_crt, key, m);
  check_dh(bench, good_dh, dh_p, dh_x, g);
  sw.wait_jobs({&good_crt, &good_dh, &other_ring}, job_bound(1024));
  for (Job* job : {&good_crt, &good_dh, &other_ring}) {
    TB_CHECK(job->status == pri::ST_OK, "job %s after the errors: %s", job->name.c_str(),
             pri::status_name(job->status));
  }
}

// Input 0 with more significant bits than size_bits is an input error, so the
// record, ERR_INFO and ERR_COUNT log it and JOB_FAULT stays clear
TOP_TEST(private_operand_long, 8000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  sw.setup_ring(0, 3);
  h.reg_write(reg::kIrqEnable, reg::kIrqJobFault);
  RsaKey key = seeded_rsa_key(h.rng, 1024);
  Bytes p = seeded_prime(h.rng, 1024);
  Bytes x = random_below(h.rng, p);
  load_slot(bench, 0, rsa_crt_beats(key, 1024), 0x01);
  load_slot(bench, 1, dh_beats(p, x, 1024), 0x01);

  struct Case {
    const char* name;
    uint8_t opcode;
    Bytes input;
  };
  const Case cases[] = {
      {"crt_1025_bits", pri::OP_RSA_CRT, random_bits(h.rng, 1025)},
      {"crt_4096_bits", pri::OP_RSA_CRT, random_bits(h.rng, 4096)},
      {"dh_1025_bits", pri::OP_DH, random_bits(h.rng, 1025)},
  };
  for (const Case& entry : cases) {
    h.reg_write(reg::kIrqStatus, 0x7ff);
    h.reg_write(reg::kErrCount, 0);
    Job& job = entry.opcode == pri::OP_RSA_CRT ? crt_job(bench, 0, 1024, 0, entry.input, entry.name)
                                               : dh_job(bench, 0, 1024, 1, entry.input, entry.name);
    expect_model(job, pri::ST_OPERAND_LONG);
    sw.wait_jobs({&job}, 200000);
    wait_records(bench, 0);

    uint32_t irq = h.reg_read(reg::kIrqStatus);
    uint32_t info = h.reg_read(reg::kErrInfo);
    uint32_t count = h.reg_read(reg::kErrCount);
    bool line = h.irq_error();
    uint32_t want_info = 0x80000000u | (uint32_t(job.index) << 16) | pri::ST_OPERAND_LONG;
    std::printf("%s: record %s cycles %u, IRQ_STATUS %03x, ERR_INFO %08x, ERR_COUNT %u, "
                "irq_error_o %u\n",
                entry.name, pri::status_name(job.status), job.cycles, irq, info, count,
                unsigned(line));
    if (irq != 0x001 || line || info != want_info || count != 1) {
      h.defer_failure(format("operand long %s", entry.name),
                      format("%s: IRQ_STATUS %03x (expected 001), irq_error_o %u, ERR_INFO %08x "
                             "(expected %08x), ERR_COUNT %u (expected 1)",
                             entry.name, irq, unsigned(line), info, want_info, count));
    }
  }

  // The next job of the ring
  h.reg_write(reg::kIrqStatus, 0x7ff);
  Bytes m = random_below(h.rng, key.n);
  Job& good = crt_job(bench, 0, 1024, 0, m, "crt_after_long_input");
  expect_ok(good);
  check_against_openssl(bench, good, key, m);
  sw.wait_jobs({&good}, job_bound(1024));
  TB_CHECK(!(h.reg_read(reg::kIrqStatus) & reg::kIrqJobFault), "JOB_FAULT after a good job");
}

// Write error on the result of an RSA_CRT job: the bytes are rewritten with zeros
TOP_TEST(private_write_error, 20000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  sw.setup_ring(0, 3);
  RsaKey key = seeded_rsa_key(h.rng, 1024);
  load_slot(bench, 0, rsa_crt_beats(key, 1024), 0x01);
  Bytes m = random_below(h.rng, key.n);
  Job& job = crt_job(bench, 0, 1024, 0, m, "crt_write_error", JobOptions().straddled());
  uint64_t base = job.fields.result_addr;
  uint64_t page = (base | 0xfff) + 1;
  h.mem.add_write_error(page, page + 16, kRespSlverr);
  job.expected = h.model.predict(0, job.index, job.desc.data(), h);
  expect_model(job, pri::ST_AXI_WRITE);
  sw.wait_all(job_bound(1024));
  h.mem.clear_errors();
  TB_CHECK(h.mem.written(base, page), "the burst before the failing one was not written");
}

// =============================================================================
// Random words with the health flag
// =============================================================================

TOP_TEST(private_entropy, 20000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  h.ent.fail_chance = 1.0;
  bring_up(bench);
  h.model.set_entropy_fail(true);
  sw.setup_ring(0, 4);
  RsaKey key = seeded_rsa_key(h.rng, 1024);
  Bytes p = seeded_prime(h.rng, 1024);
  load_slot(bench, 0, rsa_crt_beats(key, 1024), 0x01);
  load_slot(bench, 1, dh_beats(p, random_below(h.rng, p), 1024), 0x01);
  std::vector<uint64_t> zero_p = dh_beats(p, random_below(h.rng, p), 1024);
  std::fill(zero_p.begin() + 1, zero_p.begin() + 17, 0);
  load_slot(bench, 2, zero_p, 0x01);

  expect_model(crt_job(bench, 0, 1024, 0, random_below(h.rng, key.n), "crt_flagged"),
               pri::ST_ENTROPY);
  expect_model(dh_job(bench, 0, 1024, 1, from_u64(2), "dh_flagged"), pri::ST_ENTROPY);
  expect_model(dh_job(bench, 0, 1024, 2, from_u64(2), "dh_flagged_before_zero_p"),
               pri::ST_ENTROPY);
  Job& read = dh_job(bench, 0, 1024, 1, from_u64(3), "dh_read_error_before_flag");
  h.mem.add_read_error(read.fields.in0_addr, read.fields.in0_addr + 1);
  read.expected = h.model.predict(0, read.index, read.desc.data(), h);
  expect_model(read, pri::ST_AXI_READ);

  // A public job takes no random words and completes
  Bytes n = random_bits(h.rng, 1024, true, true);
  Job& pub = submit_op(bench, 0, pri::OP_RSA_PUB, 1024, {n, random_below(h.rng, n), from_u64(3)},
                       "rsa_pub_beside_flagged_pool");
  expect_ok(pub);
  sw.wait_all(job_bound(1024));
  h.mem.clear_errors();
  TB_CHECK(h.reg_read(reg::kIrqStatus) & reg::kIrqJobFault, "ST_ENTROPY did not set JOB_FAULT");
}

// =============================================================================
// Key load, grants, and a clear or reload during the key copy
// =============================================================================

TOP_TEST(private_keyload, 60000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  h.key.gap = 0.3;
  for (unsigned r : {2u, 3u}) sw.setup_ring(r, 4);

  // A key granted to ring 2 only, loaded with idle cycles between beats
  RsaKey key = seeded_rsa_key(h.rng, 1024);
  load_slot(bench, 7, rsa_crt_beats(key, 1024), 0x04);
  TB_CHECK(h.reg_read(reg::kSlotStatus) == h.model.slot_status(), "SLOT_STATUS %04x, expected %04x",
           h.reg_read(reg::kSlotStatus), h.model.slot_status());
  Bytes m = random_below(h.rng, key.n);
  Job& granted = crt_job(bench, 2, 1024, 7, m, "granted_ring2");
  expect_ok(granted);
  check_against_openssl(bench, granted, key, m);
  expect_model(crt_job(bench, 3, 1024, 7, m, "ungranted_ring3"), pri::ST_SLOT_UNGRANTED);
  sw.wait_all(job_bound(2048));

  // Grant moved to ring 3 between jobs
  h.reg_write(reg::kSlotGrant + 4 * 7, 0x08);
  expect_model(crt_job(bench, 2, 1024, 7, m, "revoked_ring2"), pri::ST_SLOT_UNGRANTED);
  sw.wait_all(job_bound(2048));

  // Clear, then reload with another key
  h.reg_write(reg::kSlotClear, 1u << 7);
  expect_model(crt_job(bench, 3, 1024, 7, m, "cleared"), pri::ST_SLOT_EMPTY);
  sw.wait_all(job_bound(2048));
  h.key.gap = 0.0;

  // A clear or a new header during the copy: the job ends with ST_SLOT_EMPTY
  // and writes nothing, or the copy finished first and the job runs, which is
  // then aborted in compute. Offsets from the in0 read sweep across the copy.
  RsaKey big = seeded_rsa_key(h.rng, 2048);
  std::vector<uint64_t> big_beats = rsa_crt_beats(big, 2048);
  Bytes big_m = random_below(h.rng, big.n);
  for (unsigned kind = 0; kind < 2; ++kind) {
    const char* what = kind == 0 ? "clear" : "reload";
    std::map<uint8_t, unsigned> outcomes;
    unsigned copy_hits = 0;
    for (unsigned offset = 0; offset <= 640; offset += 12) {
      load_slot(bench, 9, big_beats, 0x08);
      uint64_t reads = h.mem.read_bursts();
      Job& job = crt_job(bench, 3, 2048, 9, big_m, format("%s_at_%u", what, offset));
      job.also = {pri::ST_SLOT_EMPTY, pri::ST_ABORTED};
      h.wait([&] { return h.mem.read_bursts() >= reads + 2; }, 40000, "in0 read of the copy case");
      h.step(offset);
      if (kind == 0) {
        h.reg_write(reg::kSlotClear, 1u << 9);
      } else {
        h.key.load(9, big_beats);
      }
      uint64_t acted = h.cycle();
      h.wait(
          [&] {
            if ((h.cycle() & 15) == 0) sw.poll_all();
            return job.done || h.cycle() - acted > 6000;
          },
          8000, "copy case outcome");
      if (!job.done) {
        sw.abort(3);
        sw.wait_jobs({&job}, job_bound(2048));
        sw.enable(3);
      }
      if (kind == 1) {
        h.wait([&] { return h.key.idle(); }, 20000, "reload");
        h.step(8);
        h.model.key_load(9, big_beats);
      }
      ++outcomes[job.status];
      if (job.status == pri::ST_SLOT_EMPTY) ++copy_hits;
      std::printf("%s at +%u cycles: %s\n", what, offset, pri::status_name(job.status));
      if (job.status == pri::ST_ABORTED) break;
    }
    TB_CHECK(copy_hits > 0, "no %s after the in0 read ended the job with ST_SLOT_EMPTY", what);
    TB_CHECK(outcomes[pri::ST_ABORTED] > 0, "no %s came after the copy ended", what);
    TB_CHECK(h.reg_read(reg::kSlotStatus) == h.model.slot_status(),
             "SLOT_STATUS %04x after the %s cases, expected %04x", h.reg_read(reg::kSlotStatus),
             what, h.model.slot_status());
  }

  // The reloaded slot still works
  load_slot(bench, 9, big_beats, 0x08);
  Job& after = crt_job(bench, 3, 2048, 9, big_m, "after_copy_cases");
  expect_ok(after);
  sw.wait_all(job_bound(2048));
}

// =============================================================================
// Abort and write error on RSA_CRT while another ring aborts
// =============================================================================

TOP_TEST(private_abort, 60000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  bring_up(bench);
  sw.setup_ring(0, 4);
  sw.setup_ring(1, 4);
  RsaKey key = seeded_rsa_key(h.rng, 1024);
  Bytes p = seeded_prime(h.rng, 1024);
  Bytes x = random_below(h.rng, p);
  load_slot(bench, 0, rsa_crt_beats(key, 1024), 0x03);
  load_slot(bench, 1, dh_beats(p, x, 1024), 0x03);
  Bytes m = random_below(h.rng, key.n);

  // Abort in compute, then in store
  {
    uint64_t reads = h.mem.read_bursts();
    Job& job = crt_job(bench, 0, 1024, 0, m, "crt_abort_in_compute");
    job.may_abort = true;
    h.wait([&] { return h.mem.read_bursts() >= reads + 2 && h.mem.reads_outstanding() == 0; },
           40000, "operand read");
    h.step(3000);
    sw.abort(0);
    sw.wait_jobs({&job}, job_bound(1024));
    TB_CHECK(job.status == pri::ST_ABORTED, "RSA_CRT aborted in compute ended with %s",
             pri::status_name(job.status));
    sw.enable(0);

    Job& stored = crt_job(bench, 0, 1024, 0, m, "crt_abort_in_store");
    h.mem.hold_b(stored.fields.result_addr, stored.fields.result_addr + 128);
    h.wait([&] { return h.mem.b_held_waiting(); }, job_bound(1024), "result write of the store case");
    sw.abort(0);
    h.step(300);
    h.mem.release_b(h.cycle() + 1);
    sw.wait_jobs({&stored}, job_bound(1024));
    TB_CHECK(stored.status == pri::ST_OK, "RSA_CRT in store when aborted ended with %s",
             pri::status_name(stored.status));
    sw.enable(0);
  }

  // Write error in the middle of the signature write while ring 1 aborts
  Job& failing = crt_job(bench, 0, 1024, 0, m, "crt_write_error_during_abort",
                         JobOptions().straddled());
  uint64_t base = failing.fields.result_addr;
  uint64_t page = (base | 0xfff) + 1;
  h.mem.add_write_error(page, page + 16);
  failing.expected = h.model.predict(0, failing.index, failing.desc.data(), h);
  expect_model(failing, pri::ST_AXI_WRITE);
  Job& victim = dh_job(bench, 1, 1024, 1, random_below(h.rng, p), "dh_aborted_ring1");
  victim.may_abort = true;
  h.wait([&] { return h.mem.written(base, page); }, job_bound(1024), "first signature burst");
  sw.abort(1);
  sw.wait_jobs({&failing, &victim}, job_bound(1024));
  h.mem.clear_errors();
  TB_CHECK(failing.status == pri::ST_AXI_WRITE, "failing write ended with %s",
           pri::status_name(failing.status));
  TB_CHECK(victim.status == pri::ST_ABORTED, "ring 1's DH job ended with %s",
           pri::status_name(victim.status));

  // Both rings go on
  sw.enable(1);
  Job& next0 = crt_job(bench, 0, 1024, 0, m, "crt_after");
  Job& next1 = dh_job(bench, 1, 1024, 1, from_u64(5), "dh_after");
  check_against_openssl(bench, next0, key, m);
  check_dh(bench, next1, p, x, from_u64(5));
  sw.wait_jobs({&next0, &next1}, job_bound(1024));
}

// =============================================================================
// Zero cycle-count spread
// =============================================================================

namespace {

// `count` keys and inputs of one size over two rings, in units of eight jobs
// that each start from reset with a seed of their own. Every compute cycle
// count of one opcode must be the same over all units and shards.
void run_spread(Bench& bench, unsigned bits, unsigned count, bool loading_beside) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  const unsigned batch = 8;
  std::vector<uint64_t> costs;
  for (unsigned first = 0; first < count; first += batch)
    costs.push_back(std::min(batch, count - first));
  Shard shard = shard_of(h);

  const auto memory_config = h.mem.config;
  std::map<uint8_t, std::set<uint32_t>> cycles;
  unsigned finished = 0;
  for (unsigned unit : shard_units(shard, costs)) {
    h.rng = Rng(unit_seed(bench.seed, unit));
    h.mem.config = memory_config;
    h.ent.enabled = true;
    h.ent.stall = 0.0;
    bring_up(bench);
    sw.forget();
    sw.setup_ring(0, 4);
    sw.setup_ring(1, 4);
    // The pool is emptied by DH jobs on a zero prime, which take a random
    // word each and fail at their first compute check. Words then arrive
    // about once in 20,000 cycles, so a job of the other ring waits for its
    // words and loads at a random point of the computing job.
    if (loading_beside) {
      h.ent.enabled = false;
      Bytes p = seeded_prime(h.rng, 1024);
      std::vector<uint64_t> zero_p = dh_beats(p, from_u64(3), 1024);
      std::fill(zero_p.begin() + 1, zero_p.begin() + 17, 0);
      load_slot(bench, 15, zero_p, 0x04);
      sw.setup_ring(2, 6);
      for (unsigned i = 0; i < pri::kPoolWords; ++i) {
        expect_model(dh_job(bench, 2, 1024, 15, from_u64(2), format("drain_%u", i)),
                     pri::ST_ZERO_MODULUS);
      }
      sw.wait_all(job_bound(bits));
      h.ent.enabled = true;
      h.ent.stall = 1.0 - 1.0 / 20000;
      h.mem.config.latency_min = 20;
      h.mem.config.latency_max = 600;
    }

    std::vector<Job*> jobs;
    unsigned first = unit * batch;
    for (unsigned slot = 0; slot < costs[unit]; ++slot) {
      RsaKey key = seeded_rsa_key(h.rng, bits);
      load_slot(bench, slot, rsa_crt_beats(key, uint16_t(bits)), 0x03);
      Bytes m = h.rng.chance(0.1) ? minus_one(key.n) : random_below(h.rng, key.n);
      Job& job = crt_job(bench, slot % 2, bits, slot, m, format("spread%u_%u", bits, first + slot));
      expect_ok(job);
      check_against_openssl(bench, job, key, m);
      jobs.push_back(&job);
    }
    sw.wait_jobs(jobs, job_bound(bits));
    for (Job* job : jobs) {
      TB_CHECK(job->status == pri::ST_OK, "job %s ended with %s", job->name.c_str(),
               pri::status_name(job->status));
      cycles[job->fields.opcode].insert(job->cycles);
      std::printf("ONE RSA_CRT-%u %u\n", bits, job->cycles);
    }
    finished += unsigned(jobs.size());
    std::printf("UNIT %u\n", unit);
  }
  std::string seen;
  for (uint32_t value : cycles[pri::OP_RSA_CRT]) seen += format(" %u", value);
  std::printf("RSA_CRT-%u compute cycles over %u jobs:%s\n", bits, finished, seen.c_str());
  measure(format("crt%u_spread_jobs", bits), finished);
  measure(format("crt%u_spread_distinct_counts", bits), cycles[pri::OP_RSA_CRT].size());
  TB_CHECK(cycles[pri::OP_RSA_CRT].size() <= 1, "RSA_CRT-%u took %zu different cycle counts:%s",
           bits, cycles[pri::OP_RSA_CRT].size(), seen.c_str());
}

}  // namespace

TOP_TEST(crt_spread, 100000000) { run_spread(bench, 1024, 4, false); }

TOP_TEST(crt_spread_50, 400000000) { run_spread(bench, 1024, 50, false); }

// 1,152 bits: nine-word primes, with a job of the other ring loading while
// entropy arrives at random times
TOP_TEST(crt_spread_odd, 100000000) { run_spread(bench, 1152, 6, true); }

TOP_TEST(crt_spread_odd_20, 400000000) { run_spread(bench, 1152, 20, true); }

// =============================================================================
// RSA-2048 CRT signature at 100-cycle host latency
// =============================================================================

TOP_TEST(perf_crt2048, 20000000) {
  Harness& h = bench.h;
  bring_up(bench);
  h.mem.config.latency_min = h.mem.config.latency_max = 100;
  bench.sw.setup_ring(0, 2);
  RsaKey key = seeded_rsa_key(h.rng, 2048);
  load_slot(bench, 0, rsa_crt_beats(key, 2048), 0x01);
  Bytes m = random_below(h.rng, key.n);
  Job& job = crt_job(bench, 0, 2048, 0, m, "crt2048");
  expect_ok(job);
  check_against_openssl(bench, job, key, m);
  bench.sw.wait_all(job_bound(2048));
  TB_CHECK(job.status == pri::ST_OK, "RSA-2048 CRT ended with %s", pri::status_name(job.status));
  uint64_t latency = job.record_cycle - job.doorbell_cycle;
  measure("rsa2048_crt_compute_cycles", job.cycles);
  measure("rsa2048_crt_doorbell_to_completion", latency);
  measure("rsa2048_crt_target", 220000);
  TB_CHECK(latency <= 220000, "RSA-2048 CRT took %llu cycles from doorbell to record, target 220000",
           (unsigned long long)latency);
}

}  // namespace tb
