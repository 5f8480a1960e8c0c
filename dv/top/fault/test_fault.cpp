// =============================================================================
// test_fault.cpp : single-bit faults in RSA-1024 CRT and DH-1024 jobs
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <set>

#include "bench.h"
#include "fault_targets.h"
#include "trace/opmem_requests.h"

namespace tb {
namespace {

void run_faults(Bench& bench, uint8_t opcode, unsigned flips) {
  Harness& h = bench.h;
  const unsigned bits = 1024;
  std::vector<uint64_t> beats;
  Bytes input;
  if (opcode == pri::OP_RSA_CRT) {
    RsaKey key = seeded_rsa_key(h.rng, bits);
    beats = rsa_crt_beats(key, bits);
    input = random_below(h.rng, key.n);
  } else {
    Bytes p = seeded_prime(h.rng, bits);
    beats = dh_beats(p, random_below(h.rng, p), bits);
    input = random_below(h.rng, p);
  }

  // An RSA_CRT miss is a failing signature released, so none may occur. The
  // release check of DH compares R1 with g R0 and cannot see a fault in g
  // itself, so DH misses are printed and counted only.
  Campaign campaign;
  campaign.label = opcode == pri::OP_RSA_CRT ? "RSA_CRT-1024" : "DH-1024";
  campaign.measure = opcode == pri::OP_RSA_CRT ? "fault_crt" : "fault_dh";
  campaign.runs = flips;
  campaign.result_bytes = result_bytes(bits);
  campaign.floor_percent = opcode == pri::OP_RSA_CRT ? 100 : 0;
  campaign.start = [&, opcode](uint32_t watchdog) -> Job& {
    Software& sw = bench.sw;
    bring_up(bench);
    sw.forget();
    sw.setup_ring(0, 2);
    TB_CHECK(h.key_load(0, beats), "fault run key refused");
    h.reg_write(reg::kSlotGrant, 0x01);
    h.reg_write(reg::kWatchdog, watchdog);
    return submit_op(bench, 0, opcode, uint16_t(bits), {input}, "fault_job",
                     JobOptions().key_slot(0));
  };
  run_campaign(bench, campaign);
}

}  // namespace

// Every flip target of this build, with its group and width
TOP_TEST(fault_targets, 200000) {
  bring_up(bench);
  Targets targets = find_targets(bench.h);
  const std::vector<Target>* groups[] = {&targets.array, &targets.memory, &targets.datapath};
  for (unsigned g = 0; g < 3; ++g)
    for (const Target& target : *groups[g])
      std::printf("%-9s %6u x %5u bits  %s\n", kGroupNames[g], target.entries, target.bits,
                  target.name.c_str());
}

// Fault injection in the CI share: two RSA-1024 CRT flips
TOP_TEST(fault_smoke, 40000000) { run_faults(bench, pri::OP_RSA_CRT, 2); }

// 300 RSA-1024 CRT signatures, each with one flipped bit
TOP_TEST(fault_crt_300, 2000000000) { run_faults(bench, pri::OP_RSA_CRT, 300); }

// 60 DH-1024 jobs, each with one flipped bit
TOP_TEST(fault_dh, 400000000) { run_faults(bench, pri::OP_DH, 60); }


// =============================================================================
// Flips on the write-back path of the last products
// =============================================================================

namespace {

// One word that the array wrote, counted from the doorbell
struct ArrayWrite {
  unsigned requester = 0;
  uint64_t offset = 0;
  uint32_t addr = 0;
  uint64_t data = 0;
};

// The words of the product that wrote `last`: the writes before it whose
// addresses join the same block of consecutive words
std::vector<ArrayWrite> product_of(const std::vector<ArrayWrite>& writes, size_t last) {
  std::vector<ArrayWrite> product = {writes[last]};
  uint32_t low = writes[last].addr, high = writes[last].addr;
  std::set<uint32_t> seen = {writes[last].addr};
  for (size_t i = last; i-- > 0;) {
    if (writes[i].requester != kRequesterMont) continue;
    uint32_t addr = writes[i].addr;
    if (seen.count(addr) || addr + 4 < low || addr > high + 4) break;
    seen.insert(addr);
    low = std::min(low, addr);
    high = std::max(high, addr);
    product.push_back(writes[i]);
  }
  std::reverse(product.begin(), product.end());
  return product;
}

struct ChildResult {
  int32_t placed = 0;
  uint8_t reached = 0;  // the flipped word was written to operand memory
  uint8_t status = 0;
  uint8_t result_bytes = 0;  // a result byte other than the canary or zero
  uint8_t same = 0;          // the fault-free result
  char where[240] = {};
};

}  // namespace

// RSA-1024 CRT. A fault-free run records every compute-side write at the
// operand memory's request port, which gives the job's last array product
// (the exit product of the verify) and the last array product ahead of the
// signature's final write. A second run forks in the cycle in which each row
// of those products is written and in the nine cycles before it, and the
// child flips one bit of that row's word in a register of the write-back
// path that holds it, each register once a row, then runs the job to its
// record. A flip whose word
// then reaches operand memory is on the path. Such a flip in the last
// product must end the job with a fault status and no result byte in its
// buffer, and no flip may release another signature.
TOP_TEST(fault_writeback, 40000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  const unsigned bits = 1024;
  const unsigned words = 16;
  const unsigned primes = 8;
  // Signature region of section 7.7 of the interface specification: 3 S + 5 P + 4
  const uint32_t result_region = 3 * words + 5 * primes + 4;
  const uint64_t bound = 3000000;
  constexpr unsigned kLead = 10;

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
    return submit_op(bench, 0, pri::OP_RSA_CRT, uint16_t(bits), {input}, "writeback_job",
                     JobOptions().key_slot(0));
  };

