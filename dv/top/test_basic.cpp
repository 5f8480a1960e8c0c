// =============================================================================
// test_basic.cpp : bring-up, registers and arithmetic results
// =============================================================================

#include <algorithm>

#include "bench.h"

namespace tb {
namespace {

constexpr uint64_t kJobBound = 3000000;  // cycles without a completion

// RSA_PUB with in0 = N, in1 = m, in2 = e
Job& rsa_pub(Bench& bench, unsigned ring, unsigned bits, const Bytes& n, const Bytes& e,
             const Bytes& m, const std::string& name, JobOptions options = {}) {
  return submit_op(bench, ring, pri::OP_RSA_PUB, uint16_t(bits), {n, m, e}, name, options);
}

void expect_ok(const Job& job) {
  TB_CHECK(job.expected.status == pri::ST_OK, "case %s is not a good job for the model (%s: %s)",
           job.name.c_str(), pri::status_name(job.expected.status), job.expected.note.c_str());
}

}  // namespace

// =============================================================================
// Smoke: identity, readiness, entropy intake and one job end to end
// =============================================================================

TOP_TEST(smoke, 2000000) {
  Harness& h = bench.h;
  h.assert_reset();
  h.step(8);
  h.release_reset();

  // Registers answer in the first cycles after reset
  uint8_t resp = 0;
  TB_CHECK(h.reg_read(reg::kId, &resp) == reg::kIdValue && resp == kRespOkay, "ID");
  TB_CHECK(h.reg_read(reg::kVersion, &resp) == reg::kVersionValue && resp == kRespOkay, "VERSION");

  // Sweeps, then the pool fills to exactly its size and stops
  uint64_t start = h.cycle();
  h.wait_ready();
  std::printf("READY %llu cycles after reset\n", (unsigned long long)(h.cycle() - start));
  h.wait([&] { return h.key_ready(); }, 4000, "key_ready_o after the sweeps");
  h.wait([&] { return h.ent.accepted().size() >= 32; }, 4000, "entropy pool fill");
  h.step(200);
  TB_CHECK(h.ent.accepted().size() == 32, "pool took %zu words, holds 32", h.ent.accepted().size());
  TB_CHECK(!h.ent_ready(), "ent_ready_o high with the pool full");

  // One RSA-1024 public operation
  bench.sw.setup_ring(0, 4);
  Bytes n = random_bits(h.rng, 1024, true, true);
  Bytes m = random_below(h.rng, n);
  Job& job = rsa_pub(bench, 0, 1024, n, from_u64(65537), m, "rsa1024");
  expect_ok(job);
  bench.sw.wait_all(kJobBound);
  TB_CHECK(job.cycles > 0, "record of an OK job carries zero compute cycles");
}

// =============================================================================
// Register map, reset values and access rules
// =============================================================================

TOP_TEST(registers, 200000) {
  Harness& h = bench.h;
  bring_up(bench);
  uint8_t resp = 0;

  // Reset values of the global registers
  struct Reset {
    uint32_t addr;
    uint32_t value;
  };
  const Reset globals[] = {{reg::kStatus, 1},    {reg::kIrqStatus, 0}, {reg::kIrqEnable, 0},
                           {reg::kWatchdog, 0},  {reg::kWidth, 6},     {reg::kSlotStatus, 0},
                           {reg::kSlotClear, 0}, {reg::kErrInfo, 0},   {reg::kErrCount, 0},
                           {reg::kKeyStatus, 0}};
  for (const auto& entry : globals) {
    uint32_t value = h.reg_read(entry.addr, &resp);
    TB_CHECK(value == entry.value && resp == kRespOkay,
             "register %03x reads %08x resp %u after reset, %08x expected", entry.addr, value, resp,
             entry.value);
  }
  for (unsigned slot = 0; slot < 16; ++slot) {
    TB_CHECK(h.reg_read(reg::kSlotGrant + 4 * slot) == 0, "SLOT_GRANT[%u] not zero", slot);
  }
  for (unsigned ring = 0; ring < 8; ++ring) {
    TB_CHECK(h.reg_read(reg::ring(ring, reg::kSize)) == 2, "ring %u SIZE reset", ring);
    TB_CHECK(h.reg_read(reg::ring(ring, reg::kWeight)) == 1, "ring %u WEIGHT reset", ring);
    TB_CHECK(h.reg_read(reg::ring(ring, reg::kCtrl)) == 0, "ring %u CTRL reset", ring);
    uint32_t status = h.reg_read(reg::ring(ring, reg::kRingStatus));
    TB_CHECK(status == 0x8, "ring %u STATUS %x after reset, 0x8 expected", ring, status);
    for (uint32_t offset : {reg::kSqBaseLo, reg::kSqBaseHi, reg::kCqBaseLo, reg::kCqBaseHi,
                            reg::kSqTail, reg::kSqHead, reg::kCqTail, reg::kCqHead}) {
      TB_CHECK(h.reg_read(reg::ring(ring, offset)) == 0, "ring %u offset %02x not zero", ring,
               offset);
    }
  }

  // Read-write fields and masks
  TB_CHECK(h.reg_write(reg::kIrqEnable, 0xffffffff) == kRespOkay, "IRQ_ENABLE write");
  TB_CHECK(h.reg_read(reg::kIrqEnable) == 0x7ff, "IRQ_ENABLE keeps bits 10:0 only, reads %08x",
           h.reg_read(reg::kIrqEnable));
  h.reg_write(reg::kIrqEnable, 0);
  h.reg_write(reg::kWatchdog, 0x12345678);
  TB_CHECK(h.reg_read(reg::kWatchdog) == 0x12345678, "WATCHDOG read-back");
  h.reg_write(reg::kWatchdog, 0);
  h.reg_write(reg::kSlotGrant + 4 * 5, 0xa5);
  TB_CHECK(h.reg_read(reg::kSlotGrant + 4 * 5) == 0xa5, "SLOT_GRANT read-back");
  h.reg_write(reg::ring(3, reg::kSqBaseLo), 0xdeadbeff);
  TB_CHECK(h.reg_read(reg::ring(3, reg::kSqBaseLo)) == 0xdeadbec0,
           "SQ_BASE_LO bits 5:0 must read zero, reads %08x",
           h.reg_read(reg::ring(3, reg::kSqBaseLo)));
  h.reg_write(reg::ring(3, reg::kCqBaseHi), 0x89abcdef);
  TB_CHECK(h.reg_read(reg::ring(3, reg::kCqBaseHi)) == 0x89abcdef, "CQ_BASE_HI read-back");
  h.reg_write(reg::ring(3, reg::kWeight), 0x1ff);
  TB_CHECK(h.reg_read(reg::ring(3, reg::kWeight)) == 0xff, "WEIGHT keeps bits 7:0");

  // SIZE clamps to 2..12
  h.reg_write(reg::ring(2, reg::kSize), 0);
  TB_CHECK(h.reg_read(reg::ring(2, reg::kSize)) == 2, "SIZE 0 clamps to 2");
  h.reg_write(reg::ring(2, reg::kSize), 15);
  TB_CHECK(h.reg_read(reg::ring(2, reg::kSize)) == 12, "SIZE 15 clamps to 12");
  h.reg_write(reg::ring(2, reg::kSize), 7);
  TB_CHECK(h.reg_read(reg::ring(2, reg::kSize)) == 7, "SIZE 7");

  // Doorbell and CQ_HEAD are masked to the ring size
  h.reg_write(reg::ring(2, reg::kSize), 3);
  h.reg_write(reg::ring(2, reg::kCqHead), 0xfff);
  TB_CHECK(h.reg_read(reg::ring(2, reg::kCqHead)) == 7, "CQ_HEAD masked to 8 entries");

  // Unmapped addresses and partial strobes answer SLVERR
  uint32_t value = h.reg_read(0x0fc, &resp);
  TB_CHECK(resp == kRespSlverr && value == 0, "unmapped read: resp %u data %08x", resp, value);
  TB_CHECK(h.reg_write(0x0fc, 1) == kRespSlverr, "unmapped write must answer SLVERR");
  TB_CHECK(h.reg_write(reg::kWatchdog, 0xffffffff, 0x3) == kRespSlverr,
           "partial-strobe write must answer SLVERR");
  TB_CHECK(h.reg_read(reg::kWatchdog) == 0, "partial-strobe write changed WATCHDOG");

  // Read-only registers ignore writes with OKAY
  TB_CHECK(h.reg_write(reg::kId, 0) == kRespOkay, "write to ID must answer OKAY");
  TB_CHECK(h.reg_read(reg::kId) == reg::kIdValue, "ID changed by a write");
  TB_CHECK(h.reg_write(reg::ring(1, reg::kSqHead), 5) == kRespOkay, "write to SQ_HEAD");
  TB_CHECK(h.reg_read(reg::ring(1, reg::kSqHead)) == 0, "SQ_HEAD changed by a write");

  // SIZE is ignored while the ring is enabled
  bench.sw.setup_ring(4, 5);
  h.reg_write(reg::ring(4, reg::kSize), 9);
  TB_CHECK(h.reg_read(reg::ring(4, reg::kSize)) == 5, "SIZE changed while ENABLE");
  TB_CHECK((h.reg_read(reg::ring(4, reg::kRingStatus)) & 1) == 1, "STATUS.ENABLED");
}

// =============================================================================
// RSA public operation: sizes, exponents and operand encodings
// =============================================================================

TOP_TEST(rsa_pub, 20000000) {
  Harness& h = bench.h;
  bring_up(bench);
  bench.sw.setup_ring(0, 5);

  struct Case {
    unsigned bits;
    uint64_t e;  // 0 draws a large random exponent
    unsigned lead_n, lead_m, lead_e;
  };
  const Case cases[] = {{1024, 65537, 0, 0, 0}, {2048, 65537, 0, 0, 0}, {3072, 3, 0, 0, 0},
                        {4096, 3, 0, 0, 0},     {1024, 3, 3, 1, 5},     {1025, 65537, 0, 0, 0},
                        {1537, 3, 1, 0, 0},     {2047, 3, 0, 2, 0},     {4095, 3, 0, 0, 0},
                        {1031, 0, 0, 0, 0},     {1024, 0, 7, 0, 3}};
  std::vector<Job*> jobs;
  for (const auto& c : cases) {
    Bytes n = random_bits(h.rng, c.bits, true, true);
    Bytes e = c.e ? from_u64(c.e)
                  : random_bits(h.rng, unsigned(h.rng.range(100, c.bits - 1)), true, true);
    Bytes m = random_below(h.rng, n);
    while (!m.empty() && m.front() == 0) m.erase(m.begin());
    std::string name = format("rsa%u_e%s", c.bits, c.e ? std::to_string(c.e).c_str() : "big");
    Job& job = rsa_pub(bench, 0, c.bits, with_leading_zeros(n, c.lead_n),
                       with_leading_zeros(e, c.lead_e), with_leading_zeros(m, c.lead_m), name,
                       JobOptions().straddled((c.bits % 2) == 1).slack(13));
    expect_ok(job);
    jobs.push_back(&job);
  }
  bench.sw.wait_jobs(jobs, kJobBound);
}

// Genuine keys: a signature made by OpenSSL opens to its message
TOP_TEST(rsa_pub_keys, 8000000) {
  Harness& h = bench.h;
  bring_up(bench);
  bench.sw.setup_ring(1, 4);
  for (unsigned bits : {1024u, 2048u}) {
    RsaKey key = openssl_rsa_key(bits);
    Bytes m = random_below(h.rng, key.n);
    Bytes s = openssl_rsa_private(key, m);
    Job& job = rsa_pub(bench, 1, bits, key.n, key.e, s, format("key%u", bits));
    expect_ok(job);
    job.check = [&h, m, bits](const Job& done) {
      Bytes seen = h.mem.peek(done.fields.result_addr, result_bytes(uint16_t(bits)));
      Bytes want = m;
      while (want.size() < seen.size()) want.insert(want.begin(), 0);
      TB_CHECK(seen == want, "RSA-%u signature did not open to its message", bits);
    };
  }
  bench.sw.wait_all(kJobBound);
}

// =============================================================================
// Raw operations
// =============================================================================

TOP_TEST(raw_ops, 20000000) {
  Harness& h = bench.h;
  bring_up(bench);
  bench.sw.setup_ring(2, 6);

  const unsigned sizes[] = {129, 192, 256, 320, 521, 1024, 1090, 2048, 4096};
  for (unsigned bits : sizes) {
    Bytes n = random_bits(h.rng, bits, true, true);
    Bytes a = random_below(h.rng, n);
    Bytes b = random_below(h.rng, n);
    submit_op(bench, 2, pri::OP_MOD_MUL, uint16_t(bits), {n, a, b}, format("mul%u", bits));

    Bytes e = random_bits(h.rng, bits >= 2048 ? 40 : std::min(bits, 96u), true, false);
    submit_op(bench, 2, pri::OP_MOD_EXP, uint16_t(bits), {n, a, e}, format("exp%u", bits),
              JobOptions().exp_check());

    Bytes x = random_bits(h.rng, unsigned(h.rng.range(1, 2 * bits)), true, false);
    submit_op(bench, 2, pri::OP_MOD_RED, uint16_t(bits), {n, x}, format("red%u", bits),
              JobOptions().slack(16));
  }

  // Inversion of units modulo primes, and Fermat's form modulo a composite
  for (unsigned bits : {129u, 256u, 521u}) {
    Bytes p = random_prime(bits);
    Bytes a = random_below(h.rng, p);
    if (bit_length(a) == 0) a = from_u64(2);
    Job& job = submit_op(bench, 2, pri::OP_MOD_INV, uint16_t(bits), {p, a}, format("inv%u", bits));
    job.check = [&h, p, a, bits](const Job& done) {
      if (done.status != pri::ST_OK) return;
      Bytes inverse = h.mem.peek(done.fields.result_addr, result_bytes(uint16_t(bits)));
      TB_CHECK(openssl_mod_mul(a, inverse, p) == from_u64(1),
               "job %s: a times the result is not 1 modulo p", done.name.c_str());
    };
  }
  Bytes composite = random_bits(h.rng, 300, true, true);
  submit_op(bench, 2, pri::OP_MOD_INV, 300, {composite, random_below(h.rng, composite)},
            "inv300_composite");
  bench.sw.wait_all(kJobBound);
}

// =============================================================================
// Corner cases: all-ones moduli and operands equal to N-1
// =============================================================================

TOP_TEST(corners, 20000000) {
  Harness& h = bench.h;
  bring_up(bench);
  bench.sw.setup_ring(3, 6);

  // All-ones moduli at s = 5, 6, 9, 17 and 64
  for (unsigned bits : {320u, 384u, 576u, 1088u, 4096u}) {
    Bytes n = all_ones(bits);
    Bytes top = minus_one(n);
    submit_op(bench, 3, pri::OP_MOD_MUL, uint16_t(bits), {n, top, top}, format("mul_ones%u", bits));
    submit_op(bench, 3, pri::OP_MOD_EXP, uint16_t(bits), {n, top, from_u64(3)},
              format("exp_ones%u", bits), JobOptions().exp_check());
    submit_op(bench, 3, pri::OP_MOD_RED, uint16_t(bits), {n, all_ones(2 * bits)},
              format("red_ones%u", bits));
    if (bits >= 1024) {
      Job& job = submit_op(bench, 3, pri::OP_RSA_PUB, uint16_t(bits), {n, top, from_u64(65537)},
                           format("rsa_ones%u", bits));
      expect_ok(job);
    }
  }

  // Largest MOD_RED inputs at 4,096 bits: x of 8,191 and 8,192 bits
  Bytes ones4096 = all_ones(4096);
  submit_op(bench, 3, pri::OP_MOD_RED, 4096, {ones4096, all_ones(8191)}, "red_x8191");
  submit_op(bench, 3, pri::OP_MOD_RED, 4096,
            {random_bits(h.rng, 4096, true, true), random_bits(h.rng, 8192, true, false)},
            "red_x8192_random");

  // Random moduli with every operand at N-1, and N-1 as a full-length exponent
  for (unsigned bits : {200u, 1024u, 2048u}) {
    Bytes n = random_bits(h.rng, bits, true, true);
    Bytes top = minus_one(n);
    uint8_t opcode = bits >= 1024 ? pri::OP_RSA_PUB : pri::OP_MOD_EXP;
    submit_op(bench, 3, opcode, uint16_t(bits), {n, top, from_u64(65537)},
              format("pow_top%u", bits), JobOptions().exp_check());
    submit_op(bench, 3, pri::OP_MOD_MUL, uint16_t(bits), {n, top, top}, format("mul_top%u", bits));
    submit_op(bench, 3, pri::OP_MOD_RED, uint16_t(bits), {n, n}, format("red_n%u", bits));

    // Both of these run a full-length exponent, so they stay at the small size
    if (bits == 200) {
      submit_op(bench, 3, pri::OP_MOD_INV, uint16_t(bits), {n, top}, "inv_top200");
      submit_op(bench, 3, pri::OP_MOD_EXP, uint16_t(bits), {n, top, top}, "exp_top_top200",
                JobOptions().exp_check());
    }
  }
  for (const auto& job : bench.sw.jobs) expect_ok(*job);
  bench.sw.wait_all(kJobBound);
}

// =============================================================================
// RSA public operation at 100-cycle host latency
// =============================================================================

namespace {

// Stated figures of RSA_PUB with e = 65537 at 100-cycle host latency
constexpr uint64_t kRsa2048ComputeBound = 11579;
constexpr uint64_t kRsa2048DoorbellBound = 12017;
constexpr uint64_t kRsa1024ComputeBound = 4687;

// One RSA_PUB job with e = 65537 on an idle engine, bounded by the stated
// figures. A doorbell bound of 0 prints that figure without bounding it.
void perf_rsa_pub(Bench& bench, unsigned bits, uint64_t compute_bound, uint64_t doorbell_bound) {
  Harness& h = bench.h;
  bring_up(bench);
  h.mem.config.latency_min = h.mem.config.latency_max = 100;
  bench.sw.setup_ring(0, 2);
  uint32_t width = h.reg_read(reg::kWidth);
  TB_CHECK(width == 6, "WIDTH reads %u after reset, 6 expected", width);

  Bytes n = random_bits(h.rng, bits, true, true);
  Bytes m = random_below(h.rng, n);
  std::string name = format("rsa%u", bits);
  Job& job = rsa_pub(bench, 0, bits, n, from_u64(65537), m, name);
  expect_ok(job);
  bench.sw.wait_all(kJobBound);
  TB_CHECK(job.status == pri::ST_OK, "RSA-%u RSA_PUB ended with %s", bits,
           pri::status_name(job.status));
  TB_CHECK(job.record_cycle > job.doorbell_cycle, "record arrival before the doorbell");

  uint64_t compute = job.cycles;
  uint64_t latency = job.record_cycle - job.doorbell_cycle;
  measure(format("rsa%u_pub_compute_cycles", bits), compute);
  measure(format("rsa%u_pub_doorbell_to_completion", bits), latency);
  measure(format("rsa%u_pub_compute_bound", bits), compute_bound);
  if (doorbell_bound) measure(format("rsa%u_pub_doorbell_bound", bits), doorbell_bound);

  std::string missed;
  if (compute > compute_bound) {
    missed += format("%llu compute cycles (bound %llu)", (unsigned long long)compute,
                     (unsigned long long)compute_bound);
  }
  if (doorbell_bound && latency > doorbell_bound) {
    missed += format("%s%llu cycles from doorbell to record (bound %llu)",
                     missed.empty() ? "" : ", ", (unsigned long long)latency,
                     (unsigned long long)doorbell_bound);
  }
  TB_CHECK(missed.empty(), "RSA-%u RSA_PUB with e = 65537 at WIDTH 6 took %s", bits,
           missed.c_str());
}

}  // namespace

TOP_TEST(perf_rsa2048, 4000000) {
  perf_rsa_pub(bench, 2048, kRsa2048ComputeBound, kRsa2048DoorbellBound);
}

TOP_TEST(perf_rsa1024, 2000000) { perf_rsa_pub(bench, 1024, kRsa1024ComputeBound, 0); }

}  // namespace tb
