// =============================================================================
// tb_compute_svc.h : inversion service tests against OpenSSL BIGNUM
// =============================================================================

// Included by tb_compute.cpp inside its namespace, after the Bench

#include <openssl/ec.h>
#include <openssl/obj_mac.h>

// =============================================================================
// Request packing
// =============================================================================

template <typename Wide>
void set_bits(Wide &wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int index = lsb + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1) {
      wide[index / 32] |= mask;
    } else {
      wide[index / 32] &= ~mask;
    }
  }
}

struct SvcRequest {
  int mod_id = 2;
  int words = 4;
  int src = 0, dest = 0, modulus = 0, one = 0, exponent = 0, scratch = 0;
};

// svc_req_t, last field at bit 0: scratch, exponent, one, modulus, dest,
// src (11 bits each), words (7), mod_id (2), op (1)
void pack_svc(VlWide<3> &wide, const SvcRequest &req) {
  for (int i = 0; i < 3; i++) wide[i] = 0;
  set_bits(wide, 0, 11, req.scratch);
  set_bits(wide, 11, 11, req.exponent);
  set_bits(wide, 22, 11, req.one);
  set_bits(wide, 33, 11, req.modulus);
  set_bits(wide, 44, 11, req.dest);
  set_bits(wide, 55, 11, req.src);
  set_bits(wide, 66, 7, req.words);
  set_bits(wide, 73, 2, req.mod_id);
}

constexpr int kMcModLoad = 0;
constexpr int kMcMul = 1;
constexpr int kOwnEcc = 1;

// Field offsets of mont_cmd_t, least significant first: dest_b, dest_a,
// src_c, src_b, src_a (chain, pick, two tags, forward, half, addr each),
// seq, words, both_halves, mod_id, slot, owner, op
constexpr int kAddrW = 11;
constexpr int kSrcW = 2 + 2 * 8 + 2 + kAddrW;
constexpr int kSrcC = 2 * kAddrW;
constexpr int kSrcB = kSrcC + kSrcW;
constexpr int kSrcA = kSrcB + kSrcW;
constexpr int kSeq = kSrcA + kSrcW;
constexpr int kWords = kSeq + 4;
constexpr int kModId = kWords + 7 + 1;
constexpr int kSlot = kModId + 2;
constexpr int kOwner = kSlot + 2;
constexpr int kOp = kOwner + 1;

template <std::size_t N>
void pack_mont(VlWide<N> &wide, int op, int slot, int mod_id, int words, int a, int b, int dest) {
  static_assert(32 * N >= kOp + 2, "mont_cmd_t wider than the port");
  for (std::size_t i = 0; i < N; i++) wide[i] = 0;
  set_bits(wide, kAddrW, kAddrW, dest);
  set_bits(wide, kSrcB, kAddrW, b);
  set_bits(wide, kSrcA, kAddrW, a);
  set_bits(wide, kWords, 7, words);
  set_bits(wide, kModId, 2, mod_id);
  set_bits(wide, kSlot, 2, slot);
  set_bits(wide, kOwner, 1, kOwnEcc);
  set_bits(wide, kOp, 2, op);
}

// =============================================================================
// Second array issuer
// =============================================================================

// Squaring chains on slots 1 to 3, each on its own modulus, as the point
// sequencer keeps them running beside the service
struct OtherIssuer {
  struct Chain {
    int slot = 0, words = 0, mod_id = 0;
    int modulus = 0, ping = 0, pong = 0;
    Bn m, value;
    bool loaded = false, busy = false;
    uint64_t free_at = 0;
    int products = 0, flips = 0;
  };
  std::vector<Chain> chains;
  bool running = false;
  bool offering = false;
  int offer_chain = 0;
  int next_chain = 0;

  // Montgomery square of the model value
  static void square(Chain &chain) {
    BN_CTX *ctx = BN_CTX_new();
    Bn r_inv = bn_new();
    Bn r = bn_new();
    BN_one(r.get());
    BN_lshift(r.get(), r.get(), 64 * chain.words);
    BN_mod_inverse(r_inv.get(), r.get(), chain.m.get(), ctx);
    BN_mod_mul(chain.value.get(), chain.value.get(), chain.value.get(), chain.m.get(), ctx);
    BN_mod_mul(chain.value.get(), chain.value.get(), r_inv.get(), chain.m.get(), ctx);
    BN_CTX_free(ctx);
  }

