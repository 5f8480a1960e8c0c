// =============================================================================
// test_ecc_edge.cpp : curve edge scalars, key-copy clears, aborts, widths
// =============================================================================

#include <openssl/bn.h>

#include <algorithm>
#include <map>
#include <memory>
#include <set>

#include "curve_openssl.h"
#include "ecc_bench.h"
#include "verilated.h"

namespace tb {
namespace {

constexpr uint64_t kCurveJobBound = 3000000;
constexpr unsigned kPoolWords = 32;
constexpr unsigned kTrapBits = 40;

// =============================================================================
// Scalars and random words
// =============================================================================

Octets scalar_from(const BIGNUM* value) {
  Octets out(size_t(BN_num_bytes(value)));
  if (!out.empty()) BN_bn2bin(value, out.data());
  return out;
}

// n + offset, halved first when halve is set (offset may be negative)
Octets order_relative(uint8_t curve, long offset, bool halve) {
  const Octets& n = pri::curve_params(curve).n;
  BIGNUM* value = BN_bin2bn(n.data(), int(n.size()), nullptr);
  if (offset >= 0) BN_add_word(value, static_cast<BN_ULONG>(offset));
  if (offset < 0) BN_sub_word(value, static_cast<BN_ULONG>(-offset));
  if (halve) BN_rshift1(value, value);
  Octets out = scalar_from(value);
  BN_free(value);
  return out;
}

struct EdgeScalar {
  const char* label;
  Octets value;
};

std::vector<EdgeScalar> edge_scalars(uint8_t curve) {
  return {{"1", {1}},
          {"2", {2}},
          {"3", {3}},
          {"n_minus_1", order_relative(curve, -1, false)},
          {"n_minus_2", order_relative(curve, -2, false)},
          {"half_below", order_relative(curve, -1, true)},
          {"half_above", order_relative(curve, 1, true)}};
}

// A word r with r + c = 0 (even) or -1 (odd) modulo 2^40 and random bits
// above. The even words give m divisible by 2^40 under the plain rule and the
// odd ones m + 1 divisible by 2^40, which is where the ladder meets infinity.
uint64_t trap_word(uint8_t curve, bool odd, Rng& rng) {
  Octets c = pri::blinding_constant(curve);
  uint64_t c_low = 0;
  for (size_t i = c.size() >= 8 ? c.size() - 8 : 0; i < c.size(); ++i) c_low = c_low << 8 | c[i];
  uint64_t mask = (1ull << kTrapBits) - 1;
  uint64_t low = (odd ? ~0ull : 0ull) - c_low;
  return (rng.next() & ~mask) | (low & mask);
}

std::string selected_prefix(Harness& h) {
  std::string picked = h.context()->commandArgsPlusMatch("only=");
  return picked.empty() ? std::string() : picked.substr(picked.find('=') + 1);
}

// Next pool word a job will take, read from the port once the pool is full
void resync_words(Harness& h, WordScript& script) {
  h.wait([&] { return !h.ent_ready(); }, 20000, "entropy pool full");
  h.step(2);
  TB_CHECK(!h.ent_ready() && h.ent.accepted().size() >= kPoolWords, "entropy pool not full");
  script.next = h.ent.accepted().size() - kPoolWords;
}

// Prints each record as it arrives, mismatched ones included
void report_records(Harness& h, const std::vector<Job*>& jobs) {
  auto pending = std::make_shared<std::vector<Job*>>(jobs);
  h.monitors.push_back([pending](uint64_t) {
    for (Job*& job : *pending) {
      if (!job || !job->done) continue;
      std::printf("record %-28s %-18s cycles %u\n", job->name.c_str(), pri::status_name(job->status),
                  job->cycles);
      job = nullptr;
    }
  });
}

void require_status(const Job& job, uint8_t code) {
  TB_CHECK(job.done && job.status == code, "job %s ended with %s, expected %s", job.name.c_str(),
           pri::status_name(job.status), pri::status_name(code));
}

void require_prediction(const Job& job, uint8_t code) {
  TB_CHECK(job.expected.status == code, "case %s: the model predicts %s (%s), not %s",
           job.name.c_str(), pri::status_name(job.expected.status), job.expected.note.c_str(),
           pri::status_name(code));
}

Octets digest_for(Rng& rng, uint8_t curve) {
  return rng.bytes(std::min(pri::curve_size(curve).field_bytes, pri::kDigestMaxBytes));
}

// =============================================================================
// Edge scalars of ECDH and ECDSA_SIGN
// =============================================================================

struct EdgeCase {
  std::string name;
  Job* job = nullptr;
  int plain_bit = -1;
};

void run_edge_scalars(Bench& bench, uint8_t curve) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  std::string prefix = selected_prefix(h);
  std::string curve_label = pri::curve_name(curve);
  const unsigned nonce_words = pri::curve_size(curve).words + 1;

