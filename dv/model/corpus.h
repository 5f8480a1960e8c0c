// =============================================================================
// corpus.h : seeded corpus of malformed descriptors and operands
// =============================================================================

#ifndef PRI_CORPUS_H
#define PRI_CORPUS_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "pri_model.h"

namespace pri {

// Bytes the case places in host memory
struct HostRegion {
  uint64_t addr;
  std::vector<uint8_t> bytes;
};

// Byte range whose 16-byte beats answer SLVERR
struct HostErrorRange {
  uint64_t addr;
  uint64_t length;
};

struct CorpusCase {
  std::string name;                   // seed name / class / number
  std::string error_class;            // defect class, "combination" for several
  uint8_t intended = ST_OK;           // code the class aims at, ST_OK for combinations
  std::vector<uint8_t> defect_codes;  // code of each defect applied
  std::array<uint8_t, 64> desc{};
  std::vector<HostRegion> regions;
  std::vector<HostErrorRange> read_errors;
  std::vector<HostErrorRange> write_errors;
  uint8_t status = ST_OK;  // model prediction, ring 0

  // Host memory of this case alone, for the model or a simple testbench
  void fill(MemoryHost& host) const;
  Expected predict(const Model& model, unsigned ring, uint16_t index) const;
};

struct CorpusConfig {
  std::string seed_name = "primrose-corpus";
  unsigned count = 3000;
  // Case i owns [host_base + i * kCorpusCaseSpan, + kCorpusCaseSpan)
  uint64_t host_base = 0x100000000ull;
  // Share of combination cases in percent
  unsigned combination_percent = 20;
  // Largest size_bits for the cases that run the arithmetic (result write errors)
  unsigned compute_size_max = 512;
  // RSA_CRT and DH cases on the slots of corpus_slots()
  bool private_ops = false;
  // RSA_CRT cases that fail their verify, each a whole signature
  bool private_compute = false;
};

// Slots of the private-key cases, all of 1,024-bit keys but one
constexpr unsigned kCorpusKeyBits = 1024;
enum CorpusSlotIndex : unsigned {
  kSlotRsa       = 0,
  kSlotDh        = 1,
  kSlotUngranted = 2,
  kSlotEmpty     = 3,
  kSlotRsaZero   = 4,
  kSlotRsaEvenQ  = 5,
  kSlotRsaShort  = 6,
  kSlotRsaZeroDq = 7,
  kSlotRsaVerify = 8,
  kSlotDhZero    = 9,
  kSlotDhEven    = 10,
  kSlotDhShort   = 11,
  kSlotDhZeroX   = 12,
  kSlotRsaWide   = 13,
  kSlotRsaZeroE  = 14,
  kSlotRsaEvenN  = 15
};

struct CorpusSlot {
  unsigned slot;
  std::vector<uint64_t> beats;  // header, then data words
  uint8_t grant;
};

// Keys to load, and grants to write, before the private-key cases run
std::vector<CorpusSlot> corpus_slots(const CorpusConfig& config);

constexpr uint64_t kCorpusCaseSpan = 0x8000;

// Every status the corpus aims at with a class of its own
std::vector<uint8_t> corpus_codes(const CorpusConfig& config);

std::vector<CorpusCase> make_corpus(const CorpusConfig& config, const Model& model);

// Stable 64-bit seed from a readable name
uint64_t seed_from_name(const std::string& name);

}  // namespace pri

#endif  // PRI_CORPUS_H
