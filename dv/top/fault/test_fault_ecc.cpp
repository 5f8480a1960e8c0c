// =============================================================================
// test_fault_ecc.cpp : single-bit faults during P-256 signatures
// =============================================================================

#include "curve_openssl.h"
#include "ecc_bench.h"
#include "fault_targets.h"

namespace tb {
namespace {

constexpr uint64_t kWord = 0x5d3a9c61e2b7408full;

// Every random word is one constant, so every run signs with the same nonce
// and the fault-free signature is the reference
void run_ecc_faults(Bench& bench, unsigned flips) {
  Harness& h = bench.h;
  CurveKey key = make_curve_key(h.rng, pri::CURVE_P256);
  Octets digest = h.rng.bytes(32);

  Campaign campaign;
  campaign.label = "P-256 sign";
  campaign.measure = "fault_ecc";
  campaign.runs = flips;
  campaign.result_bytes = pri::curve_result_bytes(pri::OP_ECDSA_SIGN, pri::CURVE_P256);
  campaign.floor_percent = 95;
  campaign.start = [&](uint32_t watchdog) -> Job& {
    Software& sw = bench.sw;
    h.ent.constant = kWord;
    bring_up(bench);
    sw.forget();
    sw.setup_ring(0, 2);
    load_curve_key(bench, 0, key, 0x01);
    h.reg_write(reg::kWatchdog, watchdog);
    h.model.set_random_words(
        std::vector<uint64_t>(pri::curve_random_words(pri::OP_ECDSA_SIGN, key.curve), kWord));
    return sw.submit(0, sign_fields(bench, key.curve, 0, digest), "fault_sign");
  };
  run_campaign(bench, campaign);
}

}  // namespace

// Three P-256 flips, a check of the fault build for the curve path
TOP_TEST(fault_ecc_smoke, 40000000) { run_ecc_faults(bench, 3); }

// 300 P-256 signatures, each with one flipped bit
TOP_TEST(fault_ecc_300, 2000000000) { run_ecc_faults(bench, 300); }

}  // namespace tb