  void setup(Bench &bench, int base) {
    chains.clear();
    static const int sizes[3] = {4, 9, 6};
    for (int k = 0; k < 3; k++) {
      Chain chain;
      chain.slot = k + 1;
      chain.words = sizes[k];
      chain.mod_id = 2 + (k & 1);
      chain.modulus = base + 48 * k;
      chain.ping = chain.modulus + 16;
      chain.pong = chain.modulus + 32;
      chain.m = bench.random_bits(64 * chain.words, true, true);
      chain.value = bench.random_below(chain.m.get());
      bench.write_words(chain.modulus, bn_to_words(chain.m.get(), chain.words));
      bench.write_words(chain.ping, bn_to_words(chain.value.get(), chain.words));
      chains.push_back(std::move(chain));
    }
    running = true;
    offering = false;
    next_chain = 0;
  }

  // Before the clock edge: offer the next command of a free chain
  void drive(Bench &bench) {
    auto *top = bench.top;
    if (!offering && running) {
      for (int tries = 0; tries < 3 && !offering; tries++) {
        Chain &chain = chains[next_chain];
        int index = next_chain;
        next_chain = (next_chain + 1) % 3;
        if (chain.busy || bench.cycle < chain.free_at) continue;
        int from = chain.flips % 2 ? chain.pong : chain.ping;
        int to = chain.flips % 2 ? chain.ping : chain.pong;
        if (!chain.loaded) {
          pack_mont(top->other_cmd_i, kMcModLoad, chain.slot, chain.mod_id, chain.words,
                    chain.modulus, 0, 0);
        } else {
          pack_mont(top->other_cmd_i, kMcMul, chain.slot, chain.mod_id, chain.words, from, from,
                    to);
        }
        offering = true;
        offer_chain = index;
      }
    }
    top->other_cmd_valid_i = offering;
  }

  // Call with the clock low and inputs settled: was the offer taken
  void accepted(Bench &bench) {
    if (offering && bench.top->other_cmd_ready_o) {
      chains[offer_chain].busy = true;
      offering = false;
    }
  }

  // One clock with nothing else driven
  void cycle(Bench &bench) {
    drive(bench);
    bench.top->clk_i = 0;
    bench.top->eval();
    accepted(bench);
    bench.step();
    observe(bench);
  }

  // After the edge: done pulses of slots 1 to 3
  void observe(Bench &bench) {
    for (auto &chain : chains) {
      if (!((bench.top->mont_done_o >> chain.slot) & 1)) continue;
      if (!chain.busy) {
        bench.fail("done pulse on slot " + std::to_string(chain.slot) + " with nothing issued");
        continue;
      }
      chain.busy = false;
      chain.free_at = bench.cycle + 1;
      if (!chain.loaded) {
        chain.loaded = true;
      } else {
        square(chain);
        chain.flips++;
        chain.products++;
      }
    }
  }

  bool quiet() const {
    if (offering) return false;
    for (auto &chain : chains) {
      if (chain.busy) return false;
    }
    return true;
  }

  // Last value of every chain against the model
  int check(Bench &bench) {
    int products = 0;
    for (auto &chain : chains) {
      int last = chain.flips % 2 ? chain.pong : chain.ping;
      Bn value = bn_from_words(bench.read_words(last, chain.words));
      if (BN_cmp(value.get(), chain.value.get()) != 0) {
        bench.fail("slot " + std::to_string(chain.slot) + " chain value " + bn_hex(value.get()) +
                   ", expected " + bn_hex(chain.value.get()));
      }
      products += chain.products;
    }
    return products;
  }
};

// =============================================================================
// Service runs
// =============================================================================

struct SvcModulus {
  std::string name;
  Bn m;
};

