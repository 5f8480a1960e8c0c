// =============================================================================
// fault_targets.h : flip targets of the fault-injection build
// =============================================================================

#ifndef TB_FAULT_TARGETS_H
#define TB_FAULT_TARGETS_H

#include <cstdint>
#include <cstdio>
#include <cstring>
#include <exception>
#include <functional>
#include <string>
#include <type_traits>
#include <vector>

#include "bench.h"

namespace tb {

// One variable made public by the configuration file of this build
struct Target {
  std::string name;
  uint8_t* data = nullptr;
  uint32_t bits = 0;     // per entry
  uint32_t bytes = 0;    // storage per entry
  uint32_t entries = 1;  // unpacked elements
};

enum Group { GROUP_ARRAY, GROUP_WINDOW, GROUP_DATAPATH, GROUP_WRITEBACK };
extern const char* const kGroupNames[];

struct Targets {
  std::vector<Target> array;      // registers under u_mont
  std::vector<Target> memory;     // storage arrays under u_opmem
  std::vector<Target> datapath;   // registers under u_opmem
  std::vector<Target> writeback;  // array registers from the final select to operand memory
};

// The write-back path is told by the names the simulator gives the array's
// registers (write-back queue, result store and the request to operand
// memory), so the list is printed wherever it is used
bool writeback_name(const std::string& name);
Targets find_targets(Harness& h);
void print_writeback(const Targets& targets);

// A 64-bit word found in a register, at any bit offset
struct Holder {
  const Target* target = nullptr;
  uint32_t entry = 0;
  uint32_t offset = 0;
  std::string where() const;
};
std::vector<Holder> find_word(const std::vector<Target>& pool, uint64_t word);
void flip_holder(const Holder& holder, unsigned bit);

// Flips a random bit of a register, drawn by width, or of a nonzero storage
// word of the group, and returns where it was
std::string flip_bit(Rng& rng, const Targets& targets, Group group);

// =============================================================================
// Child processes
// =============================================================================

// run_child_bytes of the harness for one fixed-size result
template <typename Result, typename Body>
bool run_child(Body&& body, Result& result) {
  static_assert(std::is_trivially_copyable<Result>::value, "a child result crosses a pipe");
  std::string bytes;
  bool ended = run_child_bytes(
      [&]() -> std::string {
        Result out = body();
        return std::string(reinterpret_cast<const char*>(&out), sizeof out);
      },
      bytes);
  if (!ended || bytes.size() != sizeof(Result)) return false;
  std::memcpy(&result, bytes.data(), sizeof result);
  return true;
}

// The same for a result with a `placed` field, -1 when the child failed, and
// a text field `where`, which then holds the reason
template <typename Result, typename Body>
Result child_result(Body&& body) {
  Result result;
  bool ended = run_child(
      [&]() -> Result {
        try {
          return body();
        } catch (const std::exception& error) {
          Result failed;
          failed.placed = -1;
          std::snprintf(failed.where, sizeof failed.where, "%s", error.what());
          return failed;
        }
      },
      result);
  if (!ended) {
    result = Result();
    result.placed = -1;
    std::snprintf(result.where, sizeof result.where, "the child ended without a result");
  }
  return result;
}

// =============================================================================
// Campaigns
// =============================================================================

// One job of a private-key operation, run once without a fault for its
// result and timing, then again with a child process forked at every flip
// cycle of the shard. Each child flips its bit, runs the job to its record
// and reports its score, while the parent goes on fault-free to the next flip.
struct Campaign {
  std::string label;    // as printed, "RSA_CRT-1024"
  std::string measure;  // prefix of the MEASURE names
  unsigned runs = 0;
  unsigned result_bytes = 0;
  unsigned floor_percent = 0;  // of runs detected or harmless, 0 for none
  // Resets the block, loads the key and submits the job with this WATCHDOG
  std::function<Job&(uint32_t watchdog)> start;
};

void run_campaign(Bench& bench, const Campaign& campaign);

}  // namespace tb

#endif
