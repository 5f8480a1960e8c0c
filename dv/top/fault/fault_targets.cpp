// =============================================================================
// fault_targets.cpp : flip targets of the fault-injection build
// =============================================================================

#include "fault_targets.h"

#include "verilated.h"
#include "verilated_syms.h"

namespace tb {

const char* const kGroupNames[] = {"array", "window", "datapath"};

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


// A random bit of a register, drawn by width, or of a nonzero storage word.
// Words of the idle window are zero after its job, so a nonzero word is a
// word of the computing job's window.
std::string flip_bit(Rng& rng, const Targets& targets, Group group) {
  const std::vector<Target>& pool = group == GROUP_ARRAY    ? targets.array
                                    : group == GROUP_WINDOW ? targets.memory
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

}  // namespace tb