  // Keys, inputs and words, drawn whatever the prefix selects
  std::vector<EdgeScalar> scalars = edge_scalars(curve);
  CurveKey peer = make_curve_key(h.rng, curve);
  Octets peer_pair = point_pair(curve, peer.pub);
  CurveKey signer = make_curve_key(h.rng, curve);
  Octets digest = digest_for(h.rng, curve);
  std::vector<uint64_t> trap_words;
  for (size_t i = 0; i < 2 * (scalars.size() + 3); ++i) trap_words.push_back(trap_word(curve, i & 1, h.rng));
  std::printf("peer Q %s\n", hex(peer_pair, 400).c_str());
  std::printf("digest %s, signing key %s\n", hex(digest, 200).c_str(), hex(signer.scalar, 200).c_str());

  // The pool fills as soon as the block is ready, so every chosen word is
  // placed in the script before reset. Jobs run one ring in order, so job i
  // takes the words after those of jobs 0 to i - 1.
  WordScript script(h, bench.seed);
  script.restart();
  struct Plan {
    EdgeCase entry;
    bool sign;
    unsigned slot;
    Octets nonce;
  };
  std::vector<Plan> plans;
  const uint64_t first_ordinal = script.next;
  uint64_t ordinal = first_ordinal;
  size_t next_word = 0;
  auto plan = [&](const std::string& name, const Octets& a, bool sign, unsigned slot) {
    uint64_t word = trap_words.at(next_word++);
    if (name.compare(0, prefix.size(), prefix) != 0) return;
    EdgeCase entry;
    entry.name = name;
    Octets folded = pri::ladder_scalar(curve, a, word, pri::BLIND_FOLDED);
    int folded_bit = pri::ladder_infinity_bit(curve, folded);
    TB_CHECK(folded_bit < 0, "case %s: the folded ladder scalar meets infinity after bit %d",
             name.c_str(), folded_bit);
    entry.plain_bit = pri::ladder_infinity_bit(curve, pri::ladder_scalar(curve, a, word, pri::BLIND_PLAIN));
    std::printf("case %-26s scalar %s, random word %llu = %016llx\n", name.c_str(), hex(a, 200).c_str(),
                (unsigned long long)(ordinal + (sign ? nonce_words : 0)), (unsigned long long)word);
    if (sign) {
      std::vector<uint64_t> v = pri::scalar_words(a, nonce_words);
      for (unsigned w = 0; w < nonce_words; ++w) script.overrides[ordinal++] = v[w];
    }
    script.overrides[ordinal++] = word;
    plans.push_back({entry, sign, slot, sign ? a : Octets()});
  };
  for (size_t i = 0; i < scalars.size(); ++i)
    for (bool odd : {false, true})
      plan(format("ecdh_d_%s_%s", scalars[i].label, odd ? "odd" : "even"), scalars[i].value, false,
           unsigned(i));
  const unsigned signer_slot = unsigned(scalars.size());
  for (size_t i : {0, 3, 5})
    for (bool odd : {false, true})
      plan(format("sign_k_%s_%s", scalars[i].label, odd ? "odd" : "even"), scalars[i].value, true,
           signer_slot);
  TB_CHECK(!plans.empty(), "no case starts with %s", prefix.c_str());

  bring_up(bench);
  enable_error_irqs(h);
  sw.setup_ring(0, 5);
  for (size_t i = 0; i < scalars.size(); ++i) {
    CurveKey key{curve, scalars[i].value, pri::openssl_public_key(curve, scalars[i].value)};
    load_curve_key(bench, unsigned(i), key, 0x01);
  }
  load_curve_key(bench, signer_slot, signer, 0x01);

