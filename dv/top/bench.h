// =============================================================================
// bench.h : test registry and job helpers
// =============================================================================

#ifndef BENCH_H
#define BENCH_H

#include <cstdint>
#include <string>
#include <vector>

#include "harness.h"
#include "operands.h"
#include "software.h"

namespace tb {

struct Bench {
  Harness& h;
  Software& sw;
  uint64_t seed;
};

// =============================================================================
// Registry
// =============================================================================

struct TestCase {
  const char* name;
  void (*run)(Bench&);
  uint64_t cycle_limit;
};

std::vector<TestCase>& registry();

struct Registration {
  Registration(const char* name, void (*run)(Bench&), uint64_t cycle_limit) {
    registry().push_back({name, run, cycle_limit});
  }
};

#define TOP_TEST(name, cycle_limit)                                               \
  static void test_##name(::tb::Bench& bench);                                    \
  static ::tb::Registration registration_##name(#name, test_##name, cycle_limit); \
  static void test_##name(::tb::Bench& bench)

// =============================================================================
// Jobs
// =============================================================================

struct JobOptions {
  bool straddle = false;      // buffers cross a 4 KiB boundary
  uint32_t result_slack = 0;  // canary bytes past the result
  bool doorbell = true;
  bool exp_openssl = false;  // check in1^in2 mod in0 with BN_mod_exp
  uint8_t slot = 0;

  JobOptions& straddled(bool value = true) {
    straddle = value;
    return *this;
  }
  JobOptions& slack(uint32_t bytes) {
    result_slack = bytes;
    return *this;
  }
  JobOptions& deferred() {
    doorbell = false;
    return *this;
  }
  JobOptions& key_slot(unsigned value) {
    slot = uint8_t(value);
    return *this;
  }
  JobOptions& exp_check() {
    exp_openssl = true;
    return *this;
  }
};

size_t input_count(uint8_t opcode);
unsigned result_bytes(uint16_t size_bits);

// Places the inputs and a canary-filled result buffer, then submits
Job& submit_op(Bench& bench, unsigned ring, uint8_t opcode, uint16_t size_bits,
               const std::vector<Bytes>& inputs, const std::string& name,
               const JobOptions& options = {});

// Start-up common to every test: reset, sweeps, identity
void bring_up(Bench& bench);

void measure(const std::string& name, uint64_t value);

// =============================================================================
// Key-load beats
// =============================================================================

uint64_t key_header(uint8_t key_type, uint16_t size_bits, uint8_t curve, uint8_t words);
// Big-endian value as `words` little-endian 64-bit words
std::vector<uint64_t> to_words(const Bytes& value, unsigned words);
std::vector<uint64_t> rsa_crt_beats(const RsaKey& key, uint16_t size_bits);
std::vector<uint64_t> dh_beats(const Bytes& p, const Bytes& x, uint16_t size_bits);

}  // namespace tb

#endif  // BENCH_H
