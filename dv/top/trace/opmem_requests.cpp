// =============================================================================
// opmem_requests.cpp : operand-memory requests seen at u_opmem
// =============================================================================

#include "opmem_requests.h"

#include <algorithm>

#include "verilated.h"
#include "verilated_syms.h"

namespace tb {

// =============================================================================
// Request port
// =============================================================================

OpmemRequests::OpmemRequests(Harness& h) {
  const VerilatedVar* found = nullptr;
  for (const auto& [scope_name, scope] : *h.context()->scopeNameMap()) {
    std::string text = scope_name;
    if (text.size() < 8 || text.compare(text.size() - 8, 8, ".u_opmem") != 0) continue;
    if (!scope->varsp()) continue;
    auto var = scope->varsp()->find("req_i");
    if (var == scope->varsp()->end()) continue;
    TB_CHECK(!found, "two operand-memory request ports are public (%s)", text.c_str());
    found = &var->second;
    name_ = text + ".req_i";
  }
  TB_CHECK(found, "u_opmem.req_i is not public in this build, so the request trace cannot be read");
  var_ = found;
  data_ = static_cast<uint8_t*>(found->datap());

  // Either an unpacked array of requesters or one packed vector
  unsigned total = found->entBits();
  if (found->udims() == 1) {
    TB_CHECK(unsigned(found->unpackedRanges()[0].elements()) == kRequesters,
             "%s has %d requesters, the package %u", name_.c_str(),
             found->unpackedRanges()[0].elements(), kRequesters);
    unpacked_ = true;
    element_bits_ = total;
  } else {
    TB_CHECK(found->udims() == 0 && total % kRequesters == 0, "%s has an unexpected shape",
             name_.c_str());
    element_bits_ = total / kRequesters;
    const auto& ranges = found->packedRanges();
    if (ranges.size() >= 2) descending_ = ranges[0].left() >= ranges[0].right();
  }
  TB_CHECK(element_bits_ % kBanks == 0, "%s: %u bits per requester", name_.c_str(), element_bits_);
  request_bits_ = element_bits_ / kBanks;
  addr_bits_ = kOpmemAddrBits;
  TB_CHECK(request_bits_ == 66 + addr_bits_ || request_bits_ == 67 + addr_bits_,
           "%s: %u bits per request", name_.c_str(), request_bits_);
  parity_ = request_bits_ == 67 + addr_bits_;
}

const uint32_t* OpmemRequests::element(unsigned requester) const {
  const auto* var = static_cast<const VerilatedVar*>(var_);
  if (unpacked_) {
    int index = var->unpackedRanges()[0].low() + int(requester);
    return static_cast<const uint32_t*>(var->datapAdjustIndex(data_, 1, index));
  }
  return reinterpret_cast<const uint32_t*>(data_);
}

uint64_t OpmemRequests::field(const uint32_t* words, unsigned offset, unsigned bits) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < bits; ++i) {
    unsigned at = offset + i;
    value |= uint64_t((words[at / 32] >> (at % 32)) & 1u) << i;
  }
  return value;
}

// opmem_req_t holds valid, write and addr from the top bit down, then the
// write data, and below it the write parity bit where the package has one.
// The banks of one requester are packed [NumBanks-1:0].
BankRequest OpmemRequests::get(unsigned requester, unsigned bank) const {
  const uint32_t* words = element(requester);
  unsigned base = bank * request_bits_;
  if (!unpacked_) {
    unsigned slot = descending_ ? requester : kRequesters - 1 - requester;
    base += slot * element_bits_;
  }
  BankRequest request;
  unsigned data = parity_ ? 1 : 0;
  unsigned above = data + 64;
  request.parity = parity_ && field(words, base, 1) != 0;
  request.data = field(words, base + data, 64);
  request.addr = uint32_t(field(words, base + above, addr_bits_));
  request.write = field(words, base + above + addr_bits_, 1) != 0;
  request.valid = field(words, base + above + addr_bits_ + 1, 1) != 0;
  return request;
}

// =============================================================================
// Trace
// =============================================================================

namespace {

const char* const kRequesterNames[kComputeRequesters] = {"array", "ALU", "recode"};

}  // namespace

uint64_t Trace::hash() const {
  uint64_t value = 0xcbf29ce484222325ull ^ cycles.size();
  for (TraceCycle cycle : cycles) value = (value ^ cycle) * 0x100000001b3ull;
  return value;
}