  std::vector<EdgeCase> cases;
  for (Plan& entry : plans) {
    const std::string& name = entry.entry.name;
    if (!entry.sign) {
      entry.entry.job = &submit_curve(bench, script, 0, ecdh_fields(bench, curve, entry.slot, peer_pair), name);
      require_prediction(*entry.entry.job, pri::ST_OK);
      cases.push_back(entry.entry);
      continue;
    }
    TB_CHECK(pri::ecdsa_nonce(curve, script.peek(nonce_words)) == entry.nonce,
             "case %s: the nonce words do not give k", name.c_str());
    entry.entry.job = &submit_curve(bench, script, 0, sign_fields(bench, curve, entry.slot, digest), name);
    require_prediction(*entry.entry.job, pri::ST_OK);

    // The model's signature must be OpenSSL's for the same nonce
    pri::Signature reference;
    TB_CHECK(pri::openssl_ecdsa_sign_nonce(curve, signer.scalar, digest, entry.nonce, &reference),
             "case %s: OpenSSL refuses the nonce", name.c_str());
    Octets pair = pri::pair_octets(curve, reference.r, reference.s);
    TB_CHECK(entry.entry.job->expected.result == pair, "case %s: the model signs %s, OpenSSL %s",
             name.c_str(), hex(entry.entry.job->expected.result, 200).c_str(), hex(pair, 200).c_str());
    cases.push_back(entry.entry);
  }
  std::vector<Job*> submitted;
  for (const EdgeCase& entry : cases) submitted.push_back(entry.job);
  report_records(h, submitted);
  sw.wait_all(kCurveJobBound);
  for (uint64_t word = first_ordinal; word < ordinal; ++word)
    TB_CHECK(word < h.ent.accepted().size() && h.ent.accepted()[word].data == script.word(word),
             "random word %llu entered the pool with another value than the script's",
             (unsigned long long)word);

  // Outcome of every case
  unsigned traps = 0;
  unsigned failed = 0;
  std::map<std::string, std::set<uint32_t>> cycles;
  for (const EdgeCase& entry : cases) {
    const Job& job = *entry.job;
    if (entry.plain_bit >= 0) ++traps;
    if (job.status != pri::ST_OK) ++failed;
    if (job.status == pri::ST_OK) cycles[entry.name.substr(0, 4)].insert(job.cycles);
    std::printf("%s %-26s %-18s cycles %7u  plain rule %s\n", curve_label.c_str(), entry.name.c_str(),
                pri::status_name(job.status), job.cycles,
                entry.plain_bit >= 0 ? format("meets infinity after bit %d", entry.plain_bit).c_str()
                                     : "clear");
  }
  for (const auto& [opcode, counts] : cycles) {
    measure(format("edge_%s_%s_compute_cycles", curve_label.c_str(), opcode.c_str()), *counts.rbegin());
    measure(format("edge_%s_%s_distinct_counts", curve_label.c_str(), opcode.c_str()), counts.size());
  }
  std::printf("curve results checked by OpenSSL: %u\n", curve_checked());
  TB_CHECK(failed == 0, "%u of %zu edge-scalar jobs did not complete with ST_OK", failed, cases.size());
  TB_CHECK(prefix.size() || traps > 0, "no case meets infinity under the plain rule, so none aims at it");

