// =============================================================================
// fault_targets.h : flip targets of the fault-injection build
// =============================================================================

#ifndef TB_FAULT_TARGETS_H
#define TB_FAULT_TARGETS_H

#include <cstdint>
#include <functional>
#include <string>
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
