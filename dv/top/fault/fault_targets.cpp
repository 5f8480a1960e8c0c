// =============================================================================
// fault_targets.cpp : flip targets of the fault-injection build
// =============================================================================

#include "fault_targets.h"

#include <algorithm>
#include <chrono>
#include <cstring>
#include <map>

#include "Vprimrose_pka__Syms.h"
#include "shards.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace tb {

const char* const kGroupNames[] = {"array", "window", "datapath", "writeback"};

// Instances of the array's front end that hold results after the final
// select: the result stores and the write-back toward operand memory, as
// the simulator names them
bool writeback_name(const std::string& name) {
  static const char* const kParts[] = {".u_mont.u_write.", ".u_mont.u_store"};
  for (const char* part : kParts)
    if (name.find(part) != std::string::npos) return true;
  return false;
}

void print_writeback(const Targets& targets) {
  uint64_t bits = 0, all = 0;
  for (const Target& target : targets.array) all += uint64_t(target.bits) * target.entries;
  for (const Target& target : targets.writeback) {
    bits += uint64_t(target.bits) * target.entries;
    std::printf("write-back target %s, %u x %u bits\n", target.name.c_str(), target.entries,
                target.bits);
  }
  std::printf("write-back path: %zu registers, %llu of %llu array register bits\n",
              targets.writeback.size(), (unsigned long long)bits, (unsigned long long)all);
}

Targets find_targets(Harness& h) {
  Targets found;
  for (const auto& [scope_name, scope] : *h.context()->scopeNameMap()) {
    std::string scope_text = scope_name;
    bool in_array = scope_text.find(".u_mont") != std::string::npos;
    bool in_opmem = scope_text.find(".u_opmem") != std::string::npos;
    if ((!in_array && !in_opmem) || !scope->varsp()) continue;
    for (auto& [var_name, var] : *scope->varsp()) {
      if (!var.isPublicRW() || var.entBits() == 0) continue;
      Target target;
      target.name = scope_text + "." + var_name;
      target.data = static_cast<uint8_t*>(var.datap());
      target.bits = var.entBits();
      target.entries = 1;
      for (const auto& range : var.unpackedRanges()) target.entries *= range.elements();
      target.bytes = uint32_t(var.totalSize() / target.entries);
      std::string name = var_name;
      bool reg = name.size() > 2 && name.compare(name.size() - 2, 2, "_q") == 0;
      if (in_array && reg) {
        found.array.push_back(target);
        if (writeback_name(target.name)) found.writeback.push_back(target);
      } else if (in_opmem && target.entries >= 64) {
        found.memory.push_back(target);
      } else if (in_opmem && reg) {
        found.datapath.push_back(target);
      }
    }
  }
  return found;
}

namespace {

bool entry_nonzero(const Target& target, uint32_t entry) {
  const uint8_t* base = target.data + size_t(entry) * target.bytes;
  for (uint32_t bit = 0; bit < target.bits; bit += 8) {
    uint8_t mask = target.bits - bit >= 8 ? 0xff : uint8_t((1u << (target.bits - bit)) - 1);
    if (base[bit / 8] & mask) return true;
  }
  return false;
}

}  // namespace


std::string Holder::where() const {
  return target->entries > 1 ? format("%s[%u] bits %u..%u", target->name.c_str(), entry, offset + 63, offset)
                             : format("%s bits %u..%u", target->name.c_str(), offset + 63, offset);
}

std::vector<Holder> find_word(const std::vector<Target>& pool, uint64_t word) {
  std::vector<Holder> found;
  for (const Target& target : pool) {
    if (target.bits < 64) continue;
    for (uint32_t entry = 0; entry < target.entries; ++entry) {
      const uint8_t* base = target.data + size_t(entry) * target.bytes;
      for (uint32_t offset = 0; offset + 64 <= target.bits; ++offset) {
        uint64_t value = 0;
        for (unsigned i = 0; i < 64; ++i) {
          unsigned at = offset + i;
          value |= uint64_t((base[at / 8] >> (at % 8)) & 1u) << i;
        }
        if (value == word) found.push_back({&target, entry, offset});
      }
    }
  }
  return found;
}

