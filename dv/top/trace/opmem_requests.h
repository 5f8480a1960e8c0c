// =============================================================================
// opmem_requests.h : operand-memory requests seen at u_opmem
// =============================================================================

#ifndef TB_OPMEM_REQUESTS_H
#define TB_OPMEM_REQUESTS_H

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"

namespace tb {

// Requester indices and bank count of the package
constexpr unsigned kRequesterMont = 0;
constexpr unsigned kRequesterMalu = 1;
constexpr unsigned kRequesterRecode = 2;
constexpr unsigned kRequesters = 7;
constexpr unsigned kComputeRequesters = 3;
constexpr unsigned kBanks = 4;
constexpr unsigned kOpmemAddrBits = 11;

struct BankRequest {
  bool valid = false;
  bool write = false;
  uint32_t addr = 0;
  uint64_t data = 0;
  bool parity = false;  // write parity, where the request carries one
};

// Reads the request input of the operand memory (one request per requester
// and bank) through the simulator's scope table. The build must make that
// port public, and a build that does not fails the test here. Every request
// on lane b must address bank b, which the trace checks, so a field layout
// that does not match the package shows at once.
class OpmemRequests {
 public:
  explicit OpmemRequests(Harness& h);

  BankRequest get(unsigned requester, unsigned bank) const;
  unsigned addr_bits() const { return addr_bits_; }
  bool has_parity() const { return parity_; }
  const std::string& name() const { return name_; }

 private:
  const uint32_t* element(unsigned requester) const;
  uint64_t field(const uint32_t* words, unsigned offset, unsigned bits) const;

  std::string name_;
  const void* var_ = nullptr;  // VerilatedVar
  uint8_t* data_ = nullptr;
  bool unpacked_ = false;
  unsigned element_bits_ = 0;  // one requester's four bank requests
  unsigned request_bits_ = 0;
  unsigned addr_bits_ = 0;
  bool parity_ = false;
  bool descending_ = true;  // packed requester dimension [N-1:0]
};

// =============================================================================
// Compute-side request trace
// =============================================================================

// One cycle of the compute side: for requester k (array, ALU, recoding) and
// bank b, bit 2 (4 k + b) is a request and the bit above it a write
using TraceCycle = uint32_t;

struct Trace {
  std::string name;
  uint64_t first = 0;  // cycle of the first compute-side request
  std::vector<TraceCycle> cycles;

  uint64_t hash() const;
  // Requests and writes per requester
  std::string summary() const;
};

// Records every cycle from start() to stop(), then trims the record to the
// first and last cycle with a compute-side request
class TraceRecorder {
 public:
  explicit TraceRecorder(Harness& h);

  void start();
  Trace stop(const std::string& name);

 private:
  struct State {
    explicit State(Harness& h) : requests(h) {}
    OpmemRequests requests;
    bool recording = false;
    uint64_t start = 0;
    std::vector<TraceCycle> cycles;
    std::string misplaced;  // first request whose address is not in its bank
  };
  Harness& h_;
  std::shared_ptr<State> state_;
};

std::string describe_cycle(TraceCycle cycle);

// Compares two traces cycle by cycle over their first `length` cycles, or
// over all of both when length is 0, which also needs equal lengths. Returns
// an empty string when they agree, otherwise the first differences.
std::string compare_traces(const Trace& a, const Trace& b, size_t length = 0);

}  // namespace tb

#endif