std::vector<SvcModulus> svc_moduli() {
  std::vector<SvcModulus> list;
  BN_CTX *ctx = BN_CTX_new();
  const std::pair<int, const char *> curves[] = {
      {NID_X9_62_prime256v1, "P-256"}, {NID_secp384r1, "P-384"}, {NID_secp521r1, "P-521"}};
  for (auto &curve : curves) {
    EC_GROUP *group = EC_GROUP_new_by_curve_name(curve.first);
    Bn p = bn_new(), a = bn_new(), b = bn_new();
    EC_GROUP_get_curve(group, p.get(), a.get(), b.get(), ctx);
    list.push_back({std::string(curve.second) + " p", std::move(p)});
    list.push_back({std::string(curve.second) + " n", bn_copy(EC_GROUP_get0_order(group))});
    EC_GROUP_free(group);
  }

  // Curve25519: p = 2^255 - 19 and the group order of RFC 7748
  Bn p = bn_new();
  BN_set_bit(p.get(), 255);
  BN_sub_word(p.get(), 19);
  list.push_back({"Curve25519 p", std::move(p)});
  BIGNUM *order = nullptr;
  BN_dec2bn(&order, "7237005577332262213973186563042994240857116359379907606001950938285454250989");
  list.push_back({"Curve25519 n", Bn(order)});
  BN_CTX_free(ctx);
  return list;
}

// Spread out, or packed as src, four scratch registers, dest and a guard
struct SvcLayout {
  int modulus = 0, one = 16, exponent = 32, src = 48, dest = 64, scratch = 80, guard = 144;
  SvcLayout(bool packed, int pad) {
    if (packed) {
      scratch = src + pad;
      dest = scratch + 4 * pad;
      guard = dest + pad;
    }
  }
};