void flip_holder(const Holder& holder, unsigned bit) {
  unsigned at = holder.offset + bit % 64;
  holder.target->data[size_t(holder.entry) * holder.target->bytes + at / 8] ^= uint8_t(1u << (at % 8));
}

// A random bit of a register, drawn by width, or of a nonzero storage word.
// Words of the idle window are zero after its job, so a nonzero word is a
// word of the computing job's window.
std::string flip_bit(Rng& rng, const Targets& targets, Group group) {
  const std::vector<Target>& pool = group == GROUP_ARRAY       ? targets.array
                                    : group == GROUP_WINDOW    ? targets.memory
                                    : group == GROUP_WRITEBACK ? targets.writeback
                                                               : targets.datapath;
  TB_CHECK(!pool.empty(), "no %s variables are public in the fault build", kGroupNames[group]);
  const Target* chosen = nullptr;
  uint32_t entry = 0;
  if (group == GROUP_WINDOW) {
    std::vector<std::pair<const Target*, uint32_t>> live;
    for (const Target& target : pool)
      for (uint32_t i = 0; i < target.entries; ++i)
        if (entry_nonzero(target, i)) live.push_back({&target, i});
    TB_CHECK(!live.empty(), "no nonzero operand-memory word at the flip");
    auto pick = live[rng.range(0, live.size() - 1)];
    chosen = pick.first;
    entry = pick.second;
  } else {
    uint64_t total = 0;
    for (const Target& target : pool) total += uint64_t(target.bits) * target.entries;
    uint64_t draw = rng.range(0, total - 1);
    for (const Target& target : pool) {
      uint64_t size = uint64_t(target.bits) * target.entries;
      if (draw < size) {
        chosen = &target;
        entry = uint32_t(draw / target.bits);
        break;
      }
      draw -= size;
    }
  }
  uint32_t bit = uint32_t(rng.range(0, chosen->bits - 1));
  chosen->data[size_t(entry) * chosen->bytes + bit / 8] ^= uint8_t(1u << (bit % 8));
  return chosen->entries > 1 ? format("%s[%u] bit %u", chosen->name.c_str(), entry, bit)
                             : format("%s bit %u", chosen->name.c_str(), bit);
}

// =============================================================================
// Campaigns
// =============================================================================

