// =============================================================================
// tb_mont_quotient.cpp : every first-block quotient of the proof reference
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <thread>
#include <vector>

#include "Vfv_mont_reference.h"
#include "verilated.h"

namespace {

const uint32_t kBlockMask = 0xffff;

struct Share {
  uint64_t checked = 0;
  uint64_t failed = 0;
  bool no_nprime = false;
};

// The block-0 digits of T*R - A*B - M*N depend on the low sum S of the block,
// the low block of N and N' alone. B = 1 makes S the low block of A, so the
// loops give the reference every S, every odd low block of N and the one N'
// for which N * N' = -1 modulo 2^16. Each thread takes every threads-th N.
void check_share(unsigned first, unsigned threads, Share* share) {
  VerilatedContext context;
  Vfv_mont_reference reference{&context};

  for (uint32_t modulus = 1 + 2 * first; modulus <= kBlockMask; modulus += 2 * threads) {
    // N' = -N^-1 modulo 2^16, by Newton steps from the inverse modulo 2^3
    uint32_t inverse = modulus;
    for (int step = 0; step < 4; step++) inverse = (inverse * (2 - modulus * inverse)) & kBlockMask;
    const uint32_t nprime = (0x10000 - inverse) & kBlockMask;
    if (((modulus * nprime) & kBlockMask) != kBlockMask) {
      share->no_nprime = true;
      return;
    }

    reference.n_i = modulus;
    reference.b_i = 1;
    reference.nprime_i = nprime;
    for (uint32_t low = 0; low <= kBlockMask; low++) {
      reference.a_i = low;
      reference.eval();
      share->checked++;
      if (!reference.exact_o) {
        if (share->failed < 4) std::printf("FAIL: block not exact, N = 0x%04x S = 0x%04x\n", modulus, low);
        share->failed++;
      }
    }
  }
  reference.final();
}

}  // namespace

int main(int argc, char** argv) {
  unsigned threads = 1;
  for (int i = 1; i < argc; i++) {
    if (std::strncmp(argv[i], "+threads=", 9) == 0) threads = std::atoi(argv[i] + 9);
  }
  if (threads < 1 || threads > 64) {
    std::printf("FAIL formal-mont_quotient_k4: bad thread count\n");
    return 1;
  }

  std::vector<Share> shares(threads);
  std::vector<std::thread> workers;
  for (unsigned t = 0; t < threads; t++) workers.emplace_back(check_share, t, threads, &shares[t]);
  for (auto& worker : workers) worker.join();

  uint64_t checked = 0;
  uint64_t failed = 0;
  for (const Share& share : shares) {
    if (share.no_nprime) {
      std::printf("FAIL formal-mont_quotient_k4: no N' found for an N\n");
      return 1;
    }
    checked += share.checked;
    failed += share.failed;
  }

  std::printf("MEASURE mont_quotient_k4_cases %llu\n", static_cast<unsigned long long>(checked));
  if (failed != 0 || checked != (1ull << 31)) {
    std::printf("FAIL formal-mont_quotient_k4: %llu of %llu cases not exact\n",
                static_cast<unsigned long long>(failed), static_cast<unsigned long long>(checked));
    return 1;
  }
  std::printf("PASS formal-mont_quotient_k4: every one of %llu cases exact\n",
              static_cast<unsigned long long>(checked));
  return 0;
}