  // Fault-free run with the array's writes
  OpmemRequests requests(h);
  std::vector<ArrayWrite> writes;
  const Job* watched = nullptr;
  h.monitors.push_back([&](uint64_t cycle) {
    if (!watched || watched->done || !watched->doorbell_cycle) return;
    for (unsigned k = 0; k < kComputeRequesters; ++k) {
      for (unsigned b = 0; b < kBanks; ++b) {
        BankRequest request = requests.get(k, b);
        if (request.valid && request.write)
          writes.push_back({k, cycle - watched->doorbell_cycle, request.addr, request.data});
      }
    }
  });
  Job& reference = start(0);
  watched = &reference;
  sw.wait_jobs({&reference}, bound);
  watched = nullptr;
  TB_CHECK(reference.status == pri::ST_OK, "fault-free job ended with %s",
           pri::status_name(reference.status));
  uint32_t watchdog = uint32_t(3 * (reference.record_cycle - reference.doorbell_cycle));
  Bytes expected = h.mem.peek(reference.fields.result_addr, result_bytes(bits));

  // The two products
  // A flip in the last product must end with a fault. The signature's own
  // product may be consumed from its result store ahead of its write-back,
  // so there a flip must only never release a wrong signature.
  struct Aim {
    const char* label;
    std::vector<ArrayWrite> product;
    bool must_fail;
  };
  std::vector<Aim> aims;
  // The signature's last array product is the array's last write up to the
  // last write of the signature region, its own when the array writes it
  const char* const names[] = {"array", "ALU", "recoding"};
  size_t signature = writes.size();
  for (size_t i = writes.size(); i-- > 0;) {
    uint32_t offset = writes[i].addr & 1023;
    if (offset < result_region || offset >= result_region + words) continue;
    std::printf("the signature region (window words %u to %u) is last written by the %s at +%llu\n",
                result_region, result_region + words - 1, names[writes[i].requester],
                (unsigned long long)writes[i].offset);
    signature = i + 1;
    break;
  }
  TB_CHECK(signature <= writes.size() && signature > 0, "no write of the signature region");
  while (signature-- > 0 && writes[signature].requester != kRequesterMont) continue;
  TB_CHECK(signature < writes.size(), "the array wrote nothing before the signature");
  aims.push_back({"signature product", product_of(writes, signature), false});
  size_t last = writes.size();
  while (last-- > 0 && writes[last].requester != kRequesterMont) continue;
  aims.push_back({"last product", product_of(writes, last), true});
  for (const Aim& aim : aims)
    std::printf("%s: %zu words at %03x..%03x written from +%llu to +%llu\n", aim.label,
                aim.product.size(), aim.product.front().addr, aim.product.back().addr,
                (unsigned long long)aim.product.front().offset,
                (unsigned long long)aim.product.back().offset);

  // Fork points: every row of each product, from kLead cycles before it
  struct Point {
    uint64_t offset;
    unsigned aim;
    ArrayWrite word;
  };
  std::vector<Point> points;
  for (unsigned a = 0; a < aims.size(); ++a) {
    std::set<uint64_t> rows;
    for (const ArrayWrite& word : aims[a].product) {
      if (!rows.insert(word.offset).second) continue;
      for (unsigned lead = 0; lead < kLead && lead <= word.offset; ++lead)
        points.push_back({word.offset - lead, a, word});
    }
  }
  std::stable_sort(points.begin(), points.end(),
                   [](const Point& x, const Point& y) { return x.offset < y.offset; });