// Runs one inversion of x, with or without the second issuer, and checks
// dest = x^(m-2) R mod m. Returns the cycles from acceptance to done.
uint64_t run_service(Bench &bench, const SvcModulus &mod, const BIGNUM *x, bool traffic,
                     bool packed, const std::string &label) {
  auto *top = bench.top;
  BN_CTX *ctx = BN_CTX_new();
  int words = (BN_num_bits(mod.m.get()) + 63) / 64;
  int pad = pad4(words);
  SvcLayout at(packed, pad);
  Bn r = bn_new();
  BN_one(r.get());
  BN_lshift(r.get(), r.get(), 64 * words);
  Bn one = bn_new();
  BN_nnmod(one.get(), r.get(), mod.m.get(), ctx);
  Bn exponent = bn_copy(mod.m.get());
  BN_sub_word(exponent.get(), 2);
  Bn src = bn_new();
  BN_mod_mul(src.get(), x, one.get(), mod.m.get(), ctx);

  // Expected: x^(m-2) R mod m, which is x^-1 R for a prime m
  Bn expected = bn_new();
  BN_mod_exp(expected.get(), x, exponent.get(), mod.m.get(), ctx);
  BN_mod_mul(expected.get(), expected.get(), one.get(), mod.m.get(), ctx);

  int dest = at.dest;
  bench.write_words(at.modulus, bn_to_words(mod.m.get(), words));
  bench.write_words(at.one, bn_to_words(one.get(), words));
  bench.write_words(at.exponent, bn_to_words(exponent.get(), words));
  bench.write_words(at.src, bn_to_words(src.get(), pad));
  Words poison(5 * pad + 8);
  for (auto &word : poison) word = bench.rng();
  Words guard(poison.begin() + 5 * pad, poison.end());
  bench.write_words(at.dest, Words(poison.begin(), poison.begin() + pad));
  bench.write_words(at.scratch, Words(poison.begin() + pad, poison.begin() + 5 * pad));
  bench.write_words(at.guard, guard);

  OtherIssuer other;
  if (traffic) other.setup(bench, 512);

  SvcRequest req;
  req.mod_id = mod.name.back() == 'n' ? 3 : 2;
  req.words = words;
  req.src = at.src;
  req.dest = dest;
  req.modulus = at.modulus;
  req.one = at.one;
  req.exponent = at.exponent;
  req.scratch = at.scratch;
  pack_svc(top->svc_req_i, req);
  top->owner_map_i = 0xe;
  top->job_window_i = 0;
  top->compute_active_i = 1;

  // The second issuer starts first, so the service meets a busy array
  for (int i = 0; i < (traffic ? 60 : 0); i++) {
    other.cycle(bench);
  }

  bool requested = true;
  bool done = false;
  int status = -1;
  uint64_t start = 0;
  uint64_t limit = bench.cycle + 400000;
  while (!done && bench.failure.empty()) {
    top->svc_valid_i = requested;
    if (traffic) other.drive(bench);
    top->clk_i = 0;
    top->eval();
    if (traffic) other.accepted(bench);
    if (requested && top->svc_ready_o) {
      requested = false;
      start = bench.cycle;
    }
    if (top->fault_o) bench.fail(label + ": fault raised by the array or operand memory");
    bench.step();
    top->svc_valid_i = 0;
    if (traffic) other.observe(bench);
    if (top->svc_done_valid_o) {
      if (requested) bench.fail(label + ": service done before the request was taken");
      done = true;
      status = top->svc_done_status_o;
    }
    if (top->done_valid_o) bench.fail(label + ": job done pulsed for a service request");
    if (bench.cycle > limit) bench.fail(label + ": watchdog, service not done");
  }
  uint64_t cycles = bench.cycle - start;

  // Let the chains finish what they issued, then check the words
  other.running = false;
  for (int i = 0; i < 2000 && traffic && !other.quiet(); i++) {
    other.cycle(bench);
    if (top->svc_done_valid_o) bench.fail(label + ": service done pulsed twice");
  }
  top->other_cmd_valid_i = 0;
  for (int i = 0; i < 4; i++) bench.step();
  if (top->svc_done_valid_o) bench.fail(label + ": service done pulsed twice");
  top->compute_active_i = 0;
  bench.step();

  bench.jobs_run++;
  std::string verdict;
  if (status != kOk) {
    verdict = "status " + std::to_string(status);
  } else {
    Bn result = bn_from_words(bench.read_words(dest, words));
    if (BN_cmp(result.get(), expected.get()) != 0) {
      verdict = "result " + bn_hex(result.get()) + ", expected " + bn_hex(expected.get());
    }
    // For a prime modulus the result is x^-1 R
    Bn inverse = bn_new();
    if (verdict.empty() && !BN_is_zero(x) && BN_mod_inverse(inverse.get(), x, mod.m.get(), ctx)) {
      BN_mod_mul(inverse.get(), inverse.get(), one.get(), mod.m.get(), ctx);
      if (BN_cmp(result.get(), inverse.get()) != 0) verdict = "result is not x^-1 R";
    }
    Bn modulus_back = bn_from_words(bench.read_words(at.modulus, words));
    Bn exponent_back = bn_from_words(bench.read_words(at.exponent, words));
    Bn one_back = bn_from_words(bench.read_words(at.one, words));
    Bn src_back = bn_from_words(bench.read_words(at.src, words));
    if (BN_cmp(modulus_back.get(), mod.m.get()) || BN_cmp(exponent_back.get(), exponent.get()) ||
        BN_cmp(one_back.get(), one.get()) || BN_cmp(src_back.get(), src.get())) {
      verdict = "service wrote the modulus, exponent, one or src";
    }
    if (bench.read_words(at.guard, int(guard.size())) != guard) {
      verdict = "service wrote past dest";
    }
    // Only the first table product (x x from operand memory) and the first
    // window product (its accumulator a table entry) take no chained
    // source (Primrose-PKA interface specification, section 7.4)
    if (verdict.empty() && top->svc_unchained_o != 2) {
      verdict = std::to_string(top->svc_unchained_o) + " of " +
                std::to_string(top->svc_products_o) + " products not chained, expected 2";
    }
  }
  int products = traffic ? other.check(bench) : 0;
  if (traffic && products < 3) verdict = "second issuer ran only " + std::to_string(products);
  if (!verdict.empty() || !bench.failure.empty()) {
    std::string reason = verdict.empty() ? bench.failure : verdict;
    bench.failed_jobs.push_back(label + ": " + reason);
    printf("  %-44s FAIL %s\n", label.c_str(), reason.substr(0, 200).c_str());
  } else {
    bench.jobs_passed++;
    if (traffic) {
      printf("  %-44s ok, %llu cycles, %d products on slots 1 to 3\n", label.c_str(),
             (unsigned long long)cycles, products);
    } else {
      printf("  %-44s ok, %llu cycles\n", label.c_str(), (unsigned long long)cycles);
    }
  }
  BN_CTX_free(ctx);
  return cycles;
}