  // Sections 9.4 and 14 allow one compute cycle count per opcode and curve
  std::string spread;
  for (const auto& [opcode, counts] : cycles) {
    if (counts.size() < 2) continue;
    spread += " " + opcode + ":";
    for (uint32_t count : counts) spread += format(" %u", count);
  }
  TB_CHECK(spread.empty(), "more than one compute cycle count,%s", spread.c_str());
}

TOP_TEST(ecc_edge_scalars_p256, 10000000) { run_edge_scalars(bench, pri::CURVE_P256); }
TOP_TEST(ecc_edge_scalars_p384, 25000000) { run_edge_scalars(bench, pri::CURVE_P384); }
TOP_TEST(ecc_edge_scalars_p521, 50000000) { run_edge_scalars(bench, pri::CURVE_P521); }

// =============================================================================
// Port timing
// =============================================================================

// Cycles from issuing a register write to its later address or data handshake
uint64_t write_lead(Harness& h) {
  size_t handle = h.axil.write(reg::kWatchdog, 0);
  uint64_t issued = h.cycle();
  h.wait([&] { return h.axil.op(handle).done; }, 2000, "timing probe write");
  h.mirror_write(reg::kWatchdog, 0);
  return std::max(h.axil.op(handle).aw_cycle, h.axil.op(handle).w_cycle) - issued;
}

// Writes a register so that it lands at the given cycle, or at once when that
// has passed, and returns the cycle it landed
uint64_t write_at(Harness& h, uint64_t cycle, uint64_t lead, uint32_t addr, uint32_t data) {
  if (cycle > h.cycle() + lead) h.step(cycle - lead - h.cycle());
  size_t handle = h.axil.write(addr, data);
  h.wait([&] { return h.axil.op(handle).done; }, 2000, format("register write of %03x", addr));
  TB_CHECK(h.axil.op(handle).resp == kRespOkay, "register write of %03x refused", addr);
  h.mirror_write(addr, data);
  return std::max(h.axil.op(handle).aw_cycle, h.axil.op(handle).w_cycle);
}

// Cycle of every read burst's address handshake, in order
struct ReadStarts {
  explicit ReadStarts(Harness& h) {
    h.monitors.push_back([this, &h](uint64_t cycle) {
      while (cycles.size() < h.mem.read_bursts()) cycles.push_back(cycle);
    });
  }
  std::vector<uint64_t> cycles;
};

// Address handshakes of the write bursts into a buffer, in order
std::vector<const HostMemory::WriteBurst*> bursts_into(Harness& h, uint64_t low, uint64_t high) {
  std::vector<const HostMemory::WriteBurst*> found;
  for (const auto& burst : h.mem.write_log())
    if (burst.addr >= low && burst.addr < high) found.push_back(&burst);
  return found;
}

// =============================================================================
// SLOT_CLEAR swept across the key copy
// =============================================================================

// A reload whose final beat lands before validation leaves the slot loaded,
// so the job runs on the new key (the same key in this test)
enum ClearOutcome { CLEAR_RELOADED, CLEAR_BEFORE_LOAD, CLEAR_IN_COPY, CLEAR_AFTER_COPY };

const char* outcome_name(ClearOutcome outcome) {
  switch (outcome) {
    case CLEAR_RELOADED: return "reloaded before validation";
    case CLEAR_BEFORE_LOAD: return "before the load stage";
    case CLEAR_IN_COPY: return "during the key copy";
    default: return "after the key copy";
  }
}

struct ClearPoint {
  long offset;  // landing cycle of the clear less the in0 read
  ClearOutcome outcome;
  uint8_t status;
};

// Every clear, or the header beat of a reload of the same key, lands at a
// chosen cycle from the in0 read. A job that fails validation takes no random
// words and one that passed validation takes all of its words, so the refill
// of the pool tells the two ST_SLOT_EMPTY cases apart. A job that got past
// the copy is aborted once it computes, except the one that the long run lets
// complete on its window copy.
void run_clear_sweep(Bench& bench, uint8_t opcode, bool complete_late_clear, bool by_reload = false) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  const uint8_t curve = pri::CURVE_P256;
  const unsigned slot = 3;
  const unsigned words = pri::curve_random_words(opcode, curve);
  const char* label = opcode == pri::OP_ECDH ? "ecdh" : "sign";
  const char* action = by_reload ? "reload" : "clear";
  WordScript script(h, bench.seed);
  script.restart();
  bring_up(bench);
  enable_error_irqs(h);
  h.mem.config.latency_min = h.mem.config.latency_max = 20;
  sw.setup_ring(0, 4);
  ReadStarts reads(h);
  const uint64_t lead = write_lead(h);

  CurveKey key = make_curve_key(h.rng, curve);
  CurveKey peer = make_curve_key(h.rng, curve);
  Octets digest = digest_for(h.rng, curve);
  auto fields = [&] {
    return opcode == pri::OP_ECDH ? ecdh_fields(bench, curve, slot, point_pair(curve, peer.pub))
                                  : sign_fields(bench, curve, slot, digest);
  };
  auto reload = [&] {
    if (!(h.model.slot_status() & (1u << slot))) load_curve_key(bench, slot, key, 0x01);
  };

  // Header beat of a reload accepted in a chosen cycle, or as soon after it
  // as the port takes it; the landing is the cycle of the header handshake
  std::vector<uint64_t> beats = pri::curve_key_beats(curve, key.scalar);
  uint64_t header_cycle = 0;
  uint64_t header_beat = 0;
  h.monitors.push_back([&](uint64_t cycle) {
    if (!header_cycle && header_beat && h.key.accepted_beats() >= header_beat) header_cycle = cycle;
  });
  auto reload_at = [&](uint64_t cycle) {
    if (cycle > h.cycle() + 1) h.step(cycle - 1 - h.cycle());
    header_cycle = 0;
    header_beat = h.key.accepted_beats() + 1;
    h.key.load(slot, beats);
    h.wait([&] { return header_cycle != 0; }, 2000, "header beat of the reload");
    header_beat = 0;
    return header_cycle;
  };
  auto land = [&](uint64_t cycle) {
    return by_reload ? reload_at(cycle) : write_at(h, cycle, lead, reg::kSlotClear, 1u << slot);
  };

