// =============================================================================
// software.h : ring driver and completion scoreboard
// =============================================================================

#ifndef SOFTWARE_H
#define SOFTWARE_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"

namespace tb {

// =============================================================================
// Job
// =============================================================================

struct Job {
  std::string name;
  unsigned ring = 0;
  uint16_t index = 0;
  pri::Descriptor fields;
  std::array<uint8_t, 64> desc{};
  pri::Expected expected;
  uint32_t result_buffer = 0;   // bytes reserved at the result address
  std::vector<uint8_t> canary;  // result buffer contents before the job
  bool may_abort = false;       // ST_ABORTED is also accepted
  std::vector<uint8_t> also;    // other codes accepted, each with no result
  bool scored = false;          // any status, the test judges an OK result itself
  uint64_t submit_cycle = 0;
  uint64_t doorbell_cycle = 0;  // doorbell write accepted
  uint64_t record_cycle = 0;    // completion record reached memory
  bool done = false;
  bool abandoned = false;  // in flight when the block was reset
  bool mismatch = false;   // differed from its prediction
  uint8_t status = 0;
  uint32_t cycles = 0;
  std::function<void(const Job&)> check;  // extra check on completion
};

// =============================================================================
// Software driver
// =============================================================================

class Software {
 public:
  explicit Software(Harness& harness);

  // Host buffers from a bump allocator, optionally placed to straddle 4 KiB
  uint64_t alloc(size_t bytes, size_t align = 16, bool straddle = false);
  uint64_t place(const std::vector<uint8_t>& bytes, bool straddle = false);

  // Ring set-up through registers
  void setup_ring(unsigned ring, unsigned size_log2, unsigned weight = 1);
  void enable(unsigned ring);
  void abort(unsigned ring);
  bool ring_idle(unsigned ring);

  // Descriptor into the submission ring, then the doorbell unless deferred
  Job& submit(unsigned ring, const pri::Descriptor& fields, const std::string& name,
              bool doorbell = true);
  Job& submit_desc(unsigned ring, const std::array<uint8_t, 64>& desc, const std::string& name,
                   bool doorbell = true);
  void doorbell(unsigned ring);
  unsigned free_entries(unsigned ring) const;

  // Completion consumption
  unsigned poll(unsigned ring);
  unsigned poll_all();
  void wait_all(uint64_t progress_bound);
  void wait_jobs(const std::vector<Job*>& jobs, uint64_t progress_bound);
  void advance(const Job& job, uint64_t target);
  unsigned outstanding() const;

  // Interrupt mode: wait for a ring line, clear its status bit, then drain
  bool use_irq = false;
  unsigned cq_head_batch = 1;  // CQ_HEAD written after this many records

  // Record-arrival order over all rings, one entry per record
  std::vector<unsigned> arrival_rings;
  std::vector<std::unique_ptr<Job>> jobs;

  // Forget ring state after a reset of the block
  void forget();

  struct Ring {
    bool configured = false;
    uint64_t sq_base = 0;
    uint64_t cq_base = 0;
    unsigned size_log2 = 0;
    uint32_t sq_tail = 0;
    uint32_t cq_head = 0;
    uint32_t unwritten_head = 0;
    bool phase = true;
    std::deque<Job*> in_flight;
    std::map<uint32_t, uint64_t> record_cycle;  // by CQ entry
  };
  std::array<Ring, 8> rings;

  void check_completion(Job& job, const uint8_t record[16], unsigned entry);
  void check_rsa(const Job& job);
  unsigned rsa_checked = 0;  // RSA_PUB results recomputed by OpenSSL
  void check_crt(const Job& job);
  unsigned crt_checked = 0;  // RSA_CRT signatures opened by OpenSSL

 private:
  Harness& h_;
  uint64_t next_addr_ = 0x0000'0001'2000'0000ULL;
};

// Descriptor of a job that uses in0..in2 and a result buffer
pri::Descriptor make_descriptor(uint8_t opcode, uint16_t size_bits, uint32_t tag);

}  // namespace tb

#endif  // SOFTWARE_H