// Every modulus alone with three sources, whose cycle counts must agree,
// then beside the second issuer, once packed tight. The short run
// keeps P-256 p whole, one busy-array run each of P-256 n and Curve25519 p,
// and the P-521 p measurement.
void svc_inversions(Bench &bench, bool full) {
  for (auto &mod : svc_moduli()) {
    bool whole = full || mod.name == "P-256 p";
    bool measure = mod.name == "P-256 p" || mod.name == "P-521 p";
    Bn m_minus_1 = bn_copy(mod.m.get());
    BN_sub_word(m_minus_1.get(), 1);
    Bn one = bn_new();
    BN_one(one.get());
    Bn random = bench.random_below(mod.m.get());
    if (whole || measure) {
      uint64_t first = run_service(bench, mod, random.get(), false, false, mod.name + " random");
      if (measure) {
        printf("MEASURE svc_inv_cycles_%s %llu\n", mod.name.substr(2, 3).c_str(),
               (unsigned long long)first);
      }
      if (whole) {
        uint64_t unit = run_service(bench, mod, one.get(), false, false, mod.name + " source 1");
        uint64_t top = run_service(bench, mod, m_minus_1.get(), false, false, mod.name + " m - 1");
        if (unit != first || top != first) {
          bench.failed_jobs.push_back(mod.name + ": cycle count depends on the source");
          printf("  %-44s FAIL cycles %llu, %llu, %llu\n", (mod.name + " cycles").c_str(),
                 (unsigned long long)first, (unsigned long long)unit, (unsigned long long)top);
        }
      }
    }
    Bn other = bench.random_below(mod.m.get());
    if (whole) {
      run_service(bench, mod, other.get(), true, false, mod.name + " random, slots 1 to 3 busy");
      run_service(bench, mod, other.get(), true, true, mod.name + " packed, slots 1 to 3 busy");
    } else if (mod.name == "P-256 n") {
      run_service(bench, mod, m_minus_1.get(), true, false, mod.name + " m - 1, slots 1 to 3 busy");
    } else if (mod.name == "Curve25519 p") {
      run_service(bench, mod, one.get(), true, false, mod.name + " source 1, slots 1 to 3 busy");
    }
  }
}

// A halt in mid-inversion ends it without a done, and the next request runs
void svc_halt(Bench &bench) {
  auto *top = bench.top;
  auto moduli = svc_moduli();
  const SvcModulus &mod = moduli[0];
  int words = 4;
  SvcLayout at(false, 4);
  Bn r = bn_new();
  BN_one(r.get());
  BN_lshift(r.get(), r.get(), 64 * words);
  BN_CTX *ctx = BN_CTX_new();
  Bn one = bn_new();
  BN_nnmod(one.get(), r.get(), mod.m.get(), ctx);
  Bn exponent = bn_copy(mod.m.get());
  BN_sub_word(exponent.get(), 2);
  bench.write_words(at.modulus, bn_to_words(mod.m.get(), words));
  bench.write_words(at.one, bn_to_words(one.get(), words));
  bench.write_words(at.exponent, bn_to_words(exponent.get(), words));
  bench.write_words(at.src, bn_to_words(one.get(), words));
  BN_CTX_free(ctx);
  SvcRequest req;
  req.words = words;
  req.src = at.src;
  req.dest = at.dest;
  req.modulus = at.modulus;
  req.one = at.one;
  req.exponent = at.exponent;
  req.scratch = at.scratch;
  pack_svc(top->svc_req_i, req);
  top->owner_map_i = 0xe;
  top->compute_active_i = 1;
  for (int delay : {3, 700, 5000}) {
    top->svc_valid_i = 1;
    top->clk_i = 0;
    top->eval();
    if (!top->svc_ready_o) bench.fail("service not ready before the halt test");
    bench.step();
    top->svc_valid_i = 0;
    for (int i = 0; i < delay; i++) {
      bench.step();
      if (top->svc_done_valid_o) bench.fail("service finished before its halt");
    }
    top->halt_i = 1;
    for (int i = 0; i < 8; i++) bench.step();
    top->halt_i = 0;
    for (int i = 0; i < 400; i++) {
      bench.step();
      if (top->svc_done_valid_o) bench.fail("service done after a halt");
    }
    if ((top->idle_o & 1) == 0) bench.fail("pri_mexp not idle after a halted service");
  }
  top->compute_active_i = 0;
  bench.step();
  printf("  %-44s %s\n", "halt at 3, 700 and 5,000 cycles",
         bench.failure.empty() ? "ok" : "FAIL");
  Bn x = bench.random_below(mod.m.get());
  run_service(bench, mod, x.get(), false, false, "P-256 p after the halts");
}