  long in0_delay = -1;  // in0 read less the doorbell
  auto run_point = [&](long offset, bool let_complete) {
    reload();
    resync_words(h, script);
    size_t words_before = h.ent.accepted().size();
    size_t burst = h.mem.read_bursts() + 1;
    Job& job = submit_curve(bench, script, 0, fields(), format("%s_%s_at_%ld", label, action, offset));
    job.also = {pri::ST_SLOT_EMPTY, pri::ST_ABORTED};

    uint64_t landed;
    if (in0_delay < 0) {
      h.wait([&] { return reads.cycles.size() > burst; }, 20000, "in0 read");
      in0_delay = long(reads.cycles[burst] - job.doorbell_cycle);
      landed = land(reads.cycles[burst] + uint64_t(offset));
    } else {
      landed = land(uint64_t(long(job.doorbell_cycle) + in0_delay + offset));
    }
    h.wait(
        [&] {
          if ((h.cycle() & 15) == 0) sw.poll_all();
          return job.done || h.cycle() > landed + 4000;
        },
        8000, "outcome of the clear");
    if (!job.done && let_complete) sw.wait_jobs({&job}, kCurveJobBound);
    if (!job.done) {
      sw.abort(0);
      sw.wait_jobs({&job}, kCurveJobBound);
      sw.enable(0);
    }
    if (by_reload) {
      h.wait([&] { return h.key.idle(); }, 20000, "reload");
      h.step(8);
      h.model.key_load(slot, beats);
    }

    // Words taken tell validation from load. A job that fails validation
    // reads no input, so its offset is taken from the in0 read delay.
    resync_words(h, script);
    size_t taken = h.ent.accepted().size() - words_before;
    bool read = reads.cycles.size() > burst;
    uint64_t in0 = read ? reads.cycles[burst] : uint64_t(long(job.doorbell_cycle) + in0_delay);
    ClearPoint point{long(landed) - long(in0), CLEAR_AFTER_COPY, job.status};
    if (job.status == pri::ST_SLOT_EMPTY && taken == 0) {
      TB_CHECK(!read, "job %s failed validation but read its input", job.name.c_str());
      point.outcome = CLEAR_BEFORE_LOAD;
    } else if (job.status == pri::ST_SLOT_EMPTY && taken == words) {
      point.outcome = CLEAR_IN_COPY;
    } else {
      TB_CHECK((job.status == pri::ST_ABORTED || job.status == pri::ST_OK) && taken == words,
               "job %s ended with %s after taking %zu random words", job.name.c_str(),
               pri::status_name(job.status), taken);
    }
    uint32_t slots = h.reg_read(reg::kSlotStatus);
    TB_CHECK(slots == h.model.slot_status(), "SLOT_STATUS %04x after job %s, expected %04x", slots,
             job.name.c_str(), h.model.slot_status());
    std::printf("%s %+4ld cycles from the in0 read: %-16s %s\n", action, point.offset,
                pri::status_name(job.status), outcome_name(point.outcome));
    return point;
  };

  // The first point fixes the in0 read delay, then the sweep walks in
  // single cycles from before the load stage until two clears miss the copy
  std::vector<ClearPoint> points;
  points.push_back(run_point(1500, false));
  // A reload that ends before validation lets the job run, so jobs that run
  // count as late only once a reload has ended a job
  unsigned late = 0;
  bool ended = !by_reload;
  for (long offset = -20; offset <= 800 && late < 2; offset += offset < 80 ? 1 : 8) {
    points.push_back(run_point(offset, false));
    if (points.back().outcome != CLEAR_AFTER_COPY) ended = true;
    if (points.back().outcome == CLEAR_AFTER_COPY && ended) ++late;
  }

  std::sort(points.begin(), points.end(),
            [](const ClearPoint& a, const ClearPoint& b) { return a.offset < b.offset; });
  // A job that ran although its reload landed ahead of every job that the
  // reload ended was validated on the reloaded slot
  if (by_reload) {
    for (ClearPoint& point : points) {
      if (point.outcome != CLEAR_AFTER_COPY) break;
      point.outcome = CLEAR_RELOADED;
    }
  }
  std::map<ClearOutcome, unsigned> counts;
  long copy_first = 0;
  long copy_last = 0;
  for (size_t i = 0; i < points.size(); ++i) {
    if (points[i].outcome == CLEAR_IN_COPY) {
      if (!counts[CLEAR_IN_COPY]) copy_first = points[i].offset;
      copy_last = points[i].offset;
    }
    ++counts[points[i].outcome];
    if (i)
      TB_CHECK(points[i].outcome >= points[i - 1].outcome,
               "a clear at %+ld cycles ended %s, one at %+ld cycles %s", points[i].offset,
               outcome_name(points[i].outcome), points[i - 1].offset, outcome_name(points[i - 1].outcome));
  }
  if (by_reload) measure(format("%s_%s_points_reloaded", action, label), counts[CLEAR_RELOADED]);
  measure(format("%s_%s_points_before_load", action, label), counts[CLEAR_BEFORE_LOAD]);
  measure(format("%s_%s_points_in_copy", action, label), counts[CLEAR_IN_COPY]);
  measure(format("%s_%s_points_after_copy", action, label), counts[CLEAR_AFTER_COPY]);
  TB_CHECK(counts[CLEAR_IN_COPY] >= 1, "no %s landed during the key copy", action);
  TB_CHECK(counts[CLEAR_AFTER_COPY] >= 1, "every %s ended the job", action);
  std::printf("%ss from %+ld to %+ld cycles of the in0 read ended the copy\n", action, copy_first,
              copy_last);

