// =============================================================================
// tb_main.cpp : top-level test entry and job helpers
// =============================================================================

#include <algorithm>
#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>

#include "bench.h"

namespace tb {

std::vector<TestCase>& registry() {
  static std::vector<TestCase> tests;
  return tests;
}

void measure(const std::string& name, uint64_t value) {
  std::printf("MEASURE %s %llu\n", name.c_str(), (unsigned long long)value);
  std::fflush(stdout);
}

// =============================================================================
// Job helpers
// =============================================================================

size_t input_count(uint8_t opcode) {
  switch (opcode) {
    case pri::OP_MOD_INV:
    case pri::OP_MOD_RED:
      return 2;
    case pri::OP_RSA_CRT:
    case pri::OP_DH:
      return 1;
    default:
      return 3;
  }
}

unsigned result_bytes(uint16_t size_bits) { return (size_bits + 7u) / 8u; }

Job& submit_op(Bench& bench, unsigned ring, uint8_t opcode, uint16_t size_bits,
               const std::vector<Bytes>& inputs, const std::string& name,
               const JobOptions& options) {
  Harness& h = bench.h;
  pri::Descriptor fields = make_descriptor(opcode, size_bits, uint32_t(h.rng.next()));
  fields.slot = options.slot;
  uint64_t* addr[3] = {&fields.in0_addr, &fields.in1_addr, &fields.in2_addr};
  uint32_t* len[3] = {&fields.in0_len, &fields.in1_len, &fields.in2_len};
  for (size_t i = 0; i < inputs.size() && i < 3; ++i) {
    *addr[i] = bench.sw.place(inputs[i], options.straddle);
    *len[i] = uint32_t(inputs[i].size());
  }

  uint32_t buffer = result_bytes(size_bits) + options.result_slack;
  fields.result_len = buffer;
  fields.result_addr = bench.sw.alloc(buffer, 16, options.straddle);
  h.mem.poke(fields.result_addr, h.rng.bytes(buffer));

  Job& job = bench.sw.submit(ring, fields, name, options.doorbell);
  if (options.exp_openssl) {
    Bytes n = inputs.at(0);
    Bytes base = inputs.at(1);
    Bytes exponent = inputs.at(2);
    job.check = [&h, n, base, exponent](const Job& done) {
      if (done.status != pri::ST_OK) return;
      unsigned bytes = result_bytes(done.fields.size_bits);
      Bytes seen = h.mem.peek(done.fields.result_addr, bytes);
      Bytes want = openssl_mod_exp(base, exponent, n, bytes);
      TB_CHECK(seen == want, "job %s: result %s differs from OpenSSL %s", done.name.c_str(),
               hex(seen).c_str(), hex(want).c_str());
    };
  }
  return job;
}

// =============================================================================
// Key-load beats
// =============================================================================

uint64_t key_header(uint8_t key_type, uint16_t size_bits, uint8_t curve, uint8_t words) {
  return uint64_t(key_type) | (uint64_t(size_bits & 0x1fff) << 8) | (uint64_t(curve & 15) << 24) |
         (uint64_t(words) << 32);
}

std::vector<uint64_t> to_words(const Bytes& value, unsigned words) {
  std::vector<uint64_t> out(words, 0);
  for (size_t i = 0; i < value.size(); ++i) {
    size_t bit = 8 * (value.size() - 1 - i);
    if (bit / 64 < words) out[bit / 64] |= uint64_t(value[i]) << (bit % 64);
  }
  return out;
}

std::vector<uint64_t> rsa_crt_beats(const RsaKey& key, uint16_t size_bits) {
  unsigned sn = (size_bits + 63u) / 64u;
  unsigned sp = ((size_bits + 1u) / 2u + 63u) / 64u;
  std::vector<uint64_t> beats{key_header(pri::KEY_RSA_CRT, size_bits, 0, uint8_t(5 * sp + sn + 1))};
  for (const Bytes* part : {&key.p, &key.q, &key.dp, &key.dq, &key.qinv}) {
    auto words = to_words(*part, sp);
    beats.insert(beats.end(), words.begin(), words.end());
  }
  auto n = to_words(key.n, sn);
  beats.insert(beats.end(), n.begin(), n.end());
  beats.push_back(to_words(key.e, 1)[0]);
  return beats;
}

std::vector<uint64_t> dh_beats(const Bytes& p, const Bytes& x, uint16_t size_bits) {
  unsigned sn = (size_bits + 63u) / 64u;
  std::vector<uint64_t> beats{key_header(pri::KEY_DH, size_bits, 0, uint8_t(2 * sn))};
  for (const Bytes* part : {&p, &x}) {
    auto words = to_words(*part, sn);
    beats.insert(beats.end(), words.begin(), words.end());
  }
  return beats;
}

// =============================================================================
// Bring-up
// =============================================================================

void bring_up(Bench& bench) {
  Harness& h = bench.h;
  h.reset(8);
  h.wait_ready();
  uint8_t resp = 0;
  uint32_t id = h.reg_read(reg::kId, &resp);
  TB_CHECK(id == reg::kIdValue && resp == kRespOkay, "ID read %08x resp %u", id, resp);
}

}  // namespace tb