// =============================================================================
// Grant left by the second issuer
// =============================================================================

// Squaring chains of the second issuer alone in window 0, so that it is the
// last holder of the array command grant when the next job starts
void second_issuer_last(Bench &bench) {
  auto *top = bench.top;
  top->job_window_i = 0;
  top->owner_map_i = 0xe;
  top->compute_active_i = 1;
  OtherIssuer other;
  other.setup(bench, 512);
  for (int i = 0; i < 600; i++) {
    other.cycle(bench);
  }
  other.running = false;
  for (int i = 0; i < 2000 && !other.quiet(); i++) {
    other.cycle(bench);
  }
  top->other_cmd_valid_i = 0;
  for (int i = 0; i < 4; i++) bench.step();
  top->compute_active_i = 0;
  top->owner_map_i = 0;
  bench.step();
  int products = other.check(bench);
  if (!other.quiet() || products < 3) {
    bench.fail("second issuer ran " + std::to_string(products) + " products before the job");
  }
}

// RSA_CRT and DH with the same inputs, first after a job of pri_mexp and
// then after the second issuer, must take the same cycles
void grant_at_start(Bench &bench) {
  bench.top->owner_map_i = 0;
  CrtKey key = crt_key(bench, 1024, 65537, false);
  Bn m = bench.random_below(key.n.get());
  uint64_t random[2] = {bench.rng(), bench.rng()};
  auto crt = [&](const std::string &name) {
    PrivateJob job = crt_job(bench, key, 1024, bn_copy(m.get()), name);
    job.window = 1;
    job.random[0] = random[0];
    job.random[1] = random[1];
    return run_crt(bench, std::move(job));
  };
  PrivateJob dh_first = dh_job(bench, 1024, "DH 1024 after pri_mexp");
  auto dh = [&](const std::string &name) {
    PrivateJob job = dh_job(bench, 1024, name);
    job.window = 1;
    job.p = bn_copy(dh_first.p.get());
    job.dp = bn_copy(dh_first.dp.get());
    job.input = bn_copy(dh_first.input.get());
    job.random[0] = dh_first.random[0];
    return run_dh(bench, std::move(job));
  };

  mod_mul(bench, 256);
  uint64_t crt_alone = crt(std::string("RSA_CRT 1024 after pri_mexp"));
  second_issuer_last(bench);
  uint64_t crt_after = crt(std::string("RSA_CRT 1024 after the second issuer"));
  uint64_t dh_alone = dh(std::string("DH 1024 after pri_mexp"));
  second_issuer_last(bench);
  uint64_t dh_after = dh(std::string("DH 1024 after the second issuer"));

  bench.jobs_run++;
  if (crt_alone == crt_after && dh_alone == dh_after) {
    bench.jobs_passed++;
    printf("  %-44s ok, %llu and %llu cycles\n", "cycles independent of the last issuer",
           (unsigned long long)crt_alone, (unsigned long long)dh_alone);
  } else {
    bench.failed_jobs.push_back("cycle count depends on the previous issuer");
    printf("  %-44s FAIL RSA_CRT %llu then %llu, DH %llu then %llu\n",
           "cycles independent of the last issuer", (unsigned long long)crt_alone,
           (unsigned long long)crt_after, (unsigned long long)dh_alone,
           (unsigned long long)dh_after);
  }
}
