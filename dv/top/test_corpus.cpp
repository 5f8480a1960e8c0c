// =============================================================================
// test_corpus.cpp : malformed-input corpus and longer sweeps
// =============================================================================

#include <algorithm>
#include <map>

#include "bench.h"
#include "corpus.h"
#include "shards.h"
#include "width_rule.h"

namespace tb {
namespace {

constexpr uint64_t kJobBound = 3000000;

// Every case on rings 0..7 in turn, then one good job on every ring
// Cases [first, last) of the corpus, so that one corpus can be split over
// processes that run side by side
// Returns the number of records of each status. With `check_codes` every code
// that the corpus aims at must be among them.
std::map<uint8_t, unsigned> run_corpus(Bench& bench, const pri::CorpusConfig& config,
                                       size_t first = 0, size_t last = SIZE_MAX,
                                       bool check_codes = true) {
  Harness& h = bench.h;
  Software& sw = bench.sw;
  const std::string& seed_name = config.seed_name;
  unsigned count = config.count;
  for (unsigned r = 0; r < 8; ++r) sw.setup_ring(r, 6, 1 + r % 3);
  h.mem.config.latency_min = h.mem.config.latency_max = 20;

  // Keys of the private-key cases through the key-load port
  if (config.private_ops) {
    for (const pri::CorpusSlot& slot : pri::corpus_slots(config)) {
      TB_CHECK(h.key_load(slot.slot, slot.beats), "corpus key for slot %u refused", slot.slot);
      h.reg_write(reg::kSlotGrant + 4 * slot.slot, slot.grant);
    }
  }

  std::vector<pri::CorpusCase> corpus = pri::make_corpus(config, h.model);
  TB_CHECK(corpus.size() == count, "corpus holds %zu cases, %u asked for", corpus.size(), count);
  last = std::min(last, corpus.size());
  corpus = std::vector<pri::CorpusCase>(corpus.begin() + first, corpus.begin() + last);
  std::printf("corpus %s: cases %zu to %zu of %u\n", seed_name.c_str(), first, last - 1, count);

  // Host memory of every case, each in its own span
  for (const auto& c : corpus) {
    for (const auto& region : c.regions) h.mem.poke(region.addr, region.bytes);
    for (const auto& range : c.read_errors) {
      h.mem.add_read_error(range.addr, range.addr + range.length);
    }
    for (const auto& range : c.write_errors) {
      h.mem.add_write_error(range.addr, range.addr + range.length);
    }
  }

  std::map<uint8_t, unsigned> seen;
  std::map<std::string, unsigned> classes;
  size_t next = 0;
  uint64_t last_progress = h.cycle();
  size_t finished = 0;
  while (next < corpus.size() || sw.outstanding()) {
    for (unsigned r = 0; r < 8 && next < corpus.size(); ++r) {
      unsigned batch = 0;
      while (next < corpus.size() && sw.free_entries(r) > 0 && batch < 8) {
        const pri::CorpusCase& c = corpus[next++];
        Job& job = sw.submit_desc(r, c.desc, c.name, false);
        if (r == 0 && job.expected.status != c.status) {
          fail(format("case %s: model gives %s on the bench and %s in the corpus", c.name.c_str(),
                      pri::status_name(job.expected.status), pri::status_name(c.status)));
        }
        ++classes[c.error_class];
        ++batch;
        if (next % 500 == 0) {
          std::printf("case %zu submitted at cycle %llu\n", next, (unsigned long long)h.cycle());
        }
      }
      if (batch) sw.doorbell(r);
    }
    h.step(32);
    sw.poll_all();
    size_t done = 0;
    for (const auto& job : sw.jobs) {
      if (job->done && !job->abandoned) ++done;
    }
    if (done != finished) {
      finished = done;
      last_progress = h.cycle();
    }
    TB_CHECK(h.cycle() - last_progress < kJobBound, "watchdog: corpus made no progress at case %zu",
             next);
  }
  for (const auto& job : sw.jobs) ++seen[job->status];

  // The next good job on every ring, RSA_CRT and DH on alternate rings
  // when the corpus holds private-key cases
  std::vector<Job*> good;
  for (unsigned r = 0; r < 8; ++r) {
    Bytes n = random_bits(h.rng, 1024, true, true);
    if (config.private_ops && r % 4 == 1) {
      good.push_back(&submit_op(bench, r, pri::OP_RSA_CRT, 1024, {random_bits(h.rng, 1000)},
                                format("good_crt_%u", r), JobOptions().key_slot(pri::kSlotRsa)));
    } else if (config.private_ops && r % 4 == 3) {
      good.push_back(&submit_op(bench, r, pri::OP_DH, 1024, {random_bits(h.rng, 1000)},
                                format("good_dh_%u", r), JobOptions().key_slot(pri::kSlotDh)));
    } else {
      good.push_back(&submit_op(bench, r, pri::OP_RSA_PUB, 1024,
                                {n, random_below(h.rng, n), from_u64(65537)},
                                format("good_%u", r)));
    }
  }
  sw.wait_jobs(good, kJobBound);
  for (Job* job : good) {
    TB_CHECK(job->status == pri::ST_OK, "good job on ring %u after the corpus: %s", job->ring,
             pri::status_name(job->status));
  }

  // Every code the corpus aims at came back from the hardware
  if (check_codes) {
    std::string missing;
    for (uint8_t code : pri::corpus_codes(config)) {
      std::printf("  %-18s %u\n", pri::status_name(code), seen[code]);
      if (seen[code] == 0) missing += std::string(" ") + pri::status_name(code);
    }
    TB_CHECK(missing.empty(), "no corpus case returned%s", missing.c_str());
  }
  measure("corpus_cases", corpus.size());
  return seen;
}

// The corpus in units of `size` cases, each from reset in a process of its
// shard. Every aimed code must come back over all shards, which the runner
// checks from the NEED lines.
void run_corpus_units(Bench& bench, const pri::CorpusConfig& config, unsigned size) {
  Harness& h = bench.h;
  std::vector<uint64_t> costs;
  {
    pri::Model model;
    std::vector<pri::CorpusCase> corpus = pri::make_corpus(config, model);
    for (size_t first = 0; first < corpus.size(); first += size) {
      uint64_t cost = 0;
      for (size_t i = first; i < std::min<size_t>(first + size, corpus.size()); ++i)
        cost += corpus[i].error_class == "verify-fail" ? 80 : 1;
      costs.push_back(cost);
    }
  }
  Shard shard = shard_of(h);
  std::map<uint8_t, unsigned> seen;
  for (unsigned unit : shard_units(shard, costs)) {
    h.rng = Rng(unit_seed(bench.seed, unit));
    bring_up(bench);
    bench.sw.forget();
    for (const auto& [code, count] : run_corpus(bench, config, size_t(unit) * size,
                                                size_t(unit + 1) * size, false))
      seen[code] += count;
    std::printf("UNIT %u\n", unit);
  }
  std::string missing;
  for (uint8_t code : pri::corpus_codes(config)) {
    std::printf("  %-18s %u\nTALLY code_%s %u\nNEED code_%s\n", pri::status_name(code), seen[code],
                pri::status_name(code), seen[code], pri::status_name(code));
    if (seen[code] == 0) missing += std::string(" ") + pri::status_name(code);
  }
  TB_CHECK(!shard.whole() || missing.empty(), "no corpus case returned%s", missing.c_str());
}

}  // namespace

TOP_TEST(corpus, 60000000) {
  bring_up(bench);
  pri::CorpusConfig config;
  run_corpus(bench, config);
}

// The same 3,000 cases in two halves
TOP_TEST(corpus_1, 40000000) {
  bring_up(bench);
  pri::CorpusConfig config;
  run_corpus(bench, config, 0, config.count / 2);
}

TOP_TEST(corpus_2, 40000000) {
  bring_up(bench);
  pri::CorpusConfig config;
  run_corpus(bench, config, config.count / 2, config.count);
}

TOP_TEST(corpus_private, 60000000) {
  bring_up(bench);
  pri::CorpusConfig config;
  config.seed_name = "primrose-corpus-private";
  config.count = 1000;
  config.private_ops = true;
  run_corpus(bench, config);
}

// 12,000 cases in 24 units of 500
TOP_TEST(corpus_full, 900000000) {
  pri::CorpusConfig config;
  config.seed_name = "primrose-corpus-extended";
  config.count = 12000;
  config.private_ops = true;
  config.private_compute = true;
  run_corpus_units(bench, config, 500);
}

// =============================================================================
// Longer sweeps
// =============================================================================

// RSA_PUB over sizes 1,024..4,096 with small, medium and full-length exponents
TOP_TEST(rsa_pub_sweep, 400000000) {
  Harness& h = bench.h;
  bring_up(bench);
  bench.sw.setup_ring(0, 6);
  const unsigned sizes[] = {1024, 1279, 1536, 2048, 2049, 2560, 3071, 3072, 4000, 4096};
  for (unsigned bits : sizes) {
    for (unsigned kind = 0; kind < 3; ++kind) {
      Bytes n = random_bits(h.rng, bits, true, true);
      Bytes e = kind == 0   ? from_u64(3)
                : kind == 1 ? from_u64(65537)
                            : random_bits(h.rng, bits > 3072 ? 64 : bits - 1, true, true);
      // Leading zeros are cut to the room under the 512-byte input limit, so
      // that the 4,096-bit jobs compute rather than end with ST_OPERAND_LONG.
      // The draw is kept, which leaves the other jobs' inputs unchanged.
      size_t zeros = std::min<size_t>(h.rng.range(0, 3), 512 - n.size());
      submit_op(bench, 0, pri::OP_RSA_PUB, uint16_t(bits),
                {with_leading_zeros(n, zeros), random_below(h.rng, n), e},
                format("rsa%u_%u", bits, kind), JobOptions().straddled(kind == 1));
    }
  }
  bench.sw.wait_all(kJobBound * 10);
}

// Raw operations at random sizes with full-length exponents
TOP_TEST(raw_sweep, 400000000) {
  Harness& h = bench.h;
  bring_up(bench);
  bench.sw.setup_ring(1, 6);
  for (unsigned i = 0; i < 40; ++i) {
    unsigned bits = unsigned(h.rng.range(129, i % 4 == 0 ? 4096 : 1024));
    Bytes n = random_bits(h.rng, bits, true, true);
    Bytes a = random_below(h.rng, n);
    h.reg_write(reg::kWidth, uint32_t(h.rng.range(0, 7)));
    switch (i % 4) {
      case 0:
        submit_op(bench, 1, pri::OP_MOD_MUL, uint16_t(bits), {n, a, random_below(h.rng, n)},
                  format("mul%u", bits));
        break;
      case 1:
        submit_op(bench, 1, pri::OP_MOD_EXP, uint16_t(bits), {n, a, random_bits(h.rng, bits)},
                  format("exp%u", bits), JobOptions().exp_check());
        break;
      case 2:
        submit_op(bench, 1, pri::OP_MOD_INV, uint16_t(bits), {n, a}, format("inv%u", bits));
        break;
      default:
        submit_op(bench, 1, pri::OP_MOD_RED, uint16_t(bits),
                  {n, random_bits(h.rng, unsigned(h.rng.range(1, 2 * bits)))},
                  format("red%u", bits));
        break;
    }
    bench.sw.wait_all(kJobBound * 10);
  }
}

// Every WIDTH value at 1,024 bits, and the size limits at 2,048 and 4,096
// bits. The exponents are long enough that their length limit lies above
// every width the size allows, so WIDTH and the size alone decide. Runs of one
// size share their operands, so WIDTH values of one width must take equal
// compute cycles and those of different widths different counts.
TOP_TEST(widths, 100000000) {
  Harness& h = bench.h;
  bring_up(bench);
  bench.sw.setup_ring(2, 5);

  struct Size {
    unsigned bits;
    unsigned exponent_bits;
    std::vector<uint32_t> widths;
  };
  const Size sizes[] = {{1024, 672, {0, 1, 2, 3, 4, 5, 6, 7}},
                        {2048, 672, {4, 5, 6, 7}},
                        {4096, 240, {3, 4, 5, 6}}};
  for (const Size& size : sizes) {
    unsigned limit = width_size_limit(size.bits);
    TB_CHECK(width_length_limit(size.exponent_bits) >= std::min(limit + 1, 6u),
             "%u-bit exponents do not reach the size limit at %u bits", size.exponent_bits,
             size.bits);
    std::vector<unsigned> reached;
    for (uint32_t width : size.widths) {
      unsigned w = window_width(width, size.bits, size.exponent_bits);
      if (std::find(reached.begin(), reached.end(), w) == reached.end()) reached.push_back(w);
    }
    Bytes n = random_bits(h.rng, size.bits, true, true);
    Bytes a = random_below(h.rng, n);
    Bytes e;
    do e = random_bits(h.rng, size.exponent_bits);
    while (!widths_apart(e, reached));

    std::vector<WidthRun> runs;
    for (uint32_t width : size.widths) {
      h.reg_write(reg::kWidth, width);
      TB_CHECK(h.reg_read(reg::kWidth) == width, "WIDTH reads %u after writing %u",
               h.reg_read(reg::kWidth), width);
      Job& job = submit_op(bench, 2, pri::OP_MOD_EXP, uint16_t(size.bits), {n, a, e},
                           format("exp%u_w%u", size.bits, width), JobOptions().exp_check());
      bench.sw.wait_jobs({&job}, kJobBound);
      unsigned w = window_width(width, size.bits, size.exponent_bits);
      std::printf("MOD_EXP %u bits, %u-bit exponent, WIDTH %u: w = %u, %u compute cycles\n",
                  size.bits, size.exponent_bits, width, w, job.cycles);
      runs.push_back({format("WIDTH %u", width), w, job.cycles});
    }
    compare_runs(h, format("MOD_EXP-%u", size.bits), runs);
  }
  h.reg_write(reg::kWidth, 6);
}

}  // namespace tb