std::string Trace::summary() const {
  unsigned requests[kComputeRequesters] = {};
  unsigned writes[kComputeRequesters] = {};
  for (TraceCycle cycle : cycles) {
    for (unsigned k = 0; k < kComputeRequesters; ++k) {
      for (unsigned b = 0; b < kBanks; ++b) {
        unsigned bit = 2 * (kBanks * k + b);
        if (cycle >> bit & 1) ++requests[k];
        if (cycle >> (bit + 1) & 1) ++writes[k];
      }
    }
  }
  std::string text = format("%zu cycles", cycles.size());
  for (unsigned k = 0; k < kComputeRequesters; ++k)
    text += format(", %s %u requests (%u writes)", kRequesterNames[k], requests[k], writes[k]);
  return text;
}

std::string describe_cycle(TraceCycle cycle) {
  std::string text;
  for (unsigned k = 0; k < kComputeRequesters; ++k) {
    text += format("%s%s ", k ? " | " : "", kRequesterNames[k]);
    for (unsigned b = 0; b < kBanks; ++b) {
      unsigned bit = 2 * (kBanks * k + b);
      text += !(cycle >> bit & 1) ? '.' : (cycle >> (bit + 1) & 1) ? 'W' : 'R';
    }
  }
  return text;
}

TraceRecorder::TraceRecorder(Harness& h) : h_(h), state_(std::make_shared<State>(h)) {
  std::shared_ptr<State> state = state_;
  h.monitors.push_back([state](uint64_t) {
    if (!state->recording) return;
    TraceCycle cycle = 0;
    for (unsigned k = 0; k < kComputeRequesters; ++k) {
      for (unsigned b = 0; b < kBanks; ++b) {
        BankRequest request = state->requests.get(k, b);
        if (!request.valid) continue;
        if ((request.addr & (kBanks - 1)) != b && state->misplaced.empty())
          state->misplaced = format("%s requester %u lane %u address %03x", state->requests.name().c_str(),
                                    k, b, request.addr);
        unsigned bit = 2 * (kBanks * k + b);
        cycle |= 1u << bit;
        if (request.write) cycle |= 1u << (bit + 1);
      }
    }
    state->cycles.push_back(cycle);
  });
}

void TraceRecorder::start() {
  state_->cycles.clear();
  state_->start = h_.cycle();
  state_->recording = true;
}

Trace TraceRecorder::stop(const std::string& name) {
  state_->recording = false;
  TB_CHECK(state_->misplaced.empty(), "%s: a request outside its bank, so the request fields are "
           "not where the testbench reads them", state_->misplaced.c_str());
  Trace trace;
  trace.name = name;
  const auto& all = state_->cycles;
  auto first = std::find_if(all.begin(), all.end(), [](TraceCycle c) { return c != 0; });
  auto last = std::find_if(all.rbegin(), all.rend(), [](TraceCycle c) { return c != 0; });
  if (first != all.end()) {
    trace.first = state_->start + uint64_t(first - all.begin());
    trace.cycles.assign(first, last.base());
  }
  return trace;
}

std::string compare_traces(const Trace& a, const Trace& b, size_t length) {
  size_t span = length ? length : std::min(a.cycles.size(), b.cycles.size());
  std::string text;
  if (!length && a.cycles.size() != b.cycles.size())
    text = format("%s has %zu cycles, %s %zu; ", a.name.c_str(), a.cycles.size(), b.name.c_str(),
                  b.cycles.size());
  if (span > a.cycles.size() || span > b.cycles.size())
    return text + format("fewer than the %zu cycles compared", span);
  size_t differing = 0;
  std::string shown;
  for (size_t i = 0; i < span; ++i) {
    if (a.cycles[i] == b.cycles[i]) continue;
    if (++differing <= 4)
      shown += format("\n    cycle %zu: %s: %s\n    %*s  %s: %s", i, a.name.c_str(),
                      describe_cycle(a.cycles[i]).c_str(), int(format("cycle %zu", i).size()), "",
                      b.name.c_str(), describe_cycle(b.cycles[i]).c_str());
  }
  if (differing) text += format("%zu of %zu cycles differ%s", differing, span, shown.c_str());
  return text;
}

}  // namespace tb
