// =============================================================================
// test_width.cpp : exponent window width limited by exponent length
// =============================================================================

#include <algorithm>
#include <cmath>
#include <map>

#include "bench.h"
#include "width_rule.h"

namespace tb {
namespace {

constexpr uint64_t kJobBound = 3000000;  // cycles without a completion

// Table products plus about b / (w + 1) multiplies
double estimated_products(unsigned width, unsigned exponent_bits) {
  return double(1u << (width - 1)) + double(exponent_bits) / double(width + 1);
}

const char* opcode_name(uint8_t opcode) {
  switch (opcode) {
    case pri::OP_RSA_PUB:
      return "RSA_PUB";
    case pri::OP_MOD_EXP:
      return "MOD_EXP";
    default:
      return "MOD_INV";
  }
}

struct WidthCase {
  uint8_t opcode;
  unsigned size_bits;
  unsigned exponent_bits;  // of e, or of N for MOD_INV
};

// Operands of one case: N odd with its top bit set, a below N, and e of
// exactly the asked length. MOD_INV scans N - 2 and takes a prime N, so its
// result can also be checked as an inverse.
struct Operands {
  Bytes n;
  Bytes a;
  Bytes e;
  unsigned scanned_bits = 0;
};

Operands draw_operands(Harness& h, const WidthCase& c) {
  Operands op;
  if (c.opcode == pri::OP_MOD_INV) {
    op.n = seeded_prime(h.rng, c.size_bits);
    op.scanned_bits = bit_length(minus_one(minus_one(op.n)));
  } else {
    op.n = random_bits(h.rng, c.size_bits, true, true);
    op.e = random_bits(h.rng, c.exponent_bits, true, false);
    op.scanned_bits = bit_length(op.e);
  }
  op.a = random_below(h.rng, op.n);
  if (bit_length(op.a) == 0) op.a = from_u64(2);
  return op;
}

void wait_idle(Bench& bench, unsigned ring) {
  Harness& h = bench.h;
  uint64_t start = h.cycle();
  while (!bench.sw.ring_idle(ring)) {
    TB_CHECK(h.cycle() - start < 20000, "ring %u still busy %llu cycles after its record", ring,
             (unsigned long long)(h.cycle() - start));
    h.step(8);
  }
}

// One job with WIDTH written while the engine is idle. Returns its compute
// cycles, or 0 when it did not end with ST_OK.
uint32_t run_at_width(Bench& bench, unsigned ring, const WidthCase& c, const Operands& op,
                      uint32_t width) {
  Harness& h = bench.h;
  wait_idle(bench, ring);
  h.reg_write(reg::kWidth, width);
  uint32_t readback = h.reg_read(reg::kWidth);
  TB_CHECK(readback == width, "WIDTH reads %u after writing %u", readback, width);

  std::string name = format("%s%u_b%u_w%u", opcode_name(c.opcode), c.size_bits, op.scanned_bits,
                            width);
  std::vector<Bytes> inputs = {op.n, op.a};
  if (c.opcode != pri::OP_MOD_INV) inputs.push_back(op.e);
  JobOptions options;
  if (c.opcode == pri::OP_MOD_EXP) options.exp_check();
  Job& job = submit_op(bench, ring, c.opcode, uint16_t(c.size_bits), inputs, name, options);
  TB_CHECK(job.expected.status == pri::ST_OK, "case %s is not a good job for the model (%s: %s)",
           name.c_str(), pri::status_name(job.expected.status), job.expected.note.c_str());
  if (c.opcode == pri::OP_MOD_INV) {
    Bytes n = op.n;
    Bytes a = op.a;
    job.check = [&h, n, a](const Job& done) {
      if (done.status != pri::ST_OK) return;
      Bytes inverse = h.mem.peek(done.fields.result_addr, result_bytes(done.fields.size_bits));
      TB_CHECK(openssl_mod_mul(a, inverse, n) == from_u64(1),
               "job %s: a times the result is not 1 modulo N", done.name.c_str());
    };
  }
  bench.sw.wait_jobs({&job}, kJobBound);
  return job.status == pri::ST_OK ? job.cycles : 0;
}

// Runs the case at each WIDTH value given. Jobs whose expected widths are
// equal must take equal compute cycles. Jobs whose widths differ by at least
// one product in the estimate must differ, which shows that the comparison
// can fail. Returns the number of broken comparisons, each deferred.
unsigned check_case(Bench& bench, unsigned ring, const WidthCase& c,
                    const std::vector<uint32_t>& widths) {
  Harness& h = bench.h;
  TB_CHECK(c.size_bits <= 1536, "case at %u bits, above the sizes that leave width 6",
           c.size_bits);
  Operands op = draw_operands(h, c);
  unsigned b = op.scanned_bits;
  std::string label = format("%s-%u b = %u", opcode_name(c.opcode), c.size_bits, b);

  std::map<uint32_t, uint32_t> cycles;
  std::string line;
  for (uint32_t width : widths) {
    if (cycles.count(width)) continue;
    cycles[width] = run_at_width(bench, ring, c, op, width);
    line += format(", WIDTH %u %u", width, cycles[width]);
  }
  std::printf("%s, limit %u: compute cycles%s\n", label.c_str(), width_length_limit(b),
              line.c_str());

  // A job that failed is reported by its completion check
  unsigned broken = 0;
  for (auto first = cycles.begin(); first != cycles.end(); ++first) {
    if (first->second == 0) {
      ++broken;
      continue;
    }
    for (auto second = std::next(first); second != cycles.end(); ++second) {
      if (second->second == 0) continue;
      unsigned w1 = window_width(first->first, c.size_bits, b);
      unsigned w2 = window_width(second->first, c.size_bits, b);
      std::string key = format("%s WIDTH %u and %u", label.c_str(), first->first, second->first);
      if (w1 == w2 && first->second != second->second) {
        h.defer_failure(key, format("%s: WIDTH %u took %u compute cycles and WIDTH %u took %u, "
                                    "where both give w = %u",
                                    label.c_str(), first->first, first->second, second->first,
                                    second->second, w1));
        ++broken;
      }
      // At the first length of a row the estimate ties with the width below,
      // so equal counts there prove nothing either way and are not judged.
      bool apart = std::fabs(estimated_products(w1, b) - estimated_products(w2, b)) >= 1.0;
      if (w1 != w2 && apart && first->second == second->second) {
        h.defer_failure(key, format("%s: WIDTH %u (w = %u) and WIDTH %u (w = %u) both took %u "
                                    "compute cycles",
                                    label.c_str(), first->first, w1, second->first, w2,
                                    first->second));
        ++broken;
      }
    }
  }
  return broken;
}

unsigned exponent_bits_of(const WidthCase& c) {
  return c.opcode == pri::OP_MOD_INV ? c.size_bits : c.exponent_bits;
}

}  // namespace

// =============================================================================
// Bounds of the table
// =============================================================================

// MOD_EXP at 129 bits with e at both lengths of the first two bounds and the
// first length of the third, RSA_PUB-1024 at the first bound, and MOD_INV
// with N of 129 and 240 bits. Each runs at WIDTH 6 and at the table's width,
// and at 2 and at the width below the table's where the estimate sets them
// apart. Every size is at most 1,536 bits, so the size leaves width 6.
TOP_TEST(width_limit, 1500000) {
  bring_up(bench);
  bench.sw.setup_ring(0, 2);

  struct Run {
    WidthCase job;
    std::vector<uint32_t> widths;
  };
  const Run runs[] = {
      {{pri::OP_MOD_EXP, 129, 17}, {6, 2}},         {{pri::OP_MOD_EXP, 129, 23}, {6, 2}},
      {{pri::OP_MOD_EXP, 129, 24}, {6, 3}},         {{pri::OP_MOD_EXP, 129, 79}, {6, 3, 2}},
      {{pri::OP_MOD_EXP, 129, 80}, {6, 4, 2}},      {{pri::OP_RSA_PUB, 1024, 24}, {6, 3}},
      {{pri::OP_MOD_INV, 129, 0}, {6, 4, 3, 2}},    {{pri::OP_MOD_INV, 240, 0}, {6, 5, 2}},
  };
  unsigned broken = 0;
  for (const Run& run : runs) broken += check_case(bench, 0, run.job, run.widths);
  std::printf("%zu cases, %u comparisons broken\n", sizeof(runs) / sizeof(runs[0]), broken);
}

// Both lengths of every bound for MOD_EXP, RSA_PUB-1024 and MOD_INV, at
// WIDTH 0, 2, 6 and 7, the table's width and the width below it
TOP_TEST(width_limit_sweep, 20000000) {
  bring_up(bench);
  bench.sw.setup_ring(0, 2);

  const unsigned bounds[] = {17, 23, 24, 79, 80, 239, 240, 671, 672};
  std::vector<WidthCase> cases;
  for (unsigned b : bounds) cases.push_back({pri::OP_MOD_EXP, std::max(b, 129u), b});
  for (unsigned b : bounds) cases.push_back({pri::OP_RSA_PUB, 1024, b});
  for (unsigned b : bounds) {
    if (b >= 129) cases.push_back({pri::OP_MOD_INV, b, 0});
  }

  unsigned broken = 0;
  for (const WidthCase& c : cases) {
    unsigned limit = width_length_limit(exponent_bits_of(c));
    std::vector<uint32_t> widths = {0, 2, 6, 7, limit};
    if (limit > 2) widths.push_back(limit - 1);
    broken += check_case(bench, 0, c, widths);
  }
  std::printf("%zu cases, %u comparisons broken\n", cases.size(), broken);
}

}  // namespace tb