// =============================================================================
// Entry
// =============================================================================

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  bool list = false;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+test=", 6)) name = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (!std::strcmp(argv[i], "+list")) list = true;
  }
  if (list) {
    for (const auto& test : tb::registry()) std::printf("%s\n", test.name);
    return 0;
  }

  const tb::TestCase* selected = nullptr;
  for (const auto& test : tb::registry()) {
    if (name == test.name) selected = &test;
  }
  std::string label = "top-" + name;
  if (!selected) {
    std::printf("FAIL %s: no such test\n", label.c_str());
    return 2;
  }

  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  std::printf("seed %llu\n", (unsigned long long)seed);
  tb::seed_openssl(seed);
  uint64_t cycles = 0;
  std::string deferred;
  auto start = std::chrono::steady_clock::now();
  auto speed = [&] {
    double seconds =
        std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
    std::printf("SPEED %s %llu cycles %.2f s %.0f cycles/s\n", name.c_str(),
                (unsigned long long)cycles, seconds, seconds > 0 ? double(cycles) / seconds : 0.0);
  };
  try {
    tb::Harness harness(argc, argv, seed);
    tb::Software software(harness);
    tb::Bench bench{harness, software, seed};
    harness.set_cycle_limit(selected->cycle_limit);
    // Failures deferred to the end of the test, the first four
    auto deferred_reasons = [&harness] {
      std::string reasons;
      size_t shown = std::min<size_t>(harness.deferred().size(), 4);
      for (size_t i = 0; i < shown; ++i) reasons += (i ? "; " : "") + harness.deferred()[i];
      if (harness.deferred().size() > shown) {
        reasons += tb::format("; %zu more", harness.deferred().size() - shown);
      }
      return reasons;
    };

    // A test stopped by a failed check still reports the failures deferred
    // before it, so that the first one does not hide them
    try {
      selected->run(bench);
    } catch (...) {
      cycles = harness.cycle();
      if (!harness.deferred().empty()) deferred = "; deferred: " + deferred_reasons();
      throw;
    }
    cycles = harness.cycle();
    std::printf("cycles %llu, RSA_PUB results checked by OpenSSL %u, RSA_CRT signatures %u\n",
                (unsigned long long)harness.cycle(), software.rsa_checked, software.crt_checked);
    speed();
    if (!harness.deferred().empty()) {
      std::printf("FAIL %s: %s\n", label.c_str(), deferred_reasons().c_str());
      return 1;
    }
  } catch (const tb::TestFailure& failure) {
    speed();
    std::printf("FAIL %s: %s%s\n", label.c_str(), failure.what(), deferred.c_str());
    return 1;
  } catch (const std::exception& error) {
    speed();
    std::printf("FAIL %s: exception %s%s\n", label.c_str(), error.what(), deferred.c_str());
    return 1;
  }
  std::printf("PASS %s\n", label.c_str());
  return 0;
}
