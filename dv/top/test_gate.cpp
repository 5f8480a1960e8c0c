// =============================================================================
// test_gate.cpp : short job set for the synthesized netlist
// =============================================================================

#include "ecc_bench.h"

namespace tb {
namespace {

constexpr uint64_t kJobBound = 3000000;

void expect_prediction(const Job& job, uint8_t code) {
  TB_CHECK(job.expected.status == code, "job %s: the model gives %s (%s), the job was built for %s",
           job.name.c_str(), pri::status_name(job.expected.status), job.expected.note.c_str(),
           pri::status_name(code));
}

}  // namespace

// One job of each kind on one ring, queued together from reset, so that
// every job but the first loads while the one before it computes. The
// malformed descriptor sits between two good jobs. Every record and result
// is checked against the reference model by the software driver, and the
// RSA and curve results a second time by OpenSSL.
TOP_TEST(gate_set, 3000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  script.restart();
  bring_up(bench);
  enable_error_irqs(h);
  sw.setup_ring(0, 3);

  // Keys: RSA-1024 CRT in slot 0, P-256 in slot 1, X25519 in slot 2
  RsaKey rsa = seeded_rsa_key(h.rng, 1024);
  TB_CHECK(h.key_load(0, rsa_crt_beats(rsa, 1024)), "RSA-1024 CRT key refused");
  h.reg_write(reg::kSlotGrant, 0x01);
  CurveKey ecdsa = make_curve_key(h.rng, pri::CURVE_P256);
  load_curve_key(bench, 1, ecdsa, 0x01);
  CurveKey x25519 = make_curve_key(h.rng, pri::CURVE_X25519);
  load_curve_key(bench, 2, x25519, 0x01);

  // RSA_PUB at 2,048 bits
  Bytes n = random_bits(h.rng, 2048, true, true);
  Job& rsa_pub = submit_op(bench, 0, pri::OP_RSA_PUB, 2048,
                           {n, random_below(h.rng, n), from_u64(65537)}, "rsa_pub_2048");
  expect_prediction(rsa_pub, pri::ST_OK);

  // Malformed: an RSA_PUB descriptor with bit 40 of word 7 set
  Bytes n_bad = random_bits(h.rng, 1024, true, true);
  pri::Descriptor bad = make_descriptor(pri::OP_RSA_PUB, 1024, uint32_t(h.rng.next()));
  bad.in0_addr = sw.place(n_bad);
  bad.in0_len = uint32_t(n_bad.size());
  Bytes m_bad = random_below(h.rng, n_bad);
  bad.in1_addr = sw.place(m_bad);
  bad.in1_len = uint32_t(m_bad.size());
  Bytes e_bad = from_u64(65537);
  bad.in2_addr = sw.place(e_bad);
  bad.in2_len = uint32_t(e_bad.size());
  bad.result_len = result_bytes(1024);
  bad.result_addr = sw.alloc(bad.result_len);
  h.mem.poke(bad.result_addr, h.rng.bytes(bad.result_len));
  bad.reserved7 = 1ull << 40;
  Job& malformed = sw.submit(0, bad, "malformed");
  expect_prediction(malformed, pri::ST_RESERVED_BITS);

  // RSA-1024 CRT takes two random words ahead of the curve jobs
  const unsigned crt_words = 2;
  h.model.set_random_words(script.peek(crt_words));
  Job& crt = submit_op(bench, 0, pri::OP_RSA_CRT, 1024, {random_below(h.rng, rsa.n)}, "rsa_crt_1024",
                       JobOptions().key_slot(0));
  expect_prediction(crt, pri::ST_OK);
  script.advance(crt_words);

  Job& sign = submit_curve(bench, script, 0, sign_fields(bench, pri::CURVE_P256, 1, h.rng.bytes(32)),
                           "ecdsa_sign_p256");
  expect_prediction(sign, pri::ST_OK);
  Job& exchange = submit_curve(bench, script, 0, x25519_fields(bench, 2, h.rng.bytes(32)), "x25519");
  expect_prediction(exchange, pri::ST_OK);

  std::vector<Job*> jobs = {&rsa_pub, &malformed, &crt, &sign, &exchange};
  sw.wait_jobs(jobs, kJobBound);
  for (Job* job : jobs) {
    uint8_t want = job == &malformed ? pri::ST_RESERVED_BITS : pri::ST_OK;
    TB_CHECK(job->done && job->status == want, "job %s ended with %s, expected %s",
             job->name.c_str(), pri::status_name(job->status), pri::status_name(want));
    measure("gate_set_" + job->name + "_compute_cycles", job->cycles);
  }
  TB_CHECK(malformed.cycles == 0, "the malformed job reports %u compute cycles", malformed.cycles);
  TB_CHECK(sw.rsa_checked >= 1 && sw.crt_checked >= 1 && curve_checked() >= 2,
           "results checked by OpenSSL: RSA_PUB %u, RSA_CRT %u, curve %u", sw.rsa_checked,
           sw.crt_checked, curve_checked());

  // An input error raises no error interrupt
  TB_CHECK(!h.irq_error(), "error interrupt raised by an input error");
}

}  // namespace tb
