// =============================================================================
// pri_model.cpp : transaction-level reference model of Primrose-PKA
// =============================================================================

#include "pri_model.h"
#include "openssl_ptr.h"

#include <openssl/bn.h>

#include "pri_curve.h"

#include <algorithm>
#include <memory>
#include <stdexcept>

namespace pri {

namespace {

// =============================================================================
// BIGNUM helpers
// =============================================================================

Bn new_bn() {
  Bn bn(BN_new());
  if (!bn) throw std::runtime_error("BN_new failed");
  return bn;
}

void check(int ok, const char* what) {
  if (!ok) throw std::runtime_error(what);
}

uint64_t load_le64(const uint8_t* bytes) {
  uint64_t value = 0;
  for (int i = 7; i >= 0; --i) value = (value << 8) | bytes[i];
  return value;
}

void store_le64(uint8_t* bytes, uint64_t value) {
  for (int i = 0; i < 8; ++i) bytes[i] = uint8_t(value >> (8 * i));
}

// =============================================================================
// Operation table
// =============================================================================

struct OpInfo {
  bool supported = false;
  bool uses_slot = false;
  uint8_t key_type = KEY_NONE;
  unsigned inputs = 0;  // bit i set when in<i> is read
  bool result = false;
  bool uses_curve = false;
  unsigned size_min = 0;
  unsigned size_max = 0;
  unsigned entropy_words = 0;
  bool double_in1 = false;
};

OpInfo op_info(uint8_t opcode) {
  OpInfo info;
  switch (opcode) {
    case OP_RSA_PUB:
      info.supported = true;
      info.inputs = 0x7;
      info.result = true;
      info.size_min = 1024;
      info.size_max = 4096;
      break;
    case OP_MOD_MUL:
    case OP_MOD_EXP:
      info.supported = true;
      info.inputs = 0x7;
      info.result = true;
      info.size_min = 129;
      info.size_max = 4096;
      break;
    case OP_MOD_INV:
    case OP_MOD_RED:
      info.supported = true;
      info.inputs = 0x3;
      info.result = true;
      info.size_min = 129;
      info.size_max = 4096;
      info.double_in1 = (opcode == OP_MOD_RED);
      break;
    case OP_RSA_CRT:
    case OP_DH:
      info.supported = true;
      info.uses_slot = true;
      info.key_type = opcode == OP_RSA_CRT ? KEY_RSA_CRT : KEY_DH;
      info.inputs = 0x1;
      info.result = true;
      info.size_min = 1024;
      info.size_max = 4096;
      info.entropy_words = opcode == OP_RSA_CRT ? 2 : 1;
      break;
    default: break;
  }
  return info;
}

constexpr unsigned kMaxInputBytes = 512;
constexpr unsigned kWindowWords = 1024;
constexpr unsigned kFixedRegions = 8;
constexpr unsigned kWidthMin = 2;
constexpr unsigned kWidthMax = 6;
constexpr unsigned kBeatBytes = 16;

// =============================================================================
// Host reads
// =============================================================================

struct Operand {
  uint8_t status = ST_OK;
  Bn value;
  unsigned bits = 0;
};

Operand fetch_operand(const HostView& host, uint64_t addr, uint32_t length, unsigned field_bits) {
  Operand operand;
  operand.value = new_bn();

  uint32_t beats = (length + kBeatBytes - 1) / kBeatBytes;
  for (uint32_t beat = 0; beat < beats; ++beat) {
    if (host.read_error(addr + uint64_t(beat) * kBeatBytes)) {
      operand.status = ST_AXI_READ;
      return operand;
    }
  }

  std::vector<uint8_t> bytes(length);
  for (uint32_t i = 0; i < length; ++i) bytes[i] = host.read(addr + i);
  if (length)
    check(BN_bin2bn(bytes.data(), int(length), operand.value.get()) != nullptr, "BN_bin2bn");
  operand.bits = unsigned(BN_num_bits(operand.value.get()));
  if (operand.bits > field_bits) operand.status = ST_OPERAND_LONG;
  return operand;
}

// =============================================================================
// Private-key operations
// =============================================================================

// Slot component of `words` words from `offset`, least significant word first
Bn slot_value(const std::vector<uint64_t>& data, unsigned offset, unsigned words) {
  std::vector<uint8_t> bytes(8 * words);
  for (unsigned word = 0; word < words; ++word) {
    uint64_t value = offset + word < data.size() ? data[offset + word] : 0;
    for (unsigned byte = 0; byte < 8; ++byte)
      bytes[8 * (words - 1 - word) + 7 - byte] = uint8_t(value >> (8 * byte));
  }
  Bn bn = new_bn();
  check(BN_bin2bn(bytes.data(), int(bytes.size()), bn.get()) != nullptr, "BN_bin2bn");
  return bn;
}

struct Outcome {
  uint8_t status = ST_OK;
  const char* note = "ok";
};

// Blinded exponent k + r (m - 1) of a component of `words` words. It must be
// below 2^(64 words + 64) and so fit the ladder of 64 words + 65 steps.
Bn blind(const BIGNUM* exponent, const BIGNUM* modulus, uint64_t r, unsigned words,
         BN_CTX* ctx) {
  Bn multiple(BN_dup(modulus));
  Bn factor = new_bn();
  Bn blinded = new_bn();
  check(multiple != nullptr && BN_sub_word(multiple.get(), 1), "m - 1");
  check(BN_set_word(factor.get(), r), "r");
  check(BN_mul(multiple.get(), multiple.get(), factor.get(), ctx), "r (m - 1)");
  check(BN_add(blinded.get(), exponent, multiple.get()), "k + r (m - 1)");
  unsigned bits = unsigned(BN_num_bits(blinded.get()));
  unsigned steps = 64 * words + 65;
  if (bits > 64 * words + 64 || bits > steps)
    throw std::runtime_error("blinded exponent of " + std::to_string(bits) +
                             " bits does not fit its ladder of " + std::to_string(steps) +
                             " steps");
  return blinded;
}

uint64_t random_word(const std::vector<uint64_t>& words, unsigned index) {
  return index < words.size() ? words[index] : 0;
}

// Checks and arithmetic of RSA_CRT from the slot words and the job's random
// words. The result is the Garner recombination of the blinded exponentiations
// reduced modulo N, released only when s^e mod N = m.
Outcome rsa_crt(const std::vector<uint64_t>& key, unsigned size_bits, const BIGNUM* message,
                const std::vector<uint64_t>& random, BIGNUM* result) {
  unsigned sn = (size_bits + 63) / 64;
  unsigned sp = ((size_bits + 1) / 2 + 63) / 64;
  Bn p = slot_value(key, 0, sp);
  Bn q = slot_value(key, sp, sp);
  Bn dp = slot_value(key, 2 * sp, sp);
  Bn dq = slot_value(key, 3 * sp, sp);
  Bn qinv = slot_value(key, 4 * sp, sp);
  Bn n = slot_value(key, 5 * sp, sn);
  Bn e = slot_value(key, 5 * sp + sn, 1);

  if (BN_is_zero(p.get()) || BN_is_zero(q.get()) || BN_is_zero(n.get()))
    return {ST_ZERO_MODULUS, "p, q or N zero"};
  if (!BN_is_odd(p.get()) || !BN_is_odd(q.get()) || !BN_is_odd(n.get()))
    return {ST_EVEN_MODULUS, "p, q or N even"};
  if (unsigned(BN_num_bits(n.get())) != size_bits) return {ST_MODULUS_LENGTH, "N length"};
  if (BN_cmp(message, n.get()) >= 0) return {ST_OPERAND_RANGE, "m not below N"};
  if (BN_is_zero(dp.get()) || BN_is_zero(dq.get()) || BN_is_zero(e.get()))
    return {ST_ZERO_EXPONENT, "dp, dq or e zero"};

  Ctx ctx(BN_CTX_new());
  check(ctx != nullptr, "context allocation");
  Bn dp_blinded = blind(dp.get(), p.get(), random_word(random, 0), sp, ctx.get());
  Bn dq_blinded = blind(dq.get(), q.get(), random_word(random, 1), sp, ctx.get());
  Bn reduced = new_bn();
  Bn mp = new_bn();
  Bn mq = new_bn();
  check(BN_nnmod(reduced.get(), message, p.get(), ctx.get()), "m mod p");
  check(BN_mod_exp(mp.get(), reduced.get(), dp_blinded.get(), p.get(), ctx.get()), "m^dp' mod p");
  check(BN_nnmod(reduced.get(), message, q.get(), ctx.get()), "m mod q");
  check(BN_mod_exp(mq.get(), reduced.get(), dq_blinded.get(), q.get(), ctx.get()), "m^dq' mod q");

  Bn h = new_bn();
  check(BN_mod_sub(h.get(), mp.get(), mq.get(), p.get(), ctx.get()), "mp - mq");
  check(BN_mod_mul(h.get(), h.get(), qinv.get(), p.get(), ctx.get()), "qinv (mp - mq)");
  Bn s = new_bn();
  check(BN_mul(s.get(), h.get(), q.get(), ctx.get()), "q h");
  check(BN_add(s.get(), s.get(), mq.get()), "mq + q h");
  check(BN_nnmod(result, s.get(), n.get(), ctx.get()), "s mod N");

  Bn opened = new_bn();
  check(BN_mod_exp(opened.get(), result, e.get(), n.get(), ctx.get()), "s^e mod N");
  if (BN_cmp(opened.get(), message) != 0) return {ST_VERIFY_FAIL, "s^e differs from m"};
  return {};
}

Outcome dh(const std::vector<uint64_t>& key, unsigned size_bits, const BIGNUM* base,
           const std::vector<uint64_t>& random, BIGNUM* result) {
  unsigned sn = (size_bits + 63) / 64;
  Bn p = slot_value(key, 0, sn);
  Bn x = slot_value(key, sn, sn);

  if (BN_is_zero(p.get())) return {ST_ZERO_MODULUS, "p zero"};
  if (!BN_is_odd(p.get())) return {ST_EVEN_MODULUS, "p even"};
  if (unsigned(BN_num_bits(p.get())) != size_bits) return {ST_MODULUS_LENGTH, "p length"};
  if (BN_cmp(base, p.get()) >= 0) return {ST_OPERAND_RANGE, "g not below p"};
  if (BN_is_zero(x.get())) return {ST_ZERO_EXPONENT, "x zero"};

  Ctx ctx(BN_CTX_new());
  check(ctx != nullptr, "context allocation");
  Bn x_blinded = blind(x.get(), p.get(), random_word(random, 0), sn, ctx.get());
  check(BN_mod_exp(result, base, x_blinded.get(), p.get(), ctx.get()), "g^x' mod p");
  return {};
}

}  // namespace

// =============================================================================
// Codes
// =============================================================================

bool status_is_fault(uint8_t status) {
  return status >= 0x40 && status <= 0x7f;
}

const char* status_name(uint8_t status) {
  switch (status) {
    case ST_OK: return "OK";
    case ST_SIG_INVALID: return "SIG_INVALID";
    case ST_SIGN_RETRY: return "SIGN_RETRY";
    case ST_ZERO_MODULUS: return "ZERO_MODULUS";
    case ST_EVEN_MODULUS: return "EVEN_MODULUS";
    case ST_SIZE_RANGE: return "SIZE_RANGE";
    case ST_OPERAND_RANGE: return "OPERAND_RANGE";
    case ST_ZERO_EXPONENT: return "ZERO_EXPONENT";
    case ST_SCALAR_RANGE: return "SCALAR_RANGE";
    case ST_SIG_RANGE: return "SIG_RANGE";
    case ST_POINT_OFF_CURVE: return "POINT_OFF_CURVE";
    case ST_POINT_INFINITY: return "POINT_INFINITY";
    case ST_X25519_ZERO: return "X25519_ZERO";
    case ST_SLOT_EMPTY: return "SLOT_EMPTY";
    case ST_SLOT_UNGRANTED: return "SLOT_UNGRANTED";
    case ST_SLOT_TYPE: return "SLOT_TYPE";
    case ST_RESERVED_BITS: return "RESERVED_BITS";
    case ST_BAD_OPCODE: return "BAD_OPCODE";
    case ST_MISALIGNED: return "MISALIGNED";
    case ST_OPERAND_LONG: return "OPERAND_LONG";
    case ST_RESULT_LENGTH: return "RESULT_LENGTH";
    case ST_MODULUS_LENGTH: return "MODULUS_LENGTH";
    case ST_NOT_INVERTIBLE: return "NOT_INVERTIBLE";
    case ST_BAD_CURVE: return "BAD_CURVE";
    case ST_AXI_READ: return "AXI_READ";
    case ST_AXI_WRITE: return "AXI_WRITE";
    case ST_OPMEM_PARITY: return "OPMEM_PARITY";
    case ST_KEY_PARITY: return "KEY_PARITY";
    case ST_ENTROPY: return "ENTROPY";
    case ST_ABORTED: return "ABORTED";
    case ST_WATCHDOG: return "WATCHDOG";
    case ST_VERIFY_FAIL: return "VERIFY_FAIL";
    case ST_RESULT_RANGE: return "RESULT_RANGE";
    case ST_CURVE_RECHECK: return "CURVE_RECHECK";
    case ST_STATE_MISMATCH: return "STATE_MISMATCH";
    case ST_SLOT_OWNER: return "SLOT_OWNER";
    case ST_WINDOW_ADDR: return "WINDOW_ADDR";
    case ST_SECRET_TAG: return "SECRET_TAG";
    default: return "UNKNOWN";
  }
}

// =============================================================================
// Host memory helper
// =============================================================================

uint8_t MemoryHost::read(uint64_t addr) const {
  auto found = bytes_.find(addr);
  return found == bytes_.end() ? 0 : found->second;
}

bool MemoryHost::read_error(uint64_t addr) const {
  uint64_t beat = addr & ~uint64_t(kBeatBytes - 1);
  for (const Range& range : read_errors_)
    if (beat <= range.last && beat + kBeatBytes - 1 >= range.first) return true;
  return false;
}

bool MemoryHost::write_error(uint64_t addr) const {
  uint64_t beat = addr & ~uint64_t(kBeatBytes - 1);
  for (const Range& range : write_errors_)
    if (beat <= range.last && beat + kBeatBytes - 1 >= range.first) return true;
  return false;
}

void MemoryHost::write(uint64_t addr, const std::vector<uint8_t>& bytes) {
  for (size_t i = 0; i < bytes.size(); ++i) bytes_[addr + i] = bytes[i];
}

void MemoryHost::add_read_error(uint64_t addr, uint64_t length) {
  if (length) read_errors_.push_back({addr, addr + length - 1});
}

void MemoryHost::add_write_error(uint64_t addr, uint64_t length) {
  if (length) write_errors_.push_back({addr, addr + length - 1});
}

void MemoryHost::clear() {
  bytes_.clear();
  read_errors_.clear();
  write_errors_.clear();
}

// =============================================================================
// Descriptor layout
// =============================================================================

std::array<uint8_t, 64> Model::encode(const Descriptor& fields) {
  std::array<uint8_t, 64> desc{};
  uint64_t word0 = uint64_t(fields.opcode) | (uint64_t(fields.slot & 0xf) << 8) |
                   (uint64_t(fields.curve & 0xf) << 12) |
                   (uint64_t(fields.size_bits & 0x1fff) << 16) |
                   (uint64_t(fields.reserved0 & 0x7) << 29) | (uint64_t(fields.tag) << 32);
  store_le64(&desc[0], word0);
  store_le64(&desc[8], fields.in0_addr);
  store_le64(&desc[16], uint64_t(fields.in0_len) | (uint64_t(fields.in1_len) << 32));
  store_le64(&desc[24], fields.in1_addr);
  store_le64(&desc[32], fields.in2_addr);
  store_le64(&desc[40], uint64_t(fields.in2_len) | (uint64_t(fields.result_len) << 32));
  store_le64(&desc[48], fields.result_addr);
  store_le64(&desc[56], fields.reserved7);
  return desc;
}

Descriptor Model::decode(const uint8_t desc[64]) {
  Descriptor fields;
  uint64_t word0 = load_le64(&desc[0]);
  fields.opcode = uint8_t(word0);
  fields.slot = uint8_t((word0 >> 8) & 0xf);
  fields.curve = uint8_t((word0 >> 12) & 0xf);
  fields.size_bits = uint16_t((word0 >> 16) & 0x1fff);
  fields.reserved0 = uint8_t((word0 >> 29) & 0x7);
  fields.tag = uint32_t(word0 >> 32);
  fields.in0_addr = load_le64(&desc[8]);
  uint64_t word2 = load_le64(&desc[16]);
  fields.in0_len = uint32_t(word2);
  fields.in1_len = uint32_t(word2 >> 32);
  fields.in1_addr = load_le64(&desc[24]);
  fields.in2_addr = load_le64(&desc[32]);
  uint64_t word5 = load_le64(&desc[40]);
  fields.in2_len = uint32_t(word5);
  fields.result_len = uint32_t(word5 >> 32);
  fields.result_addr = load_le64(&desc[48]);
  fields.reserved7 = load_le64(&desc[56]);
  return fields;
}

// =============================================================================
// Sizes and widths
// =============================================================================

unsigned Model::words_of(unsigned size_bits) {
  unsigned words = (size_bits + 63) / 64;
  return words < 3 ? 3 : words;
}

unsigned Model::max_width(unsigned words) {
  unsigned padded = (words + 3) & ~3u;
  unsigned width = kWidthMin;
  for (unsigned candidate = kWidthMin; candidate <= kWidthMax; ++candidate)
    if ((kFixedRegions + (1u << (candidate - 1))) * padded <= kWindowWords) width = candidate;
  return width;
}

unsigned Model::effective_width(uint16_t size_bits) const {
  unsigned width = std::min(std::max(width_, kWidthMin), kWidthMax);
  return std::min(width, max_width(words_of(size_bits)));
}

// Rows of the exponent-length table (interface specification, section 7.4)
unsigned Model::exponent_width(unsigned exponent_bits) {
  if (exponent_bits <= 23) return 2;
  if (exponent_bits <= 79) return 3;
  if (exponent_bits <= 239) return 4;
  if (exponent_bits <= 671) return 5;
  return 6;
}

unsigned Model::job_width(uint16_t size_bits, unsigned exponent_bits) const {
  return std::min(effective_width(size_bits), exponent_width(exponent_bits));
}

unsigned Model::scanned_bits(uint8_t opcode, const std::vector<uint8_t>& n,
                             const std::vector<uint8_t>& e) {
  const std::vector<uint8_t>& source = opcode == OP_MOD_INV ? n : e;
  Bn value = new_bn();
  if (!source.empty())
    check(BN_bin2bn(source.data(), int(source.size()), value.get()) != nullptr, "BN_bin2bn");
  if (opcode == OP_MOD_INV && !BN_is_zero(value.get()))
    check(BN_sub_word(value.get(), 2) == 1, "BN_sub_word");
  return BN_is_negative(value.get()) ? 0 : unsigned(BN_num_bits(value.get()));
}

// =============================================================================
// Registers and key slots
// =============================================================================

void Model::reset() {
  width_ = 6;
  watchdog_ = 0;
  grant_.fill(0);
  for (Slot& slot : slots_) slot = Slot();
}

void Model::write_reg(uint32_t addr, uint32_t data) {
  addr &= 0xffc;
  if (addr == 0x018) {
    watchdog_ = data;
  } else if (addr == 0x01c) {
    width_ = data & 0x7;
  } else if (addr == 0x024) {
    for (unsigned slot = 0; slot < kNumSlots; ++slot)
      if (data & (1u << slot)) slots_[slot] = Slot();
  } else if (addr >= 0x040 && addr < 0x080) {
    grant_[(addr - 0x040) / 4] = uint8_t(data);
  }
}

uint16_t Model::slot_status() const {
  uint16_t status = 0;
  for (unsigned slot = 0; slot < kNumSlots; ++slot)
    if (slots_[slot].loaded) status |= uint16_t(1u << slot);
  return status;
}

unsigned Model::key_words(uint8_t key_type, uint16_t size_bits, uint8_t curve) {
  unsigned sn = (size_bits + 63u) / 64;
  unsigned sp = ((size_bits + 1u) / 2 + 63) / 64;
  switch (key_type) {
    case KEY_RSA_CRT:
      if (curve != 0 || size_bits < 1024 || size_bits > 4096) return 0;
      return 5 * sp + sn + 1;
    case KEY_DH:
      if (curve != 0 || size_bits < 1024 || size_bits > 4096) return 0;
      return 2 * sn;
    case KEY_ECC:
      if (size_bits != 0) return 0;
      if (curve == 0) return 4;
      if (curve == 1) return 6;
      if (curve == 2) return 9;
      return 0;
    case KEY_X25519:
      if (size_bits != 0 || curve != 3) return 0;
      return 4;
    default: return 0;
  }
}

bool Model::key_load(unsigned slot_index, const std::vector<uint64_t>& beats) {
  Slot& slot = slots_[slot_index & 15];
  slot = Slot();
  if (beats.empty()) return false;

  uint64_t header = beats[0];
  uint8_t key_type = uint8_t(header);
  uint16_t size_bits = uint16_t((header >> 8) & 0x1fff);
  unsigned reserved21 = unsigned((header >> 21) & 0x7);
  uint8_t curve = uint8_t((header >> 24) & 0xf);
  unsigned reserved28 = unsigned((header >> 28) & 0xf);
  unsigned words = unsigned((header >> 32) & 0xff);
  uint64_t reserved40 = header >> 40;

  unsigned expected = key_words(key_type, size_bits, curve);
  bool valid = expected != 0 && reserved21 == 0 && reserved28 == 0 && reserved40 == 0 &&
               words == expected && beats.size() - 1 == words;
  if (!valid) return false;

  slot.loaded = true;
  slot.key_type = key_type;
  slot.size_bits = size_bits;
  slot.curve = curve;
  slot.data.assign(beats.begin() + 1, beats.end());
  return true;
}

// =============================================================================
// Completion prediction
// =============================================================================

Expected Model::predict_desc_read_error(unsigned ring, uint16_t index) {
  Expected expected;
  expected.status = ST_AXI_READ;
  expected.ring = uint8_t(ring);
  expected.index = index;
  expected.fault = true;
  expected.note = "descriptor read";
  return expected;
}

Expected Model::predict_cancelled(unsigned ring, uint16_t index, const uint8_t desc[64],
                                  uint8_t status) {
  Descriptor fields = decode(desc);
  Expected expected;
  expected.status = status;
  expected.ring = uint8_t(ring);
  expected.index = index;
  expected.tag = fields.tag;
  expected.result_addr = fields.result_addr;
  expected.fault = status_is_fault(status);
  expected.note = "cancelled";
  return expected;
}

Expected Model::predict(unsigned ring, uint16_t index, const uint8_t desc[64],
                        const HostView& host) const {
  Descriptor fields = decode(desc);
  if (is_curve_opcode(fields.opcode)) return predict_curve(*this, ring, index, fields, host);
  OpInfo info = op_info(fields.opcode);

  Expected expected;
  expected.ring = uint8_t(ring);
  expected.index = index;
  expected.tag = fields.tag;
  expected.result_addr = fields.result_addr;
  expected.result_bytes = (fields.size_bits + 7u) / 8;

  auto finish = [&](uint8_t status, const char* note) {
    expected.status = status;
    expected.fault = status_is_fault(status);
    expected.note = note;
    return expected;
  };

  const uint64_t in_addr[3] = {fields.in0_addr, fields.in1_addr, fields.in2_addr};
  const uint32_t in_len[3] = {fields.in0_len, fields.in1_len, fields.in2_len};

  // Validation
  bool reserved = fields.reserved0 != 0 || fields.reserved7 != 0;
  if (info.supported) {
    if (!info.uses_slot && fields.slot != 0) reserved = true;
    if (!info.uses_curve && fields.curve != 0) reserved = true;
    for (unsigned i = 0; i < 3; ++i)
      if (!(info.inputs & (1u << i)) && (in_addr[i] != 0 || in_len[i] != 0)) reserved = true;
    if (!info.result && (fields.result_addr != 0 || fields.result_len != 0)) reserved = true;
  }
  if (reserved) return finish(ST_RESERVED_BITS, "reserved bits");

  if (!info.supported) return finish(ST_BAD_OPCODE, "opcode");

  bool curve_ok = fields.opcode == OP_X25519 ? fields.curve == 3 : fields.curve <= 2;
  if (info.uses_curve && !curve_ok) return finish(ST_BAD_CURVE, "curve");

  if (fields.size_bits < info.size_min || fields.size_bits > info.size_max)
    return finish(ST_SIZE_RANGE, "size range");

  bool misaligned = info.result && (fields.result_addr & 0xf) != 0;
  for (unsigned i = 0; i < 3; ++i)
    if ((info.inputs & (1u << i)) && (in_addr[i] & 0xf) != 0) misaligned = true;
  if (misaligned) return finish(ST_MISALIGNED, "alignment");

  for (unsigned i = 0; i < 3; ++i) {
    if (!(info.inputs & (1u << i))) continue;
    uint32_t limit = (i == 1 && info.double_in1) ? 2 * kMaxInputBytes : kMaxInputBytes;
    if (in_len[i] > limit) return finish(ST_OPERAND_LONG, "input length");
  }

  if (info.result && fields.result_len < expected.result_bytes)
    return finish(ST_RESULT_LENGTH, "result length");

  if (info.uses_slot) {
    const Slot& slot = slots_[fields.slot & 15];
    if (!slot.loaded) return finish(ST_SLOT_EMPTY, "slot empty");
    if (!(grant_[fields.slot & 15] & (1u << (ring & 7))))
      return finish(ST_SLOT_UNGRANTED, "slot grant");
    bool type_ok = slot.key_type == info.key_type;
    if (info.uses_curve)
      type_ok = type_ok && slot.curve == fields.curve;
    else
      type_ok = type_ok && slot.size_bits == fields.size_bits;
    if (!type_ok) return finish(ST_SLOT_TYPE, "slot type");
  }

  // Load
  Operand operand[3];
  for (unsigned i = 0; i < 3; ++i) {
    operand[i].value = new_bn();
    if (!(info.inputs & (1u << i))) continue;
    unsigned field_bits = (i == 1 && info.double_in1) ? 2u * fields.size_bits : fields.size_bits;
    operand[i] = fetch_operand(host, in_addr[i], in_len[i], field_bits);
  }
  for (unsigned i = 0; i < 3; ++i)
    if (operand[i].status != ST_OK)
      return finish(operand[i].status, i == 0 ? "load in0" : i == 1 ? "load in1" : "load in2");

  // Random words
  if (info.entropy_words && entropy_fail_) return finish(ST_ENTROPY, "random word health");

  // Private-key operations on the slot's copy
  Bn value = new_bn();
  if (info.uses_slot) {
    const Slot& slot = slots_[fields.slot & 15];
    Outcome outcome = fields.opcode == OP_RSA_CRT
                          ? rsa_crt(slot.data, fields.size_bits, operand[0].value.get(),
                                    random_words_, value.get())
                          : dh(slot.data, fields.size_bits, operand[0].value.get(), random_words_,
                               value.get());
    if (outcome.status != ST_OK) return finish(outcome.status, outcome.note);
    return store(expected, fields, value.get(), host);
  }

  // Compute input checks
  const BIGNUM* modulus = operand[0].value.get();
  const BIGNUM* first = operand[1].value.get();
  const BIGNUM* second = operand[2].value.get();
  uint8_t opcode = fields.opcode;

  if (BN_is_zero(modulus)) return finish(ST_ZERO_MODULUS, "modulus zero");
  if (!BN_is_odd(modulus)) return finish(ST_EVEN_MODULUS, "modulus even");
  if (operand[0].bits != fields.size_bits) return finish(ST_MODULUS_LENGTH, "modulus length");

  bool out_of_range = false;
  if (opcode == OP_RSA_PUB || opcode == OP_MOD_EXP || opcode == OP_MOD_INV)
    out_of_range = BN_cmp(first, modulus) >= 0;
  if (opcode == OP_MOD_MUL)
    out_of_range = BN_cmp(first, modulus) >= 0 || BN_cmp(second, modulus) >= 0;
  if (out_of_range) return finish(ST_OPERAND_RANGE, "operand range");

  if ((opcode == OP_RSA_PUB || opcode == OP_MOD_EXP) && BN_is_zero(second))
    return finish(ST_ZERO_EXPONENT, "exponent zero");

  if (opcode == OP_MOD_INV && BN_is_zero(first))
    return finish(ST_NOT_INVERTIBLE, "inverse of zero");

  // Arithmetic in the Montgomery domain, as the engine does it
  Ctx ctx(BN_CTX_new());
  Mont mont(BN_MONT_CTX_new());
  check(ctx && mont, "context allocation");
  check(BN_MONT_CTX_set(mont.get(), modulus, ctx.get()), "BN_MONT_CTX_set");

  switch (opcode) {
    case OP_RSA_PUB:
    case OP_MOD_EXP:
      check(BN_mod_exp_mont(value.get(), first, second, modulus, ctx.get(), mont.get()),
            "BN_mod_exp_mont");
      break;
    case OP_MOD_MUL: {
      Bn first_mont = new_bn();
      Bn second_mont = new_bn();
      check(BN_to_montgomery(first_mont.get(), first, mont.get(), ctx.get()), "to_montgomery");
      check(BN_to_montgomery(second_mont.get(), second, mont.get(), ctx.get()), "to_montgomery");
      check(BN_mod_mul_montgomery(value.get(), first_mont.get(), second_mont.get(), mont.get(),
                                  ctx.get()),
            "mul_montgomery");
      check(BN_from_montgomery(value.get(), value.get(), mont.get(), ctx.get()), "from_montgomery");
      break;
    }
    case OP_MOD_INV: {
      Bn exponent(BN_dup(modulus));
      check(exponent != nullptr && BN_sub_word(exponent.get(), 2), "N - 2");
      check(BN_mod_exp_mont(value.get(), first, exponent.get(), modulus, ctx.get(), mont.get()),
            "BN_mod_exp_mont");
      break;
    }
    case OP_MOD_RED: check(BN_nnmod(value.get(), first, modulus, ctx.get()), "BN_nnmod"); break;
    default: return finish(ST_BAD_OPCODE, "opcode");
  }

  return store(expected, fields, value.get(), host);
}

Expected Model::store(Expected expected, const Descriptor& fields, const BIGNUM* value,
                      const HostView& host) {
  uint32_t beats = (expected.result_bytes + kBeatBytes - 1) / kBeatBytes;
  for (uint32_t beat = 0; beat < beats; ++beat) {
    if (host.write_error(fields.result_addr + uint64_t(beat) * kBeatBytes)) {
      expected.result_zeroed = true;
      expected.status = ST_AXI_WRITE;
      expected.fault = true;
      expected.note = "result write";
      return expected;
    }
  }

  expected.result.assign(expected.result_bytes, 0);
  check(BN_bn2binpad(value, expected.result.data(), int(expected.result_bytes)) ==
            int(expected.result_bytes),
        "BN_bn2binpad");
  expected.result_written = true;
  expected.status = ST_OK;
  expected.fault = false;
  expected.note = "ok";
  return expected;
}

}  // namespace pri
