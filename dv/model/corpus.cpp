// =============================================================================
// corpus.cpp : seeded corpus of malformed descriptors and operands
// =============================================================================

#include "corpus.h"

#include <openssl/bn.h>

#include <algorithm>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>

namespace pri {

namespace {

using Bytes = std::vector<uint8_t>;

constexpr uint64_t kInputOffset[3] = {0x0000, 0x2000, 0x4000};
constexpr uint64_t kResultOffset = 0x6000;
constexpr uint32_t kInputLimit = 512;

// =============================================================================
// Random big-endian values
// =============================================================================

class Source {
 public:
  explicit Source(uint64_t seed) : engine_(seed) {}

  uint64_t word() { return engine_(); }
  unsigned below(unsigned limit) { return limit ? unsigned(engine_() % limit) : 0; }
  unsigned range(unsigned low, unsigned high) { return low + below(high - low + 1); }
  bool chance(unsigned percent) { return below(100) < percent; }

  // Value of exactly `bits` significant bits, minimal length
  Bytes value(unsigned bits, bool odd) {
    if (bits == 0) return {};
    unsigned length = (bits + 7) / 8;
    Bytes bytes(length);
    for (auto& byte : bytes) byte = uint8_t(engine_());
    unsigned spare = length * 8 - bits;
    bytes[0] &= uint8_t(0xff >> spare);
    bytes[0] |= uint8_t(0x80 >> spare);
    if (odd) bytes[length - 1] |= 1;
    return bytes;
  }

  // Nonzero value of 1 to `bits` significant bits
  Bytes value_up_to(unsigned bits) { return value(range(1, bits), false); }

