// =============================================================================
// ecc_bench.h : curve keys, jobs and random words for top-level tests
// =============================================================================

#ifndef ECC_BENCH_H
#define ECC_BENCH_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "bench.h"
#include "pri_curve.h"

namespace tb {

using pri::Octets;

// =============================================================================
// Random words
// =============================================================================

// Every entropy word is a fixed function of its number, so the words a job
// will take are known when it is submitted. The pool is read in the order the
// words were accepted, and a reset empties it. A curve job takes its words
// once it passes validation.
class WordScript {
 public:
  WordScript(Harness& h, uint64_t seed);

  uint64_t word(uint64_t ordinal) const;
  // Call before a reset, so the next accepted word starts the new pool
  void restart();
  std::vector<uint64_t> peek(unsigned count) const;
  void advance(unsigned count) { next += count; }

  std::map<uint64_t, uint64_t> overrides;  // word by number
  uint64_t next = 0;                       // number of the next word a job takes

 private:
  Harness& h_;
  uint64_t seed_;
};

// =============================================================================
// Keys and jobs
// =============================================================================

struct CurveKey {
  uint8_t curve = pri::CURVE_P256;
  Octets scalar;         // d, or k of X25519
  pri::AffinePoint pub;  // d G, unused for X25519
};

Octets random_scalar(Rng& rng, const Octets& limit);
CurveKey make_curve_key(Rng& rng, uint8_t curve);
// ECDSA signature by OpenSSL with a nonce drawn from the test's seeded generator,
// so that verify inputs and their cycle counts repeat from the seed
pri::Signature seeded_signature(Rng& rng, uint8_t curve, const Octets& d, const Octets& digest);
void load_curve_key(Bench& bench, unsigned slot, const CurveKey& key, uint8_t grant);
Octets point_pair(uint8_t curve, const pri::AffinePoint& point);

// Descriptors with their inputs placed and a canary-filled result buffer
pri::Descriptor sign_fields(Bench& bench, uint8_t curve, unsigned slot, const Octets& digest);
pri::Descriptor verify_fields(Bench& bench, uint8_t curve, const Octets& q_pair,
                              const Octets& digest, const Octets& signature_pair);
pri::Descriptor ecdh_fields(Bench& bench, uint8_t curve, unsigned slot, const Octets& q_pair);
pri::Descriptor x25519_fields(Bench& bench, unsigned slot, const Octets& u);

// Submits with the job's random words in the model, and checks every OK
// result with OpenSSL's own ECDSA, ECDH or X25519 code on completion
Job& submit_curve(Bench& bench, WordScript& script, unsigned ring, const pri::Descriptor& fields,
                  const std::string& name, bool doorbell = true);

// Statuses that validation returns, when the job takes no random words
bool fails_validation(const pri::Expected& expected);

// Results checked by OpenSSL so far
unsigned curve_checked();

void enable_error_irqs(Harness& h);

}  // namespace tb

#endif  // ECC_BENCH_H
