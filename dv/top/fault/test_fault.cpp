// =============================================================================
// test_fault.cpp : single-bit faults in RSA-1024 CRT and DH-1024 jobs
// =============================================================================

#include "bench.h"
#include "fault_targets.h"

namespace tb {
namespace {

void run_faults(Bench& bench, uint8_t opcode, unsigned flips) {
  Harness& h = bench.h;
  const unsigned bits = 1024;
  std::vector<uint64_t> beats;
  Bytes input;
  if (opcode == pri::OP_RSA_CRT) {
    RsaKey key = seeded_rsa_key(h.rng, bits);
    beats = rsa_crt_beats(key, bits);
    input = random_below(h.rng, key.n);
  } else {
    Bytes p = seeded_prime(h.rng, bits);
    beats = dh_beats(p, random_below(h.rng, p), bits);
    input = random_below(h.rng, p);
  }

  // An RSA_CRT miss is a failing signature released, so none may occur. The
  // release check of DH compares R1 with g R0 and cannot see a fault in g
  // itself, so DH misses are printed and counted only.
  Campaign campaign;
  campaign.label = opcode == pri::OP_RSA_CRT ? "RSA_CRT-1024" : "DH-1024";
  campaign.measure = opcode == pri::OP_RSA_CRT ? "fault_crt" : "fault_dh";
  campaign.runs = flips;
  campaign.result_bytes = result_bytes(bits);
  campaign.floor_percent = opcode == pri::OP_RSA_CRT ? 100 : 0;
  campaign.start = [&, opcode](uint32_t watchdog) -> Job& {
    Software& sw = bench.sw;
    bring_up(bench);
    sw.forget();
    sw.setup_ring(0, 2);
    TB_CHECK(h.key_load(0, beats), "fault run key refused");
    h.reg_write(reg::kSlotGrant, 0x01);
    h.reg_write(reg::kWatchdog, watchdog);
    return submit_op(bench, 0, opcode, uint16_t(bits), {input}, "fault_job",
                     JobOptions().key_slot(0));
  };
  run_campaign(bench, campaign);
}

}  // namespace

// Fault injection in the CI share: two RSA-1024 CRT flips
TOP_TEST(fault_smoke, 40000000) { run_faults(bench, pri::OP_RSA_CRT, 2); }

// 300 RSA-1024 CRT signatures, each with one flipped bit
TOP_TEST(fault_crt_300, 2000000000) { run_faults(bench, pri::OP_RSA_CRT, 300); }

// 60 DH-1024 jobs, each with one flipped bit
TOP_TEST(fault_dh, 400000000) { run_faults(bench, pri::OP_DH, 60); }

}  // namespace tb