namespace {

constexpr uint64_t kJobBound = 3000000;

enum Outcome : int32_t { OUTCOME_DETECTED, OUTCOME_HARMLESS, OUTCOME_MISSED, OUTCOME_BROKEN };

struct Report {
  int32_t outcome = OUTCOME_BROKEN;
  uint8_t status = 0;
  uint8_t writeback = 0;  // the flipped register is on the write-back path
  uint64_t cycles = 0;    // simulated by the child
};

struct Plan {
  uint64_t offset = 0;
  Group group = GROUP_ARRAY;
  Rng draws;
};

// =============================================================================
// Fault-free checkpoints
// =============================================================================

constexpr uint64_t kCheckpoint = 1024;

// Hashes of the whole simulator state, and of the bench's random draws and
// traffic counts, at one cycle
struct State {
  uint64_t model = 0;
  uint64_t bench = 0;
  bool operator==(const State& other) const {
    return model == other.model && bench == other.bench;
  }
};

using Mirror = std::map<uint64_t, State>;

uint64_t hash_bytes(const void* data, size_t bytes, uint64_t hash) {
  const uint8_t* at = static_cast<const uint8_t*>(data);
  size_t whole = bytes & ~size_t(7);
  for (size_t i = 0; i < whole; i += 8) {
    uint64_t word;
    std::memcpy(&word, at + i, 8);
    hash = (hash ^ word) * 0x100000001b3ull;
    hash ^= hash >> 29;
  }
  for (size_t i = whole; i < bytes; ++i) hash = (hash ^ at[i]) * 0x100000001b3ull;
  return hash;
}

// The symbol table object holds every module instance of the model, so its
// bytes are the whole design state
State capture(Harness& h) {
  static const Vprimrose_pka__Syms* syms = nullptr;
  if (!syms) {
    auto scopes = h.context()->scopeNameMap();
    TB_CHECK(scopes && !scopes->empty(), "the fault build has no scopes");
    syms = static_cast<const Vprimrose_pka__Syms*>(scopes->begin()->second->symsp());
  }
  State state;
  state.model = hash_bytes(syms, sizeof(*syms), 0xcbf29ce484222325ull);
  uint64_t counts[3] = {h.mem.write_log().size(), h.mem.read_bursts(), h.ent.accepted().size()};
  state.bench = hash_bytes(&h.rng, sizeof(h.rng), hash_bytes(counts, sizeof counts, 1));
  return state;
}

// The first of the two fault-free runs of the job goes to a child, and the
// parent repeats it from the same state. A faulted run whose state equals
// this run's at a checkpoint has the fault-free future, so it ends there.
Mirror mirror_run(Bench& bench, const Campaign& campaign, uint32_t watchdog, const Bytes& expected) {
  Harness& h = bench.h;
  std::string bytes;
  bool ended = run_child_bytes(
      [&]() -> std::string {
        std::vector<uint64_t> words;
        try {
          Job& job = campaign.start(watchdog);
          while (!job.done) {
            bench.sw.advance(job, (h.cycle() / kCheckpoint + 1) * kCheckpoint);
            if (job.done) break;
            State state = capture(h);
            words.insert(words.end(), {h.cycle(), state.model, state.bench});
          }
          bench.sw.wait_jobs({&job}, kJobBound);
          bool same = job.status == pri::ST_OK &&
                      h.mem.peek(job.fields.result_addr, campaign.result_bytes) == expected;
          if (!same) words.clear();
        } catch (const std::exception&) {
          words.clear();
        }
        return std::string(reinterpret_cast<const char*>(words.data()),
                           words.size() * sizeof(uint64_t));
      },
      bytes);

  Mirror mirror;
  if (!ended) return mirror;
  std::vector<uint64_t> words(bytes.size() / sizeof(uint64_t));
  std::memcpy(words.data(), bytes.data(), words.size() * sizeof(uint64_t));
  for (size_t i = 0; i + 2 < words.size(); i += 3) mirror[words[i]] = {words[i + 1], words[i + 2]};
  return mirror;
}

// The child flips, finishes the job and hands back its score
Report fork_run(Bench& bench, const Campaign& campaign, const Targets& targets, Job& job,
                const Bytes& expected, const Mirror& mirror, unsigned run, Plan& plan) {
  Harness& h = bench.h;
  Report report;
  bool ended = run_child(
      [&]() -> Report {
        Report score;
        std::string where = "(no flip)";
        size_t earlier = h.deferred().size();
        uint64_t forked = h.cycle();
        try {
          where = flip_bit(plan.draws, targets, plan.group);
          score.writeback = writeback_name(where.substr(0, where.find_first_of(" ["))) ? 1 : 0;
          job.scored = true;
          uint64_t rejoined = 0;
          uint64_t last = mirror.empty() ? 0 : mirror.rbegin()->first;
          while (!job.done && h.cycle() < last && !rejoined) {
            bench.sw.advance(job, (h.cycle() / kCheckpoint + 1) * kCheckpoint);
            auto found = mirror.find(h.cycle());
            if (!job.done && found != mirror.end() && capture(h) == found->second)
              rejoined = h.cycle();
          }
          if (!rejoined) bench.sw.wait_jobs({&job}, kJobBound);
          Bytes seen = h.mem.peek(job.fields.result_addr, campaign.result_bytes);
          std::string outcome;
          score.status = job.status;
          if (rejoined) {
            score.outcome = OUTCOME_HARMLESS;
            score.status = pri::ST_OK;
            outcome = format("harmless, fault-free state again at +%llu",
                             (unsigned long long)(rejoined - job.doorbell_cycle));
          } else if (h.deferred().size() > earlier) {
            outcome = "BROKEN, " + h.deferred()[earlier];
          } else if (job.status != pri::ST_OK) {
            score.outcome = OUTCOME_DETECTED;
            outcome = format("detected (%s)", pri::status_name(job.status));
          } else if (seen == expected) {
            score.outcome = OUTCOME_HARMLESS;
            outcome = "harmless";
          } else {
            score.outcome = OUTCOME_MISSED;
            outcome = "MISSED, wrong result released";
            std::printf("MISS %s run %u: %s %s at +%llu: result %s, expected %s\n",
                        campaign.label.c_str(), run, kGroupNames[plan.group], where.c_str(),
                        (unsigned long long)plan.offset, hex(seen, 200).c_str(),
                        hex(expected, 200).c_str());
          }
          std::printf("flip %u: %s %s at +%llu: %s\n", run, kGroupNames[plan.group],
                      where.c_str(), (unsigned long long)plan.offset, outcome.c_str());
        } catch (const std::exception& error) {
          score.outcome = OUTCOME_BROKEN;
          std::printf("flip %u: %s %s at +%llu: BROKEN, %s\n", run, kGroupNames[plan.group],
                      where.c_str(), (unsigned long long)plan.offset, error.what());
        }
        score.cycles = h.cycle() - forked;
        return score;
      },
      report);
  if (!ended) {
    std::printf("flip %u: BROKEN, the child process ended without a score\n", run);
    report = Report();
  }
  return report;
}

}  // namespace