  Targets targets = find_targets(h);
  print_writeback(targets);
  TB_CHECK(!targets.writeback.empty(), "no array register of this build is on the write-back path");

  Job& job = start(watchdog);
  std::set<std::string> used;
  std::vector<unsigned> placed(aims.size(), 0);
  std::vector<std::string> failures;
  Rng draws(bench.seed * 0x9e3779b97f4a7c15ull + 77);
  for (const Point& point : points) {
    uint64_t at = job.doorbell_cycle + point.offset;
    sw.advance(job, at);
    TB_CHECK(!job.done, "the job ended before +%llu", (unsigned long long)point.offset);
    unsigned bit = unsigned(draws.range(0, 63));
    std::string key = format("%u %llu ", point.aim, (unsigned long long)point.word.offset);
    ChildResult result = child_result<ChildResult>([&]() {
      ChildResult out;
      std::vector<Holder> holders = find_word(targets.writeback, point.word.data);
      const Holder* chosen = nullptr;
      for (const Holder& holder : holders)
        if (!used.count(key + holder.target->name)) {
          chosen = &holder;
          break;
        }
      if (!chosen) {
        std::vector<Holder> elsewhere = find_word(targets.array, point.word.data);
        std::string names;
        for (size_t i = 0; i < elsewhere.size() && i < 4; ++i) names += " " + elsewhere[i].where();
        std::printf("word %03x %016llx, %llu cycles before its write: no free write-back holder%s%s\n",
                    point.word.addr, (unsigned long long)point.word.data,
                    (unsigned long long)(point.word.offset - point.offset),
                    elsewhere.empty() ? "" : ", held by", names.c_str());
        return out;
      }
      flip_holder(*chosen, bit);
      out.placed = 1;
      h.monitors.push_back([&](uint64_t) {
        for (unsigned b = 0; b < kBanks; ++b) {
          BankRequest request = requests.get(kRequesterMont, b);
          if (request.valid && request.write && request.addr == point.word.addr &&
              request.data != point.word.data)
            out.reached = 1;
        }
      });
      std::snprintf(out.where, sizeof out.where, "%s", chosen->target->name.c_str());
      std::printf("flip %s word %03x, %llu cycles before its write: %s bit %u\n",
                  aims[point.aim].label, point.word.addr,
                  (unsigned long long)(point.word.offset - point.offset), chosen->where().c_str(),
                  bit % 64);
      job.scored = true;
      sw.wait_jobs({&job}, bound);
      out.status = job.status;
      Bytes seen = h.mem.peek(job.fields.result_addr, job.result_buffer);
      for (size_t i = 0; i < seen.size(); ++i)
        if (seen[i] != job.canary[i] && seen[i] != 0) out.result_bytes = 1;
      out.same = h.mem.peek(job.fields.result_addr, result_bytes(bits)) == expected ? 1 : 0;
      return out;
    });
    if (result.placed < 0) {
      failures.push_back(format("at +%llu: %s", (unsigned long long)point.offset, result.where));
      continue;
    }
    if (!result.placed) continue;
    used.insert(key + result.where);
    if (result.reached) ++placed[point.aim];
    bool fault = result.status >= 0x40 && result.status <= 0x7f;
    bool clean = fault ? !result.result_bytes : result.status == pri::ST_OK && result.same;
    std::printf("  %s, ended with %s%s\n",
                result.reached ? "the flipped word was written" : "the word was written unflipped",
                pri::status_name(result.status),
                fault && result.result_bytes ? ", result bytes in the buffer"
                : !fault && !result.same     ? ", another result"
                                             : "");
    if ((aims[point.aim].must_fail && result.reached && !fault) || !clean)
      failures.push_back(format("%s in %s ended with %s%s", aims[point.aim].label, result.where,
                                pri::status_name(result.status),
                                result.result_bytes ? " and result bytes" : ""));
  }
  sw.wait_jobs({&job}, bound);
  TB_CHECK(job.status == pri::ST_OK, "the fault-free job under the forks ended with %s",
           pri::status_name(job.status));

  unsigned total = 0;
  for (unsigned a = 0; a < aims.size(); ++a) {
    std::printf("%s: %u flips that reached operand memory\n", aims[a].label, placed[a]);
    total += placed[a];
    if (!placed[a])
      failures.push_back(format("no flip in a write-back register reached operand memory in the %s",
                                aims[a].label));
  }
  measure("fault_writeback_flips", total);
  std::string list;
  for (const std::string& failure : failures) list += "; " + failure;
  TB_CHECK(failures.empty(), "%zu failures%s", failures.size(), list.c_str());
}

}  // namespace tb