  // A clear after the copy leaves the job its window copy
  if (complete_late_clear) {
    long after = copy_last + 4;
    ClearPoint point = run_point(after, true);
    TB_CHECK(point.status == pri::ST_OK, "a %s %+ld cycles from the in0 read ended the job with %s",
             action, after, pri::status_name(point.status));
  }

  // After clears a later job sees the slot empty, and after a reload runs.
  // The reloads left the slot loaded, and the next job runs on it.
  Job* empty = nullptr;
  if (!by_reload) {
    resync_words(h, script);
    empty = &submit_curve(bench, script, 0, fields(), format("%s_after_clear", label));
    require_prediction(*empty, pri::ST_SLOT_EMPTY);
    sw.wait_all(kCurveJobBound);
    reload();
  }
  TB_CHECK(h.reg_read(reg::kSlotStatus) & (1u << slot), "slot %u not loaded after the %ss", slot,
           action);
  resync_words(h, script);
  Job& next = submit_curve(bench, script, 0, fields(), format("%s_after_reload", label));
  require_prediction(next, pri::ST_OK);
  sw.wait_all(kCurveJobBound);
  if (empty) require_status(*empty, pri::ST_SLOT_EMPTY);
  require_status(next, pri::ST_OK);
  std::printf("curve results checked by OpenSSL: %u\n", curve_checked());
}

TOP_TEST(ecc_edge_clear_ecdh, 2000000) { run_clear_sweep(bench, pri::OP_ECDH, false); }
TOP_TEST(ecc_edge_clear_sign, 3000000) { run_clear_sweep(bench, pri::OP_ECDSA_SIGN, true); }
TOP_TEST(ecc_edge_reload_sign, 3000000) {
  run_clear_sweep(bench, pri::OP_ECDSA_SIGN, true, true);
}

// =============================================================================
// Aborts swept over an ECDSA_SIGN, and a watchdog expiry in its store
// =============================================================================

struct AbortPoint {
  std::string name;
  long offset;  // from the doorbell
  bool in_store;
};

