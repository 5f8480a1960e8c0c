// =============================================================================
// curve_corpus.h : malformed curve jobs for the corpus
// =============================================================================

#ifndef CURVE_CORPUS_H
#define CURVE_CORPUS_H

#include <cstdint>
#include <string>
#include <vector>

#include "corpus.h"

namespace pri {

struct CurveCorpusConfig {
  std::string seed_name = "primrose-corpus-curve";
  unsigned count = 600;
  // Case i owns [host_base + i * kCorpusCaseSpan, + kCorpusCaseSpan)
  uint64_t host_base = 0x300000000ull;
  unsigned combination_percent = 20;
};

enum CurveCorpusSlot : unsigned {
  kCurveSlotP256      = 0,
  kCurveSlotP384      = 1,
  kCurveSlotP521      = 2,
  kCurveSlotX25519    = 3,
  kCurveSlotUngranted = 4,
  kCurveSlotEmpty     = 5,
  kCurveSlotZeroD     = 6,
  kCurveSlotOrderD    = 7,
  kCurveSlotWideD     = 8
};

// Keys to load, and grants to write, before the curve cases run
std::vector<CorpusSlot> curve_corpus_slots(const CurveCorpusConfig& config);

// Every status the curve corpus aims at with a class of its own
std::vector<uint8_t> curve_corpus_codes();

// Cases that all fail; the model's status for ring 0 is in each case
std::vector<CorpusCase> make_curve_corpus(const CurveCorpusConfig& config, const Model& model);

}  // namespace pri

#endif  // CURVE_CORPUS_H