void run_campaign(Bench& bench, const Campaign& campaign) {
  Harness& h = bench.h;
  auto began = std::chrono::steady_clock::now();
  auto elapsed = [&] {
    return std::chrono::duration<double>(std::chrono::steady_clock::now() - began).count();
  };
  Software& sw = bench.sw;
  const char* label = campaign.label.c_str();

  // Fault-free reference: result, compute cycles and the first result write
  Job& reference = campaign.start(0);
  sw.wait_jobs({&reference}, kJobBound);
  TB_CHECK(reference.status == pri::ST_OK, "fault-free %s ended with %s", label,
           pri::status_name(reference.status));
  Bytes expected = h.mem.peek(reference.fields.result_addr, campaign.result_bytes);
  uint64_t first_write = 0;
  for (const auto& burst : h.mem.write_log()) {
    if (burst.addr >= reference.fields.result_addr && burst.accept_cycle > reference.doorbell_cycle) {
      first_write = burst.accept_cycle - reference.doorbell_cycle;
      break;
    }
  }
  TB_CHECK(first_write > reference.cycles, "no result write after the compute stage");
  uint64_t compute_start = first_write - reference.cycles;
  uint64_t job_cycles = reference.record_cycle - reference.doorbell_cycle;
  uint32_t watchdog = uint32_t(3 * job_cycles);
  std::printf("%s reference: %u compute cycles from about +%llu (%.0f s)\n", label,
              reference.cycles, (unsigned long long)compute_start, elapsed());

  Targets targets = find_targets(h);
  std::printf("targets: %zu array registers, %zu storage arrays, %zu data-path registers\n",
              targets.array.size(), targets.memory.size(), targets.datapath.size());
  print_writeback(targets);
  TB_CHECK(!targets.writeback.empty(), "no array register of this build is on the write-back path");

  // Cycle and group of every run from a seed of its own, in the middle 80%
  // of the compute stage
  std::vector<Plan> plans;
  std::vector<uint64_t> costs;
  for (unsigned run = 0; run < campaign.runs; ++run) {
    Plan plan;
    plan.draws = Rng(bench.seed * 0x9e3779b97f4a7c15ULL + run + 1);
    plan.offset = plan.draws.range(compute_start + reference.cycles / 20,
                                   compute_start + reference.cycles * 17 / 20);
    unsigned draw = unsigned(plan.draws.range(0, 19));
    plan.group = draw < 8    ? GROUP_ARRAY
                 : draw < 10 ? GROUP_WRITEBACK
                 : draw < 17 ? GROUP_WINDOW
                             : GROUP_DATAPATH;
    plans.push_back(plan);
    costs.push_back(job_cycles - plan.offset);
  }
  Shard shard = shard_of(h);
  std::vector<unsigned> mine = shard_units(shard, costs);
  std::stable_sort(mine.begin(), mine.end(),
                   [&](unsigned a, unsigned b) { return plans[a].offset < plans[b].offset; });

  // Two fault-free jobs from one state: the first in a child for its
  // checkpoints, the second here, forked at every flip
  Mirror mirror = mirror_run(bench, campaign, watchdog, expected);
  std::printf("%zu fault-free checkpoints (%.0f s)\n", mirror.size(), elapsed());
  Job& job = campaign.start(watchdog);
  unsigned detected = 0, harmless = 0, missed = 0, broken = 0;
  unsigned writeback_flips = 0, writeback_detected = 0;
  uint64_t child_cycles = 0;
  std::map<std::string, unsigned> codes;
  for (unsigned run : mine) {
    Plan& plan = plans[run];
    uint64_t at = job.doorbell_cycle + plan.offset;
    while (h.cycle() < at && !job.done) {
      bench.sw.advance(job, std::min(at, (h.cycle() / kCheckpoint + 1) * kCheckpoint));
      auto found = mirror.find(h.cycle());
      if (!job.done && found != mirror.end() && !(capture(h) == found->second)) {
        std::printf("the repeated fault-free job left the first at cycle %llu, so no run ends "
                    "early from here\n",
                    (unsigned long long)h.cycle());
        mirror.clear();
      }
    }
    TB_CHECK(!job.done, "run %u: the job ended before its flip at +%llu", run,
             (unsigned long long)plan.offset);
    Report report = fork_run(bench, campaign, targets, job, expected, mirror, run, plan);
    child_cycles += report.cycles;
    if (report.writeback) {
      ++writeback_flips;
      if (report.outcome == OUTCOME_DETECTED) ++writeback_detected;
    }
    switch (report.outcome) {
      case OUTCOME_DETECTED:
        ++detected;
        ++codes[pri::status_name(report.status)];
        break;
      case OUTCOME_HARMLESS:
        ++harmless;
        break;
      case OUTCOME_MISSED:
        ++missed;
        break;
      default:
        ++broken;
        continue;
    }
    std::printf("UNIT %u\n", run);
  }
  sw.wait_jobs({&job}, kJobBound);
  TB_CHECK(job.status == pri::ST_OK &&
               h.mem.peek(job.fields.result_addr, campaign.result_bytes) == expected,
           "the fault-free job under the flips ended with %s or another result",
           pri::status_name(job.status));

  // Totals of this shard, and the lines that combine the shards
  unsigned runs = unsigned(mine.size());
  unsigned caught = detected + harmless;
  std::string code_list;
  for (const auto& [name, count] : codes) code_list += format(" %s %u", name.c_str(), count);
  std::printf("%s faults: %u runs, %u detected, %u harmless, %u missed, %u broken; codes:%s\n",
              label, runs, detected, harmless, missed, broken, code_list.c_str());
  std::printf("%llu cycles simulated by the runs after their flips (%.0f s)\n",
              (unsigned long long)child_cycles, elapsed());
  std::printf("TALLY runs %u\nTALLY detected %u\nTALLY harmless %u\nTALLY missed %u\n", runs,
              detected, harmless, missed);
  std::printf("TALLY caught %u\n", caught);
  std::printf("%u flips fell on the write-back path, %u of them detected\n", writeback_flips,
              writeback_detected);
  std::printf("TALLY writeback_flips %u\nTALLY writeback_detected %u\n", writeback_flips,
              writeback_detected);
  for (const auto& [name, count] : codes) std::printf("TALLY %s %u\n", name.c_str(), count);
  if (campaign.floor_percent) std::printf("FLOOR caught %u runs\n", campaign.floor_percent);
  measure(campaign.measure + "_runs", runs);
  measure(campaign.measure + "_detected", detected);
  measure(campaign.measure + "_harmless", harmless);
  measure(campaign.measure + "_missed", missed);
  measure(campaign.measure + "_writeback_flips", writeback_flips);

  TB_CHECK(broken == 0, "%u of %u runs could not be scored", broken, runs);
  if (campaign.floor_percent && (shard.whole() || campaign.floor_percent == 100)) {
    TB_CHECK(100 * caught >= campaign.floor_percent * runs,
             "%u of %u faulted %s jobs were detected or harmless, below %u%%", caught, runs, label,
             campaign.floor_percent);
  }
}

}  // namespace tb
