// =============================================================================
// test_fault_halt.cpp : parity halt during Garner and the window after it
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <set>

#include "bench.h"
#include "fault_targets.h"
#include "trace/opmem_requests.h"
#include "verilated.h"
#include "verilated_syms.h"

namespace tb {
namespace {

constexpr uint64_t kBound = 3000000;
constexpr unsigned kWindowWords = 1024;
constexpr unsigned kMemoryWords = 2 * kWindowWords;

// =============================================================================
// Operand memory seen through the fault build
// =============================================================================

// One storage array per bank, entry addr / 4. The bank of each array and the
// bit offset of the data word in its entries are learnt from words that the
// compute side writes, so the testbench assumes no name or field order.
class OperandMemory {
 public:
  explicit OperandMemory(const Targets& targets) : pool_(targets.memory) {}

  bool known() const {
    return offset_ >= 0 && std::all_of(banks_, banks_ + kBanks, [](const Target* t) { return t; });
  }

  // Looks for a word just written at addr and returns false when it is not
  // found exactly once in the entry of that address
  bool learn(uint32_t addr, uint64_t data) {
    std::vector<Holder> holders = find_word(pool_, data);
    const Holder* match = nullptr;
    for (const Holder& holder : holders) {
      if (holder.entry != addr / kBanks) continue;
      if (match) return false;
      match = &holder;
    }
    if (!match) return false;
    const Target*& bank = banks_[addr % kBanks];
    TB_CHECK(!bank || bank == match->target, "words of bank %u found in %s and %s", addr % kBanks,
             bank->name.c_str(), match->target->name.c_str());
    TB_CHECK(offset_ < 0 || offset_ == int(match->offset),
             "operand-memory words found at bit offsets %d and %u", offset_, match->offset);
    TB_CHECK(match->target->entries * kBanks == kMemoryWords, "%s holds %u entries",
             match->target->name.c_str(), match->target->entries);
    bank = match->target;
    offset_ = int(match->offset);
    ++confirmed_;
    return true;
  }

  uint64_t word(uint32_t addr) const {
    const uint8_t* base = entry(addr);
    uint64_t value = 0;
    for (unsigned i = 0; i < 64; ++i) {
      unsigned at = unsigned(offset_) + i;
      value |= uint64_t((base[at / 8] >> (at % 8)) & 1u) << i;
    }
    return value;
  }

  // The bits of the entry outside the data word
  uint64_t side_bits(uint32_t addr) const {
    const Target& target = *banks_[addr % kBanks];
    const uint8_t* base = entry(addr);
    uint64_t value = 0;
    unsigned shift = 0;
    for (unsigned at = 0; at < target.bits; ++at) {
      if (int(at) >= offset_ && int(at) < offset_ + 64) continue;
      value |= uint64_t((base[at / 8] >> (at % 8)) & 1u) << shift++;
    }
    return value;
  }

  void flip(uint32_t addr, unsigned bit) const {
    unsigned at = unsigned(offset_) + bit % 64;
    const Target& target = *banks_[addr % kBanks];
    target.data[size_t(addr / kBanks) * target.bytes + at / 8] ^= uint8_t(1u << (at % 8));
  }

  unsigned confirmed() const { return confirmed_; }
  std::string describe() const {
    std::string text = format("data word at bit %d of each entry;", offset_);
    for (unsigned b = 0; b < kBanks; ++b) text += format(" bank %u %s", b, banks_[b]->name.c_str());
    return text;
  }

 private:
  const uint8_t* entry(uint32_t addr) const {
    const Target& target = *banks_[addr % kBanks];
    return target.data + size_t(addr / kBanks) * target.bytes;
  }

  const std::vector<Target>& pool_;
  const Target* banks_[kBanks] = {};
  int offset_ = -1;
  unsigned confirmed_ = 0;
};

// One bit of a public variable of the operand memory's scope
class OpmemSignal {
 public:
  OpmemSignal(Harness& h, const char* name) : name_(name) {
    for (const auto& [scope_name, scope] : *h.context()->scopeNameMap()) {
      std::string text = scope_name;
      if (text.size() < 8 || text.compare(text.size() - 8, 8, ".u_opmem") != 0 || !scope->varsp())
        continue;
      auto found = scope->varsp()->find(name);
      if (found == scope->varsp()->end()) continue;
      TB_CHECK(!data_, "two operand memories have a public %s", name);
      data_ = static_cast<const uint8_t*>(found->second.datap());
      bits_ = unsigned(found->second.entBits());
    }
    TB_CHECK(data_, "u_opmem.%s is not public in this build", name);
  }

