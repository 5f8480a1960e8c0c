// =============================================================================
// fault_targets.h : flip targets of the fault-injection build
// =============================================================================

#ifndef TB_FAULT_TARGETS_H
#define TB_FAULT_TARGETS_H

#include <cstdint>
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

enum Group { GROUP_ARRAY, GROUP_WINDOW, GROUP_DATAPATH };
extern const char* const kGroupNames[];

struct Targets {
  std::vector<Target> array;     // registers under u_mont
  std::vector<Target> memory;    // storage arrays under u_opmem
  std::vector<Target> datapath;  // registers under u_opmem
};

Targets find_targets(Harness& h);

// Flips a random bit of a register, drawn by width, or of a nonzero storage
// word of the group, and returns where it was
std::string flip_bit(Rng& rng, const Targets& targets, Group group);

}  // namespace tb

#endif