 private:
  std::mt19937_64 engine_;
};

unsigned bit_length(const Bytes& bytes) {
  for (size_t i = 0; i < bytes.size(); ++i) {
    if (bytes[i] == 0) continue;
    unsigned top = 8;
    while (!(bytes[i] & (1u << (top - 1)))) --top;
    return unsigned((bytes.size() - i - 1) * 8 + top);
  }
  return 0;
}

Bytes pad_to(const Bytes& value, size_t length) {
  if (value.size() >= length) return value;
  Bytes padded(length - value.size(), 0);
  padded.insert(padded.end(), value.begin(), value.end());
  return padded;
}

// value + addend, growing by a byte on carry out
Bytes add_small(const Bytes& value, unsigned addend) {
  Bytes sum = value;
  unsigned carry = addend;
  for (size_t i = sum.size(); i-- > 0 && carry;) {
    unsigned total = sum[i] + (carry & 0xff);
    sum[i] = uint8_t(total);
    carry = (carry >> 8) + (total >> 8);
  }
  while (carry) {
    sum.insert(sum.begin(), uint8_t(carry));
    carry >>= 8;
  }
  return sum;
}

// =============================================================================
// Draft job
// =============================================================================

struct Draft {
  Descriptor fields;
  Bytes input[3];
  Bytes key_modulus;  // N or the DH prime of the slot a private-key job uses
  std::vector<HostErrorRange> read_errors;
  std::vector<HostErrorRange> write_errors;
};

bool is_private(uint8_t opcode) { return opcode == OP_RSA_CRT || opcode == OP_DH; }

bool reads_input(uint8_t opcode, unsigned input) {
  if (input == 0) return true;
  if (is_private(opcode)) return false;
  if (input == 1) return true;
  return opcode == OP_RSA_PUB || opcode == OP_MOD_MUL || opcode == OP_MOD_EXP;
}

unsigned size_min(uint8_t opcode) {
  return opcode == OP_RSA_PUB || is_private(opcode) ? 1024 : 129;
}

uint32_t input_limit(uint8_t opcode, unsigned input) {
  return (opcode == OP_MOD_RED && input == 1) ? 2 * kInputLimit : kInputLimit;
}

unsigned field_bits(const Draft& draft, unsigned input) {
  unsigned size = draft.fields.size_bits;
  return (draft.fields.opcode == OP_MOD_RED && input == 1) ? 2 * size : size;
}

void set_input(Draft& draft, unsigned input, const Bytes& bytes) {
  draft.input[input] = bytes;
  uint32_t length = uint32_t(bytes.size());
  if (input == 0) draft.fields.in0_len = length;
  if (input == 1) draft.fields.in1_len = length;
  if (input == 2) draft.fields.in2_len = length;
}

uint64_t& input_addr(Draft& draft, unsigned input) {
  return input == 0   ? draft.fields.in0_addr
         : input == 1 ? draft.fields.in1_addr
                      : draft.fields.in2_addr;
}

uint32_t& input_len(Draft& draft, unsigned input) {
  return input == 0   ? draft.fields.in0_len
         : input == 1 ? draft.fields.in1_len
                      : draft.fields.in2_len;
}

// Some leading zero bytes, within the input's length limit
Bytes with_padding(Source& source, const Bytes& value, uint32_t limit) {
  if (value.size() >= limit || !source.chance(30)) return value;
  size_t room = limit - value.size();
  size_t extra = source.chance(20) ? room : source.below(unsigned(std::min<size_t>(room, 40)) + 1);
  return pad_to(value, value.size() + extra);
}

unsigned draw_size(Source& source, uint8_t opcode, unsigned size_max) {
  unsigned low = size_min(opcode);
  unsigned high = std::max(low, size_max);
  unsigned pick = source.below(100);
  if (pick < 60) return source.range(low, std::min(high, std::max(low, 1024u)));
  if (pick < 85) return source.range(low, std::min(high, std::max(low, 2048u)));
  return source.range(low, high);
}

// Key slots of the private-key cases, loaded before the corpus runs
struct SlotPlan {
  Bytes rsa_n;
  Bytes dh_p;
};
const SlotPlan* g_plan = nullptr;

Draft base_job(Source& source, uint64_t area, const std::vector<uint8_t>& opcodes,
               unsigned size_max) {
  Draft draft;
  Descriptor& fields = draft.fields;
  fields.opcode = opcodes[source.below(unsigned(opcodes.size()))];
  fields.size_bits = uint16_t(draw_size(source, fields.opcode, size_max));
  if (is_private(fields.opcode)) fields.size_bits = uint16_t(kCorpusKeyBits);
  fields.tag = uint32_t(source.word());

  for (unsigned input = 0; input < 3; ++input) {
    if (!reads_input(fields.opcode, input)) continue;
    input_addr(draft, input) = area + kInputOffset[input] + 16 * source.below(256);
  }
  unsigned result_bytes = (fields.size_bits + 7u) / 8;
  fields.result_addr = area + kResultOffset + 16 * source.below(256);
  fields.result_len = result_bytes + (source.chance(30) ? source.below(64) : 0);

  unsigned size = fields.size_bits;
  if (is_private(fields.opcode)) {
    bool rsa = fields.opcode == OP_RSA_CRT;
    fields.slot = uint8_t(rsa ? kSlotRsa : kSlotDh);
    draft.key_modulus = rsa ? g_plan->rsa_n : g_plan->dh_p;
    unsigned bits = source.range(1, size - 1);
    set_input(draft, 0, with_padding(source, source.value(bits, false), kInputLimit));
    return draft;
  }
  Bytes modulus = source.value(size, true);
  set_input(draft, 0, with_padding(source, modulus, kInputLimit));

  switch (fields.opcode) {
    case OP_MOD_RED:
      set_input(draft, 1, with_padding(source, source.value_up_to(2 * size), 2 * kInputLimit));
      break;
    case OP_RSA_PUB:
    case OP_MOD_EXP: {
      unsigned exponent_bits = source.chance(50) ? source.range(1, 64) : source.range(1, size);
      set_input(draft, 1, with_padding(source, source.value_up_to(size - 1), kInputLimit));
      set_input(draft, 2, with_padding(source, source.value(exponent_bits, false), kInputLimit));
      break;
    }
    default:
      set_input(draft, 1, with_padding(source, source.value_up_to(size - 1), kInputLimit));
      if (fields.opcode == OP_MOD_MUL)
        set_input(draft, 2, with_padding(source, source.value_up_to(size - 1), kInputLimit));
      break;
  }
  return draft;
}

// =============================================================================
// Defect classes
// =============================================================================

using Defect = std::function<bool(Draft&, Source&)>;

struct DefectClass {
  const char* name;
  uint8_t status;
  std::vector<uint8_t> opcodes;  // base opcodes the class needs
  Defect apply;
};

const std::vector<uint8_t> kAllOps = {OP_RSA_PUB, OP_MOD_MUL, OP_MOD_EXP, OP_MOD_INV, OP_MOD_RED};
const std::vector<uint8_t> kGenericOps = {OP_RSA_PUB, OP_MOD_MUL, OP_MOD_EXP, OP_MOD_INV,
                                          OP_MOD_RED, OP_RSA_CRT, OP_DH};
const std::vector<uint8_t> kPrivateOps = {OP_RSA_CRT, OP_DH};
const std::vector<uint8_t> kCrtOps = {OP_RSA_CRT};
const std::vector<uint8_t> kRangeOps = {OP_RSA_PUB, OP_MOD_MUL, OP_MOD_EXP, OP_MOD_INV};
const std::vector<uint8_t> kExpOps = {OP_RSA_PUB, OP_MOD_EXP};
const std::vector<uint8_t> kInvOps = {OP_MOD_INV};
const std::vector<uint8_t> kComputeOps = {OP_MOD_MUL, OP_MOD_EXP, OP_MOD_INV, OP_MOD_RED};

unsigned pick_input(Source& source, const Draft& draft) {
  for (;;) {
    unsigned input = source.below(3);
    if (reads_input(draft.fields.opcode, input)) return input;
  }
}

// Size-dependent defects stay away from drafts whose size is already broken
bool size_valid(const Draft& draft) {
  return draft.fields.size_bits >= 129 && draft.fields.size_bits <= 4096;
}

Bytes zero_value(Source& source) {
  return source.chance(50) ? Bytes{} : Bytes(source.range(1, kInputLimit), 0);
}

const std::vector<DefectClass>& defect_classes() {
  static const std::vector<DefectClass> classes = {
      {"reserved-word0", ST_RESERVED_BITS, kGenericOps,
       [](Draft& draft, Source& source) {
         draft.fields.reserved0 = uint8_t(source.range(1, 7));
         return true;
       }},
      {"reserved-word7", ST_RESERVED_BITS, kGenericOps,
       [](Draft& draft, Source& source) {
         draft.fields.reserved7 =
             source.chance(50) ? (1ull << source.below(64)) : (source.word() | 1);
         return true;
       }},
      {"reserved-slot", ST_RESERVED_BITS, kAllOps,
       [](Draft& draft, Source& source) {
         draft.fields.slot = uint8_t(source.range(1, 15));
         return true;
       }},
      {"reserved-unused-input", ST_RESERVED_BITS, kGenericOps,
       [](Draft& draft, Source& source) {
         if (is_private(draft.fields.opcode)) {
           unsigned pick = source.below(3);
           if (pick == 0) draft.fields.in1_len = source.range(1, 600);
           if (pick == 1) draft.fields.in1_addr = 0x10ull << source.below(40);
           if (pick == 2) draft.fields.in2_len = source.range(1, 600);
         } else if (reads_input(draft.fields.opcode, 2)) {
           // A two-input opcode over a three-input descriptor
           draft.fields.opcode = source.chance(50) ? OP_MOD_INV : OP_MOD_RED;
           if (draft.fields.size_bits < 129) draft.fields.size_bits = 129;
         } else if (source.chance(50)) {
           draft.fields.in2_addr = 0x10ull << source.below(40);
         } else {
           draft.fields.in2_len = source.range(1, 600);
         }
         return true;
       }},
      {"bad-opcode", ST_BAD_OPCODE, kGenericOps,
       [](Draft& draft, Source& source) {
         static const uint8_t curve_ops[] = {OP_ECDSA_SIGN, OP_ECDSA_VERIFY, OP_ECDH, OP_X25519};
         uint8_t opcode;
         do {
           opcode = uint8_t(source.word());
         } while (std::find(kAllOps.begin(), kAllOps.end(), opcode) != kAllOps.end() ||
                  opcode == OP_RSA_CRT || opcode == OP_DH ||
                  std::find(std::begin(curve_ops), std::end(curve_ops), opcode) !=
                      std::end(curve_ops));
         draft.fields.opcode = opcode;
         return true;
       }},
      {"reserved-curve", ST_RESERVED_BITS, kGenericOps,
       [](Draft& draft, Source& source) {
         draft.fields.curve = uint8_t(source.range(1, 15));
         return true;
       }},
      {"size-range", ST_SIZE_RANGE, kGenericOps,
       [](Draft& draft, Source& source) {
         unsigned low = size_min(draft.fields.opcode);
         draft.fields.size_bits =
             uint16_t(source.chance(50) ? source.below(low) : source.range(4097, 8191));
         return true;
       }},
      {"misaligned", ST_MISALIGNED, kGenericOps,
       [](Draft& draft, Source& source) {
         unsigned offset = source.range(1, 15);
         if (source.chance(25)) {
           draft.fields.result_addr += offset;
         } else {
           input_addr(draft, pick_input(source, draft)) += offset;
         }
         return true;
       }},
      {"length-long", ST_OPERAND_LONG, kGenericOps,
       [](Draft& draft, Source& source) {
         unsigned input = pick_input(source, draft);
         uint32_t limit = input_limit(draft.fields.opcode, input);
         uint32_t length =
             source.chance(70) ? limit + source.range(1, 64) : uint32_t(source.word());
         if (length <= limit) length = limit + 1;
         // The value still fits, so only the length check can fire
         input_len(draft, input) = length;
         draft.input[input] = pad_to(draft.input[input], std::min<uint32_t>(length, 2 * limit));
         return true;
       }},
      {"value-long", ST_OPERAND_LONG, kGenericOps,
       [](Draft& draft, Source& source) {
         if (!size_valid(draft)) return false;
         unsigned input = pick_input(source, draft);
         unsigned field = field_bits(draft, input);
         unsigned room = input_limit(draft.fields.opcode, input) * 8;
         if (field >= room) return false;
         set_input(draft, input,
                   source.value(source.range(field + 1, std::min(room, field + 80)), true));
         return true;
       }},
      {"result-length", ST_RESULT_LENGTH, kGenericOps,
       [](Draft& draft, Source& source) {
         draft.fields.result_len = source.below((draft.fields.size_bits + 7u) / 8);
         return true;
       }},
      {"read-error", ST_AXI_READ, kGenericOps,
       [](Draft& draft, Source& source) {
         unsigned input = pick_input(source, draft);
         uint32_t length = input_len(draft, input);
         if (length == 0) return false;
         uint64_t addr = input_addr(draft, input) + source.below(length);
         draft.read_errors.push_back({addr, source.range(1, 48)});
         return true;
       }},
      {"zero-modulus", ST_ZERO_MODULUS, kAllOps,
       [](Draft& draft, Source& source) {
         set_input(draft, 0, zero_value(source));
         return true;
       }},
      {"even-modulus", ST_EVEN_MODULUS, kAllOps,
       [](Draft& draft, Source& source) {
         if (!size_valid(draft)) return false;
         Bytes modulus = source.value(draft.fields.size_bits, false);
         modulus.back() &= 0xfe;
         if (source.chance(20))
           modulus = source.value(source.range(2, draft.fields.size_bits), false);
         if (bit_length(modulus) == 0) modulus = {2};
         modulus.back() &= 0xfe;
         if (bit_length(modulus) == 0) modulus = {2};
         set_input(draft, 0, with_padding(source, modulus, kInputLimit));
         return true;
       }},
      {"modulus-length", ST_MODULUS_LENGTH, kAllOps,
       [](Draft& draft, Source& source) {
         if (!size_valid(draft)) return false;
         unsigned bits = source.chance(70) ? draft.fields.size_bits - source.range(1, 8)
                                           : source.range(1, draft.fields.size_bits - 1);
         set_input(draft, 0, pad_to(source.value(bits, true), (draft.fields.size_bits + 7u) / 8));
         return true;
       }},
      {"operand-range", ST_OPERAND_RANGE, kRangeOps,
       [](Draft& draft, Source& source) {
         if (!size_valid(draft)) return false;
         unsigned size = draft.fields.size_bits;
         auto draw = [&]() {
           Bytes modulus = draft.input[0];
           unsigned pick = source.below(3);
           if (pick == 1) {
             Bytes ones((size + 7) / 8, 0xff);
             ones[0] = uint8_t(0xff >> (ones.size() * 8 - size));
             return ones;
           }
           if (pick == 2) {
             Bytes above = add_small(modulus, source.range(1, 1000));
             if (bit_length(above) <= size) return above;
           }
           return modulus;
         };
         unsigned which = draft.fields.opcode == OP_MOD_MUL ? source.below(3) : 0;
         if (which == 0 || which == 2) set_input(draft, 1, draw());
         if (which == 1 || which == 2) set_input(draft, 2, draw());
         return true;
       }},
      {"zero-exponent", ST_ZERO_EXPONENT, kExpOps,
       [](Draft& draft, Source& source) {
         set_input(draft, 2, zero_value(source));
         return true;
       }},
      {"not-invertible", ST_NOT_INVERTIBLE, kInvOps,
       [](Draft& draft, Source& source) {
         set_input(draft, 1, zero_value(source));
         return true;
       }},
      {"slot-empty", ST_SLOT_EMPTY, kPrivateOps,
       [](Draft& draft, Source&) {
         draft.fields.slot = uint8_t(kSlotEmpty);
         return true;
       }},
      {"slot-ungranted", ST_SLOT_UNGRANTED, kPrivateOps,
       [](Draft& draft, Source&) {
         draft.fields.slot = uint8_t(kSlotUngranted);
         return true;
       }},
      {"slot-type", ST_SLOT_TYPE, kPrivateOps,
       [](Draft& draft, Source& source) {
         bool rsa = draft.fields.opcode == OP_RSA_CRT;
         unsigned pick = source.below(3);
         draft.fields.slot = uint8_t(pick == 0 ? kSlotRsaWide : rsa ? kSlotDh : kSlotRsa);
         if (pick == 2) draft.fields.slot = uint8_t(rsa ? kSlotDhZero : kSlotRsaZero);
         return true;
       }},
      {"key-zero-modulus", ST_ZERO_MODULUS, kPrivateOps,
       [](Draft& draft, Source&) {
         draft.fields.slot = uint8_t(draft.fields.opcode == OP_RSA_CRT ? kSlotRsaZero : kSlotDhZero);
         return true;
       }},
      {"key-even-modulus", ST_EVEN_MODULUS, kPrivateOps,
       [](Draft& draft, Source& source) {
         bool rsa = draft.fields.opcode == OP_RSA_CRT;
         draft.fields.slot =
             uint8_t(rsa ? (source.chance(50) ? kSlotRsaEvenQ : kSlotRsaEvenN) : kSlotDhEven);
         return true;
       }},
      {"key-modulus-length", ST_MODULUS_LENGTH, kPrivateOps,
       [](Draft& draft, Source&) {
         draft.fields.slot = uint8_t(draft.fields.opcode == OP_RSA_CRT ? kSlotRsaShort : kSlotDhShort);
         return true;
       }},
      {"key-zero-exponent", ST_ZERO_EXPONENT, kPrivateOps,
       [](Draft& draft, Source& source) {
         bool rsa = draft.fields.opcode == OP_RSA_CRT;
         draft.fields.slot =
             uint8_t(rsa ? (source.chance(50) ? kSlotRsaZeroDq : kSlotRsaZeroE) : kSlotDhZeroX);
         return true;
       }},
      {"key-operand-range", ST_OPERAND_RANGE, kPrivateOps,
       [](Draft& draft, Source& source) {
         Bytes value = draft.key_modulus;
         unsigned pick = source.below(3);
         if (pick == 1) value = add_small(value, source.range(1, 1000));
         if (pick == 2) value = Bytes((draft.fields.size_bits + 7) / 8, 0xff);
         if (bit_length(value) > draft.fields.size_bits) value = draft.key_modulus;
         set_input(draft, 0, with_padding(source, value, kInputLimit));
         return true;
       }},
      {"write-error", ST_AXI_WRITE, kComputeOps,
       [](Draft& draft, Source& source) {
         uint32_t length = (draft.fields.size_bits + 7u) / 8;
         uint64_t addr = draft.fields.result_addr + source.below(length);
         draft.write_errors.push_back({addr, source.range(1, 32)});
         return true;
       }},
  };
  return classes;
}

// Private-key classes that run the whole arithmetic
const std::vector<DefectClass>& compute_classes() {
  static const std::vector<DefectClass> classes = {
      {"verify-fail", ST_VERIFY_FAIL, kCrtOps,
       [](Draft& draft, Source&) {
         draft.fields.slot = uint8_t(kSlotRsaVerify);
         return true;
       }},
  };
  return classes;
}

// Classes of one corpus: the public ones, the private-key ones when asked
std::vector<const DefectClass*> active_classes(const CorpusConfig& config) {
  std::vector<const DefectClass*> active;
  for (const DefectClass& entry : defect_classes()) {
    bool any = false;
    for (uint8_t opcode : entry.opcodes) any = any || config.private_ops || !is_private(opcode);
    if (any) active.push_back(&entry);
  }
  if (config.private_ops && config.private_compute)
    for (const DefectClass& entry : compute_classes()) active.push_back(&entry);
  return active;
}

std::vector<uint8_t> allowed_ops(const CorpusConfig& config, const std::vector<uint8_t>& opcodes) {
  std::vector<uint8_t> out;
  for (uint8_t opcode : opcodes)
    if (config.private_ops || !is_private(opcode)) out.push_back(opcode);
  return out;
}

bool late_check(uint8_t status) {
  return status == ST_AXI_READ || status == ST_ZERO_MODULUS || status == ST_EVEN_MODULUS ||
         status == ST_MODULUS_LENGTH || status == ST_OPERAND_RANGE || status == ST_ZERO_EXPONENT ||
         status == ST_NOT_INVERTIBLE;
}

// =============================================================================
// Keys of the private-key cases
// =============================================================================

struct BnFree {
  void operator()(BIGNUM* bn) const { BN_free(bn); }
};
using Bn = std::unique_ptr<BIGNUM, BnFree>;

Bn to_bn(const Bytes& bytes) { return Bn(BN_bin2bn(bytes.data(), int(bytes.size()), nullptr)); }

Bytes from_bn(const BIGNUM* value) {
  Bytes out(size_t(BN_num_bytes(value)));
  BN_bn2bin(value, out.data());
  return out;
}

// First prime at or above a seeded start with the top two bits set
Bytes prime(Source& source, unsigned bits, BN_CTX* ctx) {
  for (;;) {
    Bytes start = source.value(bits, true);
    Bn candidate = to_bn(start);
    BN_set_bit(candidate.get(), int(bits) - 2);
    for (unsigned step = 0; step < 40 * bits; ++step) {
      if (unsigned(BN_num_bits(candidate.get())) != bits) break;
      if (BN_check_prime(candidate.get(), ctx, nullptr) == 1) return from_bn(candidate.get());
      BN_add_word(candidate.get(), 2);
    }
  }
}

// Words of a value, least significant first
std::vector<uint64_t> words_of(const Bytes& value, unsigned words) {
  std::vector<uint64_t> out(words, 0);
  for (size_t i = 0; i < value.size(); ++i) {
    size_t bit = 8 * (value.size() - 1 - i);
    if (bit / 64 < words) out[bit / 64] |= uint64_t(value[i]) << (bit % 64);
  }
  return out;
}

std::vector<uint64_t> rsa_beats(Source& source, unsigned bits, BN_CTX* ctx, Bytes* n_out) {
  for (;;) {
    Bn p = to_bn(prime(source, (bits + 1) / 2, ctx));
    Bn q = to_bn(prime(source, bits / 2, ctx));
    Bn n(BN_new()), p1(BN_dup(p.get())), q1(BN_dup(q.get())), phi(BN_new()), e(BN_new());
    BN_mul(n.get(), p.get(), q.get(), ctx);
    BN_sub_word(p1.get(), 1);
    BN_sub_word(q1.get(), 1);
    BN_mul(phi.get(), p1.get(), q1.get(), ctx);
    BN_set_word(e.get(), 65537);
    Bn d(BN_mod_inverse(nullptr, e.get(), phi.get(), ctx));
    Bn qinv(BN_mod_inverse(nullptr, q.get(), p.get(), ctx));
    if (!d || !qinv || unsigned(BN_num_bits(n.get())) != bits) continue;
    Bn dp(BN_new()), dq(BN_new());
    BN_nnmod(dp.get(), d.get(), p1.get(), ctx);
    BN_nnmod(dq.get(), d.get(), q1.get(), ctx);

    unsigned sn = (bits + 63) / 64;
    unsigned sp = ((bits + 1) / 2 + 63) / 64;
    std::vector<uint64_t> beats{uint64_t(KEY_RSA_CRT) | (uint64_t(bits) << 8) |
                                (uint64_t(5 * sp + sn + 1) << 32)};
    for (const BIGNUM* part : {p.get(), q.get(), dp.get(), dq.get(), qinv.get()}) {
      auto words = words_of(from_bn(part), sp);
      beats.insert(beats.end(), words.begin(), words.end());
    }
    auto modulus = words_of(from_bn(n.get()), sn);
    beats.insert(beats.end(), modulus.begin(), modulus.end());
    beats.push_back(65537);
    if (n_out) *n_out = from_bn(n.get());
    return beats;
  }
}

// One component of a key's beats changed in place
std::vector<uint64_t> spoil(std::vector<uint64_t> beats, unsigned offset, unsigned words,
                            int change) {
  auto first = beats.begin() + 1 + offset;
  if (change == 0) std::fill(first, first + words, 0);
  if (change == 1) *first &= ~1ull;
  if (change == 2) first[words - 1] >>= 1;
  if (change == 3) *first += 2;
  return beats;
}

// =============================================================================
// Case assembly
// =============================================================================

// Flags any read outside the case's regions, which would make the
// prediction depend on memory the testbench does not set
class CheckedHost : public HostView {
 public:
  CheckedHost(const MemoryHost& memory, const std::vector<HostRegion>& regions)
      : memory_(memory), regions_(regions) {}
  uint8_t read(uint64_t addr) const override {
    bool inside = false;
    for (const HostRegion& region : regions_)
      if (addr >= region.addr && addr < region.addr + region.bytes.size()) inside = true;
    if (!inside) outside_ = true;
    return memory_.read(addr);
  }
  bool read_error(uint64_t addr) const override { return memory_.read_error(addr); }
  bool write_error(uint64_t addr) const override { return memory_.write_error(addr); }
  bool outside() const { return outside_; }