TOP_TEST(ecc_edge_abort, 15000000) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  const uint8_t curve = pri::CURVE_P256;
  WordScript script(h, bench.seed);
  script.restart();
  bring_up(bench);
  enable_error_irqs(h);
  h.mem.config.latency_min = h.mem.config.latency_max = 50;
  sw.setup_ring(0, 4);
  sw.setup_ring(1, 4);
  ReadStarts reads(h);
  const uint64_t lead = write_lead(h);

  CurveKey key = make_curve_key(h.rng, curve);
  load_curve_key(bench, 0, key, 0x03);
  Octets digest = digest_for(h.rng, curve);
  CurveKey peer = make_curve_key(h.rng, curve);
  const Octets& field_prime = pri::curve_params(curve).p;

  // Cheap jobs after each abort, one on the aborted ring and one on ring 1
  unsigned next_count = 0;
  auto next_jobs = [&] {
    Bytes a = random_below(h.rng, field_prime);
    Bytes b = random_below(h.rng, field_prime);
    Job& same = submit_op(bench, 0, pri::OP_MOD_INV, 256, {field_prime, a},
                          format("next_inv_%u", next_count));
    Job& other = submit_op(bench, 1, pri::OP_MOD_MUL, 256, {field_prime, a, b},
                           format("next_mul_%u", next_count));
    ++next_count;
    sw.wait_jobs({&same, &other}, kCurveJobBound);
    require_status(same, pri::ST_OK);
    require_status(other, pri::ST_OK);
  };

  // Reference signature: stage timing from the doorbell
  resync_words(h, script);
  size_t burst = h.mem.read_bursts() + 1;
  Job& reference = submit_curve(bench, script, 0, sign_fields(bench, curve, 0, digest), "reference");
  sw.wait_jobs({&reference}, kCurveJobBound);
  require_status(reference, pri::ST_OK);
  const uint64_t doorbell = reference.doorbell_cycle;
  const long compute = long(reference.cycles);
  auto writes = bursts_into(h, reference.fields.result_addr,
                            reference.fields.result_addr + reference.fields.result_len);
  TB_CHECK(!writes.empty(), "the reference signature wrote no result burst");
  const long in0 = long(reads.cycles.at(burst) - doorbell);
  const long first_write = long(writes.front()->accept_cycle - doorbell);
  const long last_write = long(writes.back()->accept_cycle - doorbell);
  // The store stage reads the result region before its first write, so the
  // compute start taken here is a few cycles late
  const long start = first_write - compute;
  std::printf("reference: in0 read %+ld, compute %+ld for %ld cycles, result bursts %zu from %+ld "
              "to %+ld\n", in0, start, compute, writes.size(), first_write, last_write);
  TB_CHECK(start > in0, "the compute stage starts before the in0 read");

  // The ports show neither inversion. The points assume that the nonce
  // inversion runs on the inversion service in the first 18,000 cycles of
  // the compute stage, beside the ladder, and that the Z inversion and the
  // release checks take about the last 20,000 cycles.
  std::vector<AbortPoint> points = {
      {"load_in0_read", in0 + 2, false},
      {"load_third", in0 + (start - in0) / 3, false},
      {"load_two_thirds", in0 + 2 * (start - in0) / 3, false},
      {"nonce_inversion_300", start + 300, false},
      {"nonce_inversion_5000", start + 5000, false},
      {"nonce_inversion_10000", start + 10000, false},
      {"nonce_inversion_16000", start + 16000, false},
      {"compute_40000", start + 40000, false},
      {"compute_80000", start + 80000, false},
      {"compute_three_quarters", start + 3 * compute / 4, false},
      {"late_minus_20000", start + compute - 20000, false},
      {"late_minus_14000", start + compute - 14000, false},
      {"z_inversion_minus_9000", start + compute - 9000, false},
      {"late_minus_4000", start + compute - 4000, false},
      {"late_minus_600", start + compute - 600, false},
      {"store_first_burst", first_write + 1, true},
      {"store_last_burst", last_write + 1, true},
  };

  unsigned aborted = 0;
  for (const AbortPoint& point : points) {
    resync_words(h, script);
    Job& job = submit_curve(bench, script, 0, sign_fields(bench, curve, 0, digest), point.name);
    job.may_abort = !point.in_store;
    uint64_t landed = write_at(h, uint64_t(long(job.doorbell_cycle) + point.offset), lead,
                               reg::ring(0, reg::kCtrl), reg::kCtrlEnable | reg::kCtrlAbort);
    sw.wait_jobs({&job}, kCurveJobBound);
    long at = long(landed - job.doorbell_cycle);
    std::printf("abort %-24s %+8ld from the doorbell (%+8ld from compute): %-12s cycles %u\n",
                point.name.c_str(), at, at - start, pri::status_name(job.status), job.cycles);
    require_status(job, point.in_store ? pri::ST_OK : pri::ST_ABORTED);
    if (!point.in_store) ++aborted;
    if (!point.in_store && at < start)
      TB_CHECK(job.cycles == 0, "job %s aborted in its load stage reports %u compute cycles",
               job.name.c_str(), job.cycles);
    uint32_t status = h.reg_read(reg::ring(0, reg::kRingStatus));
    TB_CHECK(status & 2, "ring 0 not stopped after the abort of %s (STATUS %x)", job.name.c_str(),
             status);
    sw.enable(0);
    next_jobs();
  }
  measure("abort_points_aborted", aborted);
  measure("abort_points_in_store", points.size() - aborted);

  // Watchdog expiry while the last result burst waits for its response.
  // The job takes WATCHDOG when it enters the load stage, just before its
  // in0 read, so the limit counts from there.
  const HostMemory::WriteBurst* held = writes.back();
  uint64_t held_low = held->addr - reference.fields.result_addr;
  uint64_t held_high = held_low + 16ull * held->beats;
  const long expiry = last_write + 3000;
  h.reg_write(reg::kWatchdog, uint32_t(expiry - in0));
  resync_words(h, script);
  pri::Descriptor fields = sign_fields(bench, curve, 0, digest);
  h.mem.hold_b(fields.result_addr + held_low, fields.result_addr + held_high);
  Job& expired = submit_curve(bench, script, 0, fields, "watchdog_last_burst");
  expired.also = {pri::ST_WATCHDOG};
  h.wait([&] { return h.cycle() >= expired.doorbell_cycle + uint64_t(expiry) + 5000; },
         uint64_t(expiry) + 10000, "watchdog expiry");
  TB_CHECK(h.mem.b_held_waiting(), "no response of the last result burst was held");
  h.mem.release_b(h.cycle() + 10);
  sw.wait_jobs({&expired}, kCurveJobBound);
  h.reg_write(reg::kWatchdog, 0);
  require_status(expired, pri::ST_WATCHDOG);
  Octets seen = h.mem.peek(fields.result_addr, pri::curve_result_bytes(pri::OP_ECDSA_SIGN, curve));
  TB_CHECK(std::all_of(seen.begin(), seen.end(), [](uint8_t byte) { return byte == 0; }),
           "the result bytes of the expired signature were not all rewritten with zeros: %s",
           hex(seen, 200).c_str());
  auto expired_writes = bursts_into(h, fields.result_addr, fields.result_addr + fields.result_len);
  std::printf("watchdog expiry: %zu result bursts with the zero rewrite, %zu in the reference\n",
              expired_writes.size(), writes.size());
  TB_CHECK(expired_writes.size() > writes.size(), "the expired signature was not rewritten");
  next_jobs();

  // A full signature on ring 0 and ECDH on ring 1
  resync_words(h, script);
  Job& sign = submit_curve(bench, script, 0, sign_fields(bench, curve, 0, digest), "final_sign");
  Job& ecdh = submit_curve(bench, script, 1, ecdh_fields(bench, curve, 0, point_pair(curve, peer.pub)),
                           "final_ecdh_ring1");
  require_prediction(sign, pri::ST_OK);
  require_prediction(ecdh, pri::ST_OK);
  sw.wait_all(kCurveJobBound);
  require_status(sign, pri::ST_OK);
  require_status(ecdh, pri::ST_OK);
  std::printf("curve results checked by OpenSSL: %u\n", curve_checked());
}