  bool bit(unsigned index = 0) const {
    TB_CHECK(index < bits_, "u_opmem.%s has %u bits", name_, bits_);
    return (data_[index / 8] >> (index % 8)) & 1u;
  }

 private:
  const char* name_;
  const uint8_t* data_ = nullptr;
  unsigned bits_ = 0;
};

// One compute-side request, counted from the doorbell
struct Access {
  uint64_t offset = 0;
  unsigned requester = 0;
  uint32_t addr = 0;
  bool write = false;
  uint64_t data = 0;
};

struct ChildResult {
  int32_t placed = 0;  // -1 when the child failed
  uint8_t status = 0;
  uint8_t buffer_written = 0;
  uint32_t window_words = 0;     // nonzero words of the job's window at the flip
  uint32_t nonzero_words = 0;    // nonzero words of operand memory after the job
  uint32_t first_nonzero = 0;    // its address
  uint64_t first_value = 0;
  uint32_t side_nonzero = 0;     // entries with a nonzero bit outside the word
  int64_t parity_fault = -1;     // cycle of the parity fault, from the flip
  int64_t zeroize_start = -1;    // cycle the window's zeroize was first requested
  int64_t last_compute_write = -1;
  uint32_t alu_writes = 0;       // ALU writes from the parity fault on
  uint32_t late_writes = 0;      // compute-side writes from the zeroize request on
  uint32_t late_addr = 0;
  char where[200] = {};
};

}  // namespace

// RSA-1024 CRT. A fault-free run records every compute-side request of
// operand memory. Garner's span runs from the last read of qinv to the last
// write of the signature region (Interface Specification, section 7.7), and
// the test takes the ALU's writes inside it. A second run forks a few cycles
// before each compute-side read that falls shortly ahead of one of those
// writes, and the child flips a bit of the word about to be read in the
// storage of operand memory. The read then finds bad parity while the ALU
// has Garner's words queued, so the job must end with ST_OPMEM_PARITY,
// without writing its result buffer, with no compute-side write once the
// window's zeroize is requested, and with every word of operand memory zero
// after the zeroize.
TOP_TEST(fault_halt_garner, 40000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  const unsigned bits = 1024;
  const unsigned words = 16;
  const unsigned primes = 8;
  const uint32_t qinv_region = words + 4 * primes;
  const uint32_t result_region = 3 * words + 5 * primes + 4;
  constexpr unsigned kLead = 4;
  constexpr unsigned kAhead = 24;
  constexpr unsigned kForks = 24;

  RsaKey key = seeded_rsa_key(h.rng, bits);
  std::vector<uint64_t> beats = rsa_crt_beats(key, bits);
  Bytes input = random_below(h.rng, key.n);
  auto start = [&](uint32_t watchdog) -> Job& {
    bring_up(bench);
    sw.forget();
    sw.setup_ring(0, 2);
    TB_CHECK(h.key_load(0, beats), "key refused");
    h.reg_write(reg::kSlotGrant, 0x01);
    h.reg_write(reg::kWatchdog, watchdog);
    return submit_op(bench, 0, pri::OP_RSA_CRT, uint16_t(bits), {input}, "garner_job",
                     JobOptions().key_slot(0));
  };

  // Fault-free run with the compute side's requests, learning where operand
  // memory keeps each word
  Targets targets = find_targets(h);
  OperandMemory memory(targets);
  OpmemRequests requests(h);
  std::vector<Access> accesses;
  std::vector<Access> pending;
  const Job* watched = nullptr;
  h.monitors.push_back([&](uint64_t cycle) {
    if (!watched || watched->done || !watched->doorbell_cycle) return;
    uint64_t offset = cycle - watched->doorbell_cycle;
    while (!pending.empty() && pending.front().offset + 8 <= offset) {
      if (memory.confirmed() < 64) memory.learn(pending.front().addr, pending.front().data);
      pending.erase(pending.begin());
    }
    for (unsigned k = 0; k < kComputeRequesters; ++k) {
      for (unsigned b = 0; b < kBanks; ++b) {
        BankRequest request = requests.get(k, b);
        if (!request.valid) continue;
        Access access{offset, k, request.addr, request.write, request.data};
        accesses.push_back(access);
        if (request.write && memory.confirmed() < 64 && request.data >> 32 && pending.size() < 64)
          pending.push_back(access);
      }
    }
  });
  Job& reference = start(0);
  watched = &reference;
  sw.wait_jobs({&reference}, kBound);
  watched = nullptr;
  TB_CHECK(reference.status == pri::ST_OK, "fault-free job ended with %s",
           pri::status_name(reference.status));
  TB_CHECK(memory.known(), "operand-memory storage not found from %u written words",
           memory.confirmed());
  std::printf("operand memory: %s (%u words confirmed)\n", memory.describe().c_str(),
              memory.confirmed());
  uint32_t watchdog = uint32_t(3 * (reference.record_cycle - reference.doorbell_cycle));

  // Window and Garner's span
  TB_CHECK(!accesses.empty(), "no compute-side request");
  uint32_t window = accesses.front().addr / kWindowWords;
  uint64_t span_first = 0, span_last = 0;
  for (const Access& access : accesses) {
    TB_CHECK(access.addr / kWindowWords == window, "compute-side requests in both windows");
    uint32_t offset = access.addr % kWindowWords;
    if (!access.write && offset >= qinv_region && offset < qinv_region + primes)
      span_first = access.offset;
    if (access.write && offset >= result_region && offset < result_region + words)
      span_last = access.offset;
  }
  TB_CHECK(span_first && span_last > span_first, "no Garner span (last qinv read +%llu, last "
           "signature write +%llu)", (unsigned long long)span_first, (unsigned long long)span_last);
  std::vector<uint64_t> alu_writes;
  for (const Access& access : accesses)
    if (access.write && access.requester == kRequesterMalu && access.offset >= span_first &&
        access.offset <= span_last)
      alu_writes.push_back(access.offset);
  std::printf("window %u; Garner from +%llu to +%llu: %zu ALU word writes, the job's record at "
              "+%llu\n",
              window, (unsigned long long)span_first, (unsigned long long)span_last,
              alu_writes.size(),
              (unsigned long long)(reference.record_cycle - reference.doorbell_cycle));
  TB_CHECK(!alu_writes.empty(), "the ALU writes nothing during Garner");

  // Fork points: reads within kAhead cycles before an ALU write, of a word
  // that no request writes from kLead + 8 cycles before the fork to the read
  struct Point {
    uint64_t fork;
    Access read;
  };
  std::vector<Point> candidates;
  std::set<uint64_t> read_cycles;
  for (size_t i = 0; i < accesses.size(); ++i) {
    const Access& read = accesses[i];
    if (read.write || read.offset < span_first || read.offset > span_last) continue;
    auto next = std::lower_bound(alu_writes.begin(), alu_writes.end(), read.offset + 1);
    if (next == alu_writes.end() || *next > read.offset + kAhead) continue;
    if (read_cycles.count(read.offset)) continue;
    uint64_t fork = read.offset - kLead;
    bool rewritten = false;
    for (const Access& other : accesses)
      if (other.write && other.addr == read.addr && other.offset + kLead + 8 >= fork &&
          other.offset <= read.offset)
        rewritten = true;
    if (rewritten) continue;
    read_cycles.insert(read.offset);
    candidates.push_back({fork, read});
  }
  TB_CHECK(!candidates.empty(), "no read ahead of an ALU write in Garner");
  std::vector<Point> points;
  for (unsigned i = 0; i < kForks && i < candidates.size(); ++i)
    points.push_back(candidates[i * candidates.size() / std::min<size_t>(kForks, candidates.size())]);
  std::printf("%zu reads ahead of an ALU write, %zu taken\n", candidates.size(), points.size());

  // Faulted runs
  OpmemSignal zeroize_valid(h, "zeroize_valid_i");
  OpmemSignal zeroize_window(h, "zeroize_window_i");
  OpmemSignal zeroize_done(h, "zeroize_done_o");
  OpmemSignal fault(h, "fault_o");
  Job& job = start(watchdog);
  Rng draws(bench.seed * 0x9e3779b97f4a7c15ull + 91);
  std::vector<std::string> failures;
  unsigned halted = 0;
  unsigned with_alu_due = 0;
  for (const Point& point : points) {
    uint64_t at = job.doorbell_cycle + point.fork;
    sw.advance(job, at);
    TB_CHECK(!job.done, "the job ended before +%llu", (unsigned long long)point.fork);
    unsigned bit = unsigned(draws.range(0, 63));
    ChildResult result = child_result<ChildResult>([&]() {
      ChildResult out;
      uint64_t flipped = h.cycle();
      for (uint32_t addr = window * kWindowWords; addr < (window + 1) * kWindowWords; ++addr)
        if (memory.word(addr)) ++out.window_words;
      memory.flip(point.read.addr, bit);
      out.placed = 1;

      // Parity fault (bit 2 of opmem_fault_t), zeroize request and late writes
      h.monitors.push_back([&](uint64_t cycle) {
        int64_t since = int64_t(cycle - flipped);
        if (out.parity_fault < 0 && fault.bit(2)) out.parity_fault = since;
        if (out.zeroize_start < 0 && zeroize_valid.bit() && zeroize_window.bit() == (window & 1))
          out.zeroize_start = since;
        for (unsigned k = 0; k < kComputeRequesters; ++k) {
          for (unsigned b = 0; b < kBanks; ++b) {
            BankRequest request = requests.get(k, b);
            if (!request.valid || !request.write) continue;
            out.last_compute_write = since;
            if (k == kRequesterMalu && out.parity_fault >= 0) ++out.alu_writes;
            if (out.zeroize_start >= 0 && !out.late_writes++) out.late_addr = request.addr;
          }
        }
      });
      job.scored = true;
      sw.wait_jobs({&job}, kBound);
      out.status = job.status;

      // Zeroize to its end, then the whole of operand memory
      h.wait([&] { return out.zeroize_start >= 0; }, 20000, "zeroize request of the job's window");
      h.wait([&] { return zeroize_done.bit(); }, 20000, "end of the window's zeroize");
      h.step(8);
      out.buffer_written =
          h.mem.written(job.fields.result_addr, job.fields.result_addr + job.result_buffer) ? 1 : 0;
      for (uint32_t addr = 0; addr < kMemoryWords; ++addr) {
        uint64_t value = memory.word(addr);
        if (value && !out.nonzero_words++) {
          out.first_nonzero = addr;
          out.first_value = value;
        }
        if (memory.side_bits(addr)) ++out.side_nonzero;
      }
      return out;
    });
    if (result.placed < 0) {
      failures.push_back(format("fork at +%llu: %s", (unsigned long long)point.fork, result.where));
      continue;
    }
    ++halted;

    // ALU words that the fault-free run wrote in the 16 cycles from the
    // parity fault, which the halt must drop or let finish before the zeroize
    unsigned due = 0;
    if (result.parity_fault >= 0) {
      uint64_t from = point.fork + uint64_t(result.parity_fault);
      for (uint64_t write : alu_writes)
        if (write >= from && write < from + 16) ++due;
    }
    if (due) ++with_alu_due;
    std::printf("flip word %03x bit %u, read at +%llu: %s, parity fault %+lld, zeroize %+lld, last "
                "compute-side write %+lld (cycles from the flip); ALU words due within 16 cycles "
                "of the fault %u, written after it %u; %u nonzero words in the window at the "
                "flip, %u after the job\n",
                point.read.addr, bit, (unsigned long long)point.read.offset,
                pri::status_name(result.status), (long long)result.parity_fault,
                (long long)result.zeroize_start, (long long)result.last_compute_write, due,
                result.alu_writes, result.window_words, result.nonzero_words);
    std::string where = format("flip of word %03x read at +%llu", point.read.addr,
                               (unsigned long long)point.read.offset);
    if (result.status != pri::ST_OPMEM_PARITY)
      failures.push_back(format("%s ended with %s", where.c_str(), pri::status_name(result.status)));
    if (result.buffer_written) failures.push_back(where + " wrote its result buffer");
    if (!result.window_words)
      failures.push_back(where + ": the window was all zero at the flip, so the check is blind");
    if (result.late_writes)
      failures.push_back(format("%s: %u compute-side writes after the zeroize request, the first "
                                "to %03x",
                                where.c_str(), result.late_writes, result.late_addr));
    if (result.nonzero_words)
      failures.push_back(format("%s: %u operand-memory words nonzero after the job, the first "
                                "%03x = %016llx",
                                where.c_str(), result.nonzero_words, result.first_nonzero,
                                (unsigned long long)result.first_value));
    if (result.side_nonzero)
      failures.push_back(format("%s: %u operand-memory entries with a parity or tag bit set after "
                                "the job",
                                where.c_str(), result.side_nonzero));
  }
  sw.wait_jobs({&job}, kBound);
  TB_CHECK(job.status == pri::ST_OK, "the fault-free job under the forks ended with %s",
           pri::status_name(job.status));

  measure("fault_halt_garner_runs", halted);
  measure("fault_halt_garner_alu_due", with_alu_due);
  if (!with_alu_due)
    failures.push_back("no parity fault came while the fault-free run still had ALU words to write");
  std::string list;
  for (const std::string& failure : failures) list += "; " + failure;
  TB_CHECK(failures.empty(), "%zu failures%s", failures.size(), list.c_str());
}

}  // namespace tb