 private:
  const MemoryHost& memory_;
  const std::vector<HostRegion>& regions_;
  mutable bool outside_ = false;
};

CorpusCase assemble(const Draft& draft, Source& source, const std::string& name,
                    const std::string& error_class, uint8_t intended,
                    const std::vector<uint8_t>& defect_codes) {
  CorpusCase entry;
  entry.defect_codes = defect_codes;
  entry.name = name;
  entry.error_class = error_class;
  entry.intended = intended;
  entry.desc = Model::encode(draft.fields);
  entry.read_errors = draft.read_errors;
  entry.write_errors = draft.write_errors;

  const uint64_t addr[3] = {draft.fields.in0_addr, draft.fields.in1_addr, draft.fields.in2_addr};
  for (unsigned input = 0; input < 3; ++input)
    if (!draft.input[input].empty()) entry.regions.push_back({addr[input], draft.input[input]});

  // Result buffer pattern, so a testbench can see that nothing was written
  uint32_t pattern_length =
      std::min<uint32_t>(std::max<uint32_t>(draft.fields.result_len, 16), 0x1000);
  Bytes pattern(pattern_length);
  for (auto& byte : pattern) byte = uint8_t(source.word() | 1);
  entry.regions.push_back({draft.fields.result_addr & ~uint64_t(15), pattern});
  return entry;
}

}  // namespace

// =============================================================================
// Public interface
// =============================================================================

uint64_t seed_from_name(const std::string& name) {
  uint64_t hash = 0xcbf29ce484222325ull;
  for (unsigned char c : name) {
    hash ^= c;
    hash *= 0x100000001b3ull;
  }
  return hash;
}

std::vector<uint8_t> corpus_codes(const CorpusConfig& config) {
  std::vector<uint8_t> list;
  for (const DefectClass* entry : active_classes(config))
    if (std::find(list.begin(), list.end(), entry->status) == list.end())
      list.push_back(entry->status);
  return list;
}

std::vector<CorpusSlot> corpus_slots(const CorpusConfig& config) {
  Source source(seed_from_name(config.seed_name + "/keys"));
  BN_CTX* ctx = BN_CTX_new();
  const unsigned bits = kCorpusKeyBits;
  const unsigned sn = (bits + 63) / 64;
  const unsigned sp = ((bits + 1) / 2 + 63) / 64;
  Bytes n;
  std::vector<uint64_t> rsa = rsa_beats(source, bits, ctx, &n);
  std::vector<uint64_t> wide = rsa_beats(source, 2 * bits, ctx, nullptr);
  Bytes p = prime(source, bits, ctx);
  Bytes x = source.value(bits - 1, false);
  std::vector<uint64_t> dh{uint64_t(KEY_DH) | (uint64_t(bits) << 8) | (uint64_t(2 * sn) << 32)};
  for (const Bytes* part : {&p, &x}) {
    auto words = words_of(*part, sn);
    dh.insert(dh.end(), words.begin(), words.end());
  }
  BN_CTX_free(ctx);

  std::vector<CorpusSlot> slots = {
      {kSlotRsa, rsa, 0xff},
      {kSlotDh, dh, 0xff},
      {kSlotUngranted, rsa, 0x00},
      {kSlotRsaZero, spoil(rsa, 0, sp, 0), 0xff},
      {kSlotRsaEvenQ, spoil(rsa, sp, sp, 1), 0xff},
      {kSlotRsaShort, spoil(rsa, 5 * sp, sn, 2), 0xff},
      {kSlotRsaZeroDq, spoil(rsa, 3 * sp, sp, 0), 0xff},
      {kSlotRsaVerify, spoil(rsa, 4 * sp, sp, 3), 0xff},
      {kSlotDhZero, spoil(dh, 0, sn, 0), 0xff},
      {kSlotDhEven, spoil(dh, 0, sn, 1), 0xff},
      {kSlotDhShort, spoil(dh, 0, sn, 2), 0xff},
      {kSlotDhZeroX, spoil(dh, sn, sn, 0), 0xff},
      {kSlotRsaWide, wide, 0xff},
      {kSlotRsaZeroE, spoil(rsa, 5 * sp + sn, 1, 0), 0xff},
      {kSlotRsaEvenN, spoil(rsa, 5 * sp, sn, 1), 0xff},
  };
  static SlotPlan plan;
  plan.rsa_n = n;
  plan.dh_p = p;
  g_plan = &plan;
  return slots;
}

void CorpusCase::fill(MemoryHost& host) const {
  for (const HostRegion& region : regions) host.write(region.addr, region.bytes);
  for (const HostErrorRange& range : read_errors) host.add_read_error(range.addr, range.length);
  for (const HostErrorRange& range : write_errors) host.add_write_error(range.addr, range.length);
}

Expected CorpusCase::predict(const Model& model, unsigned ring, uint16_t index) const {
  MemoryHost host;
  fill(host);
  return model.predict(ring, index, desc.data(), host);
}

std::vector<CorpusCase> make_corpus(const CorpusConfig& config, const Model& model) {
  Source source(seed_from_name(config.seed_name));
  std::vector<const DefectClass*> classes = active_classes(config);
  if (config.private_ops) corpus_slots(config);
  std::vector<CorpusCase> corpus;
  corpus.reserve(config.count);

  unsigned combinations = config.count * config.combination_percent / 100;
  unsigned singles = config.count - combinations;

  for (unsigned number = 0; number < config.count; ++number) {
    uint64_t area = config.host_base + uint64_t(number) * kCorpusCaseSpan;
    bool single = number < singles;
    const DefectClass* chosen = single ? classes[number % classes.size()] : nullptr;

    for (unsigned attempt = 0;; ++attempt) {
      if (attempt > 100) throw std::logic_error("corpus: no applicable defect");

      Draft draft;
      std::string error_class;
      uint8_t intended = ST_OK;
      std::vector<uint8_t> defect_codes;
      if (single) {
        unsigned size_max = chosen->status == ST_AXI_WRITE ? config.compute_size_max : 4096;
        draft = base_job(source, area, allowed_ops(config, chosen->opcodes), size_max);
        if (!chosen->apply(draft, source)) continue;
        error_class = chosen->name;
        intended = chosen->status;
        defect_codes.push_back(chosen->status);
      } else {
        // Half of the combinations use only defects found at load or compute,
        // so the order of the later checks is exercised as often as validation
        bool late_only = number % 2 == 1;
        const std::vector<uint8_t>& opcodes =
            late_only && source.chance(30) ? kInvOps : config.private_ops ? kGenericOps : kAllOps;
        draft = base_job(source, area, opcodes, 4096);
        unsigned wanted = source.range(2, 3);
        unsigned applied = 0;
        error_class = "combination";
        for (unsigned tries = 0; applied < wanted && tries < 20; ++tries) {
          const DefectClass& extra = *classes[source.below(unsigned(classes.size()))];
          if (extra.status == ST_AXI_WRITE || extra.status == ST_VERIFY_FAIL) continue;
          if (late_only && !late_check(extra.status)) continue;
          bool fits = std::find(extra.opcodes.begin(), extra.opcodes.end(), draft.fields.opcode) !=
                      extra.opcodes.end();
          if (!fits || !extra.apply(draft, source)) continue;
          error_class += std::string(applied ? "+" : ":") + extra.name;
          defect_codes.push_back(extra.status);
          ++applied;
        }
        if (applied < 2) continue;
      }

      std::string name = config.seed_name + "/" + (single ? chosen->name : "combination") + "/" +
                         std::to_string(number);
      CorpusCase entry = assemble(draft, source, name, error_class, intended, defect_codes);

      MemoryHost memory;
      entry.fill(memory);
      CheckedHost checked(memory, entry.regions);
      Expected expected = model.predict(0, 0, entry.desc.data(), checked);
      if (checked.outside()) throw std::logic_error("corpus: read outside regions in " + name);
      if (expected.status == ST_OK) continue;
      entry.status = expected.status;
      corpus.push_back(std::move(entry));
      break;
    }
  }
  return corpus;
}

}  // namespace pri
