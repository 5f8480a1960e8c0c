// =============================================================================
// shards.h : long tests split over processes
// =============================================================================

#ifndef TB_SHARDS_H
#define TB_SHARDS_H

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "harness.h"
#include "verilated.h"

namespace tb {

// A long test is a list of units, each with a seed of its own made from the
// test's seed and its number. +shards=N and +shard=K run the units of shard
// K only, so N processes side by side run the whole test. Every process
// prints the lines that run_top.sh combines over the shards:
//   SHARD k n units total     this shard and the size of the test
//   UNIT u                    unit u finished and was scored
//   TALLY name value          summed over the shards
//   ONE name value            one value per name over all shards
//   FLOOR name percent total  sum(name) at least percent of sum(total)
//   NEED name                 sum(name) above zero
struct Shard {
  unsigned index = 0;
  unsigned count = 1;
  bool whole() const { return count == 1; }
};

inline unsigned plus_value(Harness& h, const char* name, unsigned fallback) {
  std::string arg = h.context()->commandArgsPlusMatch(name);
  size_t equals = arg.find('=');
  if (equals == std::string::npos) return fallback;
  return unsigned(std::strtoul(arg.c_str() + equals + 1, nullptr, 0));
}

inline Shard shard_of(Harness& h) {
  Shard shard;
  shard.count = std::max(1u, plus_value(h, "shards=", 1));
  shard.index = plus_value(h, "shard=", 0);
  TB_CHECK(shard.index < shard.count, "+shard=%u is not below +shards=%u", shard.index,
           shard.count);
  return shard;
}

// Units of one shard, in unit order. Units go longest first to the shard
// with the least work so far, so every shard computes the same split.
inline std::vector<unsigned> shard_units(const Shard& shard, const std::vector<uint64_t>& costs) {
  std::vector<unsigned> order(costs.size());
  for (unsigned i = 0; i < order.size(); ++i) order[i] = i;
  std::stable_sort(order.begin(), order.end(),
                   [&](unsigned a, unsigned b) { return costs[a] > costs[b]; });
  std::vector<uint64_t> load(shard.count, 0);
  std::vector<unsigned> mine;
  for (unsigned unit : order) {
    unsigned least = unsigned(std::min_element(load.begin(), load.end()) - load.begin());
    load[least] += costs[unit];
    if (least == shard.index) mine.push_back(unit);
  }
  std::sort(mine.begin(), mine.end());
  std::printf("SHARD %u %u %zu %zu\n", shard.index, shard.count, mine.size(), costs.size());
  return mine;
}

inline uint64_t unit_seed(uint64_t seed, unsigned unit) {
  uint64_t value = seed * 0x9e3779b97f4a7c15ull + unit + 1;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

}  // namespace tb

#endif  // TB_SHARDS_H