// =============================================================================
// ECDSA_VERIFY at the largest width of each curve
// =============================================================================

unsigned largest_width(uint8_t curve) {
  return curve == pri::CURVE_P256 ? 6 : curve == pri::CURVE_P384 ? 5 : 4;
}

// Verifications at WIDTH equal to the curve's largest width, and at WIDTH 6
// where that is clamped, which must give the same compute cycles
void run_widths(Bench& bench, const std::vector<uint8_t>& curves, bool thorough) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  WordScript script(h, bench.seed);
  script.restart();
  bring_up(bench);
  enable_error_irqs(h);
  h.mem.config.latency_min = h.mem.config.latency_max = 100;
  sw.setup_ring(0, 3);

  for (uint8_t curve : curves) {
    std::string name = pri::curve_name(curve);
    unsigned width = largest_width(curve);
    CurveKey signer = make_curve_key(h.rng, curve);
    Octets digest = digest_for(h.rng, curve);
    pri::Signature sig = seeded_signature(h.rng, curve, signer.scalar, digest);
    Octets q = point_pair(curve, signer.pub);
    Octets pair = pri::pair_octets(curve, sig.r, sig.s);

    h.reg_write(reg::kWidth, width);
    Job& good = submit_curve(bench, script, 0, verify_fields(bench, curve, q, digest, pair),
                             format("%s_verify_width_%u", name.c_str(), width));
    require_prediction(good, pri::ST_OK);
    sw.wait_all(kCurveJobBound);
    require_status(good, pri::ST_OK);
    measure(format("edge_%s_verify_width%u_compute_cycles", name.c_str(), width), good.cycles);
    if (!thorough) continue;

    Octets bad = pair;
    bad[bad.size() - 1 - h.rng.range(0, 7)] ^= 1;
    Job& wrong = submit_curve(bench, script, 0, verify_fields(bench, curve, q, digest, bad),
                              format("%s_verify_width_%u_wrong", name.c_str(), width));
    require_prediction(wrong, pri::ST_SIG_INVALID);
    sw.wait_all(kCurveJobBound);
    require_status(wrong, pri::ST_SIG_INVALID);
    if (width == 6) continue;

    h.reg_write(reg::kWidth, 6);
    Job& clamped = submit_curve(bench, script, 0, verify_fields(bench, curve, q, digest, pair),
                                format("%s_verify_width_6_clamped", name.c_str()));
    require_prediction(clamped, pri::ST_OK);
    sw.wait_all(kCurveJobBound);
    require_status(clamped, pri::ST_OK);
    TB_CHECK(clamped.cycles == good.cycles,
             "%s verification took %u compute cycles at WIDTH 6 and %u at WIDTH %u, its largest",
             name.c_str(), clamped.cycles, good.cycles, width);
  }
  h.reg_write(reg::kWidth, 6);
  std::printf("curve results checked by OpenSSL: %u\n", curve_checked());
}

TOP_TEST(ecc_edge_width_p256, 1000000) { run_widths(bench, {pri::CURVE_P256}, false); }
TOP_TEST(ecc_edge_widths, 12000000) {
  run_widths(bench, {pri::CURVE_P256, pri::CURVE_P384, pri::CURVE_P521}, true);
}

}  // namespace
}  // namespace tb
