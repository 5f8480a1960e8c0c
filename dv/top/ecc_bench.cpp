// =============================================================================
// ecc_bench.cpp : curve keys, jobs and random words for top-level tests
// =============================================================================

#include "ecc_bench.h"

#include <algorithm>

#include "curve_openssl.h"

namespace tb {

namespace {

unsigned g_curve_checked = 0;

uint64_t mix(uint64_t value) {
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

pri::Descriptor curve_descriptor(Bench& bench, uint8_t opcode, uint8_t curve, unsigned slot) {
  pri::Descriptor fields = make_descriptor(opcode, 0, uint32_t(bench.h.rng.next()));
  fields.curve = curve;
  fields.slot = uint8_t(slot);
  unsigned bytes = pri::curve_result_bytes(opcode, curve);
  if (bytes) {
    fields.result_len = bytes + 32;
    fields.result_addr = bench.sw.alloc(fields.result_len);
    bench.h.mem.poke(fields.result_addr, bench.h.rng.bytes(fields.result_len));
  }
  return fields;
}

void place_input(Bench& bench, pri::Descriptor& fields, unsigned input, const Octets& bytes) {
  uint64_t addr = bench.sw.place(bytes);
  if (input == 0) {
    fields.in0_addr = addr;
    fields.in0_len = uint32_t(bytes.size());
  } else if (input == 1) {
    fields.in1_addr = addr;
    fields.in1_len = uint32_t(bytes.size());
  } else {
    fields.in2_addr = addr;
    fields.in2_len = uint32_t(bytes.size());
  }
}

pri::AffinePoint split_pair(uint8_t curve, const Octets& pair) {
  unsigned half = pri::curve_size(curve).half_bytes;
  pri::AffinePoint point;
  point.x = pri::strip_octets(Octets(pair.begin(), pair.begin() + half));
  point.y = pri::strip_octets(Octets(pair.begin() + half, pair.end()));
  return point;
}

// OpenSSL's verdict on a finished curve job, empty when it agrees
std::string openssl_disagrees(Harness& h, const Job& job, const Octets& scalar) {
  const pri::Descriptor& f = job.fields;
  uint8_t curve = f.curve;
  switch (f.opcode) {
    case pri::OP_ECDSA_SIGN: {
      if (job.status != pri::ST_OK) return {};
      Octets digest = h.mem.peek(f.in0_addr, f.in0_len);
      pri::AffinePoint pub = pri::openssl_public_key(curve, scalar);
      Octets pair = h.mem.peek(f.result_addr, pri::curve_result_bytes(f.opcode, curve));
      pri::AffinePoint rs = split_pair(curve, pair);
      if (pri::openssl_ecdsa_verify(curve, pub, digest, {rs.x, rs.y}) != 1)
        return "ECDSA_do_verify refuses the signature " + hex(pair, 200);
      return {};
    }
    case pri::OP_ECDSA_VERIFY: {
      if (job.status != pri::ST_OK && job.status != pri::ST_SIG_INVALID) return {};
      pri::AffinePoint q = split_pair(curve, h.mem.peek(f.in0_addr, f.in0_len));
      pri::AffinePoint rs = split_pair(curve, h.mem.peek(f.in2_addr, f.in2_len));
      Octets digest = h.mem.peek(f.in1_addr, f.in1_len);
      int verdict = pri::openssl_ecdsa_verify(curve, q, digest, {rs.x, rs.y});
      if ((job.status == pri::ST_OK) != (verdict == 1))
        return format("ECDSA_do_verify returns %d for status %s", verdict,
                      pri::status_name(job.status));
      return {};
    }
    case pri::OP_ECDH: {
      if (job.status != pri::ST_OK) return {};
      pri::AffinePoint q = split_pair(curve, h.mem.peek(f.in0_addr, f.in0_len));
      Octets want = pri::openssl_ecdh(curve, scalar, q);
      Octets seen = h.mem.peek(f.result_addr, pri::curve_size(curve).field_bytes);
      if (seen != want) return "ECDH_compute_key gives " + hex(want, 200) + ", seen " + hex(seen, 200);
      return {};
    }
    default: {
      if (job.status != pri::ST_OK && job.status != pri::ST_X25519_ZERO) return {};
      Octets want = pri::openssl_x25519(scalar, h.mem.peek(f.in0_addr, f.in0_len));
      if (job.status == pri::ST_X25519_ZERO)
        return want.empty() ? std::string() : "EVP X25519 gives " + hex(want, 200);
      Octets seen = h.mem.peek(f.result_addr, pri::kX25519Bytes);
      if (seen != want) return "EVP X25519 gives " + hex(want, 200) + ", seen " + hex(seen, 200);
      return {};
    }
  }
}

}  // namespace

// =============================================================================
// Random words
// =============================================================================

WordScript::WordScript(Harness& h, uint64_t seed) : h_(h), seed_(mix(seed ^ 0x6563632d776f7264ull)) {
  h_.ent.constant = word(h_.ent.accepted().size());
  h_.monitors.push_back([this](uint64_t) { h_.ent.constant = word(h_.ent.accepted().size()); });
}

uint64_t WordScript::word(uint64_t ordinal) const {
  auto found = overrides.find(ordinal);
  if (found != overrides.end()) return found->second;
  return mix(seed_ + (ordinal + 1) * 0x9e3779b97f4a7c15ull);
}

void WordScript::restart() { next = h_.ent.accepted().size(); }

std::vector<uint64_t> WordScript::peek(unsigned count) const {
  std::vector<uint64_t> words;
  for (unsigned i = 0; i < count; ++i) words.push_back(word(next + i));
  return words;
}

// =============================================================================
// Keys and jobs
// =============================================================================

Octets random_scalar(Rng& rng, const Octets& limit) {
  for (;;) {
    Octets value = rng.bytes(limit.size());
    value[0] &= limit[0];
    Octets stripped = pri::strip_octets(value);
    if (!stripped.empty() &&
        std::lexicographical_compare(value.begin(), value.end(), limit.begin(), limit.end()))
      return stripped;
  }
}

pri::Signature seeded_signature(Rng& rng, uint8_t curve, const Octets& d, const Octets& digest) {
  pri::Signature signature;
  for (;;) {
    Octets k = random_scalar(rng, pri::curve_params(curve).n);
    if (pri::openssl_ecdsa_sign_nonce(curve, d, digest, k, &signature)) return signature;
  }
}

CurveKey make_curve_key(Rng& rng, uint8_t curve) {
  CurveKey key;
  key.curve = curve;
  if (curve == pri::CURVE_X25519) {
    key.scalar = rng.bytes(32);
    return key;
  }
  key.scalar = random_scalar(rng, pri::curve_params(curve).n);
  key.pub = pri::openssl_public_key(curve, key.scalar);
  return key;
}

void load_curve_key(Bench& bench, unsigned slot, const CurveKey& key, uint8_t grant) {
  TB_CHECK(bench.h.key_load(slot, pri::curve_key_beats(key.curve, key.scalar)),
           "the model refused the curve key for slot %u", slot);
  bench.h.reg_write(reg::kSlotGrant + 4 * slot, grant);
}

Octets point_pair(uint8_t curve, const pri::AffinePoint& point) {
  return pri::pair_octets(curve, point.x, point.y);
}

pri::Descriptor sign_fields(Bench& bench, uint8_t curve, unsigned slot, const Octets& digest) {
  pri::Descriptor fields = curve_descriptor(bench, pri::OP_ECDSA_SIGN, curve, slot);
  place_input(bench, fields, 0, digest);
  return fields;
}

pri::Descriptor verify_fields(Bench& bench, uint8_t curve, const Octets& q_pair,
                              const Octets& digest, const Octets& signature_pair) {
  pri::Descriptor fields = curve_descriptor(bench, pri::OP_ECDSA_VERIFY, curve, 0);
  place_input(bench, fields, 0, q_pair);
  place_input(bench, fields, 1, digest);
  place_input(bench, fields, 2, signature_pair);
  return fields;
}

pri::Descriptor ecdh_fields(Bench& bench, uint8_t curve, unsigned slot, const Octets& q_pair) {
  pri::Descriptor fields = curve_descriptor(bench, pri::OP_ECDH, curve, slot);
  place_input(bench, fields, 0, q_pair);
  return fields;
}

pri::Descriptor x25519_fields(Bench& bench, unsigned slot, const Octets& u) {
  pri::Descriptor fields = curve_descriptor(bench, pri::OP_X25519, pri::CURVE_X25519, slot);
  place_input(bench, fields, 0, u);
  return fields;
}

bool fails_validation(const pri::Expected& expected) {
  switch (expected.status) {
    case pri::ST_RESERVED_BITS:
    case pri::ST_BAD_OPCODE:
    case pri::ST_BAD_CURVE:
    case pri::ST_SIZE_RANGE:
    case pri::ST_MISALIGNED:
    case pri::ST_RESULT_LENGTH:
    case pri::ST_SLOT_EMPTY:
    case pri::ST_SLOT_UNGRANTED:
    case pri::ST_SLOT_TYPE:
      return true;
    case pri::ST_OPERAND_LONG:
      return expected.note == "input length";
    default:
      return false;
  }
}

Job& submit_curve(Bench& bench, WordScript& script, unsigned ring, const pri::Descriptor& fields,
                  const std::string& name, bool doorbell) {
  Harness& h = bench.h;
  bool known_curve = fields.opcode == pri::OP_X25519 ? fields.curve == pri::CURVE_X25519
                                                     : fields.curve <= pri::CURVE_P521;
  unsigned words = known_curve ? pri::curve_random_words(fields.opcode, fields.curve) : 0;
  h.model.set_random_words(script.peek(words));
  Job& job = bench.sw.submit(ring, fields, name, doorbell);
  if (!fails_validation(job.expected)) script.advance(words);

  const pri::Model::Slot& slot = h.model.slot(fields.slot);
  Octets scalar;
  if (fields.opcode != pri::OP_ECDSA_VERIFY && known_curve)
    scalar = pri::words_octets(slot.data, 0, pri::curve_size(fields.curve).words);
  job.check = [&h, scalar](const Job& done) {
    std::string problem = openssl_disagrees(h, done, scalar);
    if (!problem.empty()) {
      h.defer_failure("openssl " + done.name, "job " + done.name + ": " + problem);
      return;
    }
    if (done.status == pri::ST_OK || done.status == pri::ST_SIG_INVALID ||
        done.status == pri::ST_X25519_ZERO)
      ++g_curve_checked;
  };
  return job;
}

unsigned curve_checked() { return g_curve_checked; }

void enable_error_irqs(Harness& h) {
  h.reg_write(reg::kIrqEnable, reg::kIrqJobFault | reg::kIrqKeyLoadError | reg::kIrqAlarm);
}

}  // namespace tb
