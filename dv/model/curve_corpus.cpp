// =============================================================================
// curve_corpus.cpp : malformed curve jobs for the corpus
// =============================================================================

#include "curve_corpus.h"

#include <algorithm>
#include <functional>
#include <random>
#include <stdexcept>

#include "pri_curve.h"

namespace pri {

namespace {

constexpr uint64_t kInputOffset[3] = {0x0000, 0x1000, 0x2000};
constexpr uint64_t kResultOffset = 0x3000;
constexpr uint8_t kAllRings = 0xff;

class Source {
 public:
  explicit Source(uint64_t seed) : engine_(seed) {}
  uint64_t word() { return engine_(); }
  unsigned below(unsigned limit) { return limit ? unsigned(engine_() % limit) : 0; }
  unsigned range(unsigned low, unsigned high) { return low + below(high - low + 1); }
  bool chance(unsigned percent) { return below(100) < percent; }
  Octets bytes(size_t count) {
    Octets out(count);
    for (auto& byte : out) byte = uint8_t(engine_());
    return out;
  }
  // Uniform-ish nonzero value below a limit
  Octets below_value(const Octets& limit) {
    for (;;) {
      Octets value = bytes(limit.size());
      value[0] &= limit[0];
      if (!strip_octets(value).empty() && std::lexicographical_compare(value.begin(), value.end(),
                                                                       limit.begin(), limit.end()))
        return strip_octets(value);
    }
  }

 private:
  std::mt19937_64 engine_;
};

Octets add_small(Octets value, unsigned addend) {
  unsigned carry = addend;
  for (size_t i = value.size(); i-- > 0 && carry;) {
    carry += value[i];
    value[i] = uint8_t(carry);
    carry >>= 8;
  }
  if (carry) value.insert(value.begin(), uint8_t(carry));
  return value;
}

Octets all_ones(unsigned bits) {
  Octets out((bits + 7) / 8, 0xff);
  if (bits % 8) out[0] = uint8_t(0xff >> (8 - bits % 8));
  return out;
}

// =============================================================================
// Draft job
// =============================================================================

struct Draft {
  Descriptor fields;
  Octets input[3];
  std::vector<HostErrorRange> read_errors;
};

uint8_t slot_of_curve(uint8_t curve) {
  switch (curve) {
    case CURVE_P256: return kCurveSlotP256;
    case CURVE_P384: return kCurveSlotP384;
    case CURVE_P521: return kCurveSlotP521;
    default: return kCurveSlotX25519;
  }
}

Octets draft_point(Source& source, uint8_t curve) {
  AffinePoint point = ec_base_multiply(curve, source.below_value(curve_params(curve).n));
  return pair_octets(curve, point.x, point.y);
}

Octets draft_signature(Source& source, uint8_t curve) {
  const Octets& n = curve_params(curve).n;
  return pair_octets(curve, source.below_value(n), source.below_value(n));
}

void place(Draft& draft, unsigned input, const Octets& bytes) {
  uint32_t* length[3] = {&draft.fields.in0_len, &draft.fields.in1_len, &draft.fields.in2_len};
  draft.input[input] = bytes;
  *length[input] = uint32_t(bytes.size());
}

Draft base_job(Source& source, uint64_t area) {
  static const uint8_t opcodes[] = {OP_ECDSA_SIGN, OP_ECDSA_VERIFY, OP_ECDH, OP_X25519};
  Draft draft;
  Descriptor& f = draft.fields;
  f.opcode = opcodes[source.below(4)];
  f.curve = f.opcode == OP_X25519 ? uint8_t(CURVE_X25519) : uint8_t(source.below(3));
  f.tag = uint32_t(source.word());
  f.in0_addr = area + kInputOffset[0];
  switch (f.opcode) {
    case OP_ECDSA_SIGN: place(draft, 0, source.bytes(source.range(0, kDigestMaxBytes))); break;
    case OP_ECDSA_VERIFY:
      place(draft, 0, draft_point(source, f.curve));
      f.in1_addr = area + kInputOffset[1];
      place(draft, 1, source.bytes(source.range(0, kDigestMaxBytes)));
      f.in2_addr = area + kInputOffset[2];
      place(draft, 2, draft_signature(source, f.curve));
      break;
    case OP_ECDH: place(draft, 0, draft_point(source, f.curve)); break;
    default: place(draft, 0, source.bytes(source.range(1, kX25519Bytes))); break;
  }
  if (f.opcode != OP_ECDSA_VERIFY) {
    f.slot = slot_of_curve(f.curve);
    f.result_addr = area + kResultOffset;
    f.result_len = curve_result_bytes(f.opcode, f.curve) + 16 * source.below(3);
  }
  return draft;
}

uint64_t& input_addr(Draft& draft, unsigned input) {
  return input == 0 ? draft.fields.in0_addr : input == 1 ? draft.fields.in1_addr
                                                         : draft.fields.in2_addr;
}

uint32_t& input_len(Draft& draft, unsigned input) {
  return input == 0 ? draft.fields.in0_len : input == 1 ? draft.fields.in1_len
                                                        : draft.fields.in2_len;
}

bool is_pair(const Draft& draft, unsigned input) {
  uint8_t opcode = draft.fields.opcode;
  return (opcode == OP_ECDSA_VERIFY && input != 1) || (opcode == OP_ECDH && input == 0);
}

bool has_peer(const Draft& draft) {
  return draft.fields.opcode == OP_ECDSA_VERIFY || draft.fields.opcode == OP_ECDH;
}

// Q of a draft with a new x and y, keeping the pair's length
void set_peer(Draft& draft, const Octets& x, const Octets& y) {
  place(draft, 0, pair_octets(draft.fields.curve, x, y));
}

// =============================================================================
// Defect classes
// =============================================================================

struct CurveDefect {
  const char* name;
  uint8_t status;
  std::function<bool(Draft&, Source&)> apply;
};

const std::vector<CurveDefect>& curve_defects() {
  static const std::vector<CurveDefect> classes = {
      {"reserved", ST_RESERVED_BITS,
       [](Draft& d, Source& s) {
         Descriptor& f = d.fields;
         switch (s.below(4)) {
           case 0: f.reserved0 = uint8_t(s.range(1, 7)); break;
           case 1: f.reserved7 = s.word() | 1; break;
           default:
             if (f.opcode == OP_ECDSA_VERIFY) {
               if (s.chance(50))
                 f.slot = uint8_t(s.range(1, 15));
               else if (s.chance(50))
                 f.result_len = s.range(1, 200);
               else
                 f.result_addr = 0x10ull << s.below(30);
             } else {
               unsigned input = s.range(1, 2);
               if (s.chance(50))
                 input_addr(d, input) = 0x10ull << s.below(30);
               else
                 input_len(d, input) = s.range(1, 100);
             }
         }
         return true;
       }},
      {"bad-curve", ST_BAD_CURVE,
       [](Draft& d, Source& s) {
         if (d.fields.opcode == OP_X25519) {
           unsigned curve = s.range(0, 14);
           d.fields.curve = uint8_t(curve >= 3 ? curve + 1 : curve);
         } else {
           d.fields.curve = uint8_t(s.range(3, 15));
         }
         return true;
       }},
      {"size", ST_SIZE_RANGE,
       [](Draft& d, Source& s) {
         d.fields.size_bits = uint16_t(s.chance(50) ? s.range(1, 8191) : 256);
         return true;
       }},
      {"misaligned", ST_MISALIGNED,
       [](Draft& d, Source& s) {
         unsigned offset = s.range(1, 15);
         if (d.fields.result_len && s.chance(30)) {
           d.fields.result_addr += offset;
           return true;
         }
         unsigned input = d.fields.opcode == OP_ECDSA_VERIFY ? s.below(3) : 0;
         input_addr(d, input) += offset;
         return true;
       }},
      {"input-length", ST_OPERAND_LONG,
       [](Draft& d, Source& s) {
         unsigned input = d.fields.opcode == OP_ECDSA_VERIFY ? s.below(3) : 0;
         uint32_t& length = input_len(d, input);
         if (is_pair(d, input)) {
           uint32_t exact = 2 * curve_size(d.fields.curve).half_bytes;
           length = s.chance(50) ? s.range(0, exact - 1) : s.range(exact + 1, exact + 64);
         } else if (d.fields.opcode == OP_X25519) {
           length = s.range(kX25519Bytes + 1, 600);
         } else {
           length = s.range(kDigestMaxBytes + 1, 600);
         }
         d.input[input].resize(length, uint8_t(s.word()));
         return true;
       }},
      {"result-length", ST_RESULT_LENGTH,
       [](Draft& d, Source& s) {
         if (!d.fields.result_len) return false;
         d.fields.result_len = s.range(0, curve_result_bytes(d.fields.opcode, d.fields.curve) - 1);
         return true;
       }},
      {"slot-empty", ST_SLOT_EMPTY,
       [](Draft& d, Source&) {
         if (d.fields.opcode == OP_ECDSA_VERIFY) return false;
         d.fields.slot = kCurveSlotEmpty;
         return true;
       }},
      {"slot-ungranted", ST_SLOT_UNGRANTED,
       [](Draft& d, Source&) {
         if (d.fields.opcode == OP_ECDSA_VERIFY) return false;
         d.fields.slot = kCurveSlotUngranted;
         return true;
       }},
      {"slot-type", ST_SLOT_TYPE,
       [](Draft& d, Source& s) {
         if (d.fields.opcode == OP_ECDSA_VERIFY) return false;
         if (d.fields.opcode == OP_X25519) {
           d.fields.slot = uint8_t(s.range(kCurveSlotP256, kCurveSlotP521));
         } else if (s.chance(30)) {
           d.fields.slot = kCurveSlotX25519;
         } else {
           d.fields.slot = uint8_t((d.fields.curve + s.range(1, 2)) % 3);
         }
         return true;
       }},
      {"read-error", ST_AXI_READ,
       [](Draft& d, Source& s) {
         unsigned input = d.fields.opcode == OP_ECDSA_VERIFY ? s.below(3) : 0;
         uint32_t length = input_len(d, input);
         if (!is_pair(d, input) && d.fields.opcode != OP_X25519)
           length = std::min<uint32_t>(length, curve_size(d.fields.curve).field_bytes);
         if (length == 0) return false;
         uint64_t beat = 16 * s.below((length + 15) / 16);
         d.read_errors.push_back({input_addr(d, input) + beat, 16});
         return true;
       }},
      {"pair-wide", ST_OPERAND_LONG,
       [](Draft& d, Source& s) {
         if (!has_peer(d) || d.fields.curve != CURVE_P521) return false;
         unsigned input = d.fields.opcode == OP_ECDSA_VERIFY && s.chance(50) ? 2 : 0;
         unsigned half = curve_size(CURVE_P521).half_bytes;
         unsigned byte = s.below(half - 66) + (s.chance(50) ? half : 0);
         d.input[input][byte] |= uint8_t(1u << s.below(8));
         return true;
       }},
      {"scalar-range", ST_SCALAR_RANGE,
       [](Draft& d, Source& s) {
         if (d.fields.opcode != OP_ECDSA_SIGN && d.fields.opcode != OP_ECDH) return false;
         static const uint8_t slots[] = {kCurveSlotZeroD, kCurveSlotOrderD, kCurveSlotWideD};
         unsigned pick = s.below(3);
         d.fields.slot = slots[pick];
         d.fields.curve = uint8_t(pick);
         if (d.fields.opcode == OP_ECDH) place(d, 0, draft_point(s, d.fields.curve));
         d.fields.result_len = curve_result_bytes(d.fields.opcode, d.fields.curve);
         return true;
       }},
      {"sig-range", ST_SIG_RANGE,
       [](Draft& d, Source& s) {
         if (d.fields.opcode != OP_ECDSA_VERIFY) return false;
         const CurveSize size = curve_size(d.fields.curve);
         const Octets& n = curve_params(d.fields.curve).n;
         Octets bad;
         switch (s.below(4)) {
           case 0: bad = {}; break;
           case 1: bad = n; break;
           case 2: bad = add_small(n, s.range(1, 1000)); break;
           default: bad = all_ones(size.n_bits); break;
         }
         Octets& pair = d.input[2];
         Octets r(pair.begin(), pair.begin() + size.half_bytes);
         Octets sv(pair.begin() + size.half_bytes, pair.end());
         if (s.chance(50))
           r = bad;
         else
           sv = bad;
         place(d, 2, pair_octets(d.fields.curve, r, sv));
         return true;
       }},
      {"q-range", ST_OPERAND_RANGE,
       [](Draft& d, Source& s) {
         if (!has_peer(d)) return false;
         const CurveSize size = curve_size(d.fields.curve);
         const Octets& p = curve_params(d.fields.curve).p;
         Octets bad = s.chance(30)   ? p
                      : s.chance(50) ? add_small(p, s.range(1, 1000))
                                     : all_ones(size.p_bits);
         // For P-521 only p itself is not below p and fits in 521 bits
         if (d.fields.curve == CURVE_P521) bad = p;
         Octets x(d.input[0].begin(), d.input[0].begin() + size.half_bytes);
         Octets y(d.input[0].begin() + size.half_bytes, d.input[0].end());
         if (s.chance(50))
           set_peer(d, bad, y);
         else
           set_peer(d, x, bad);
         return true;
       }},
      {"infinity", ST_POINT_INFINITY,
       [](Draft& d, Source&) {
         if (!has_peer(d)) return false;
         set_peer(d, {}, {});
         return true;
       }},
      {"off-curve", ST_POINT_OFF_CURVE,
       [](Draft& d, Source& s) {
         if (!has_peer(d)) return false;
         const CurveSize size = curve_size(d.fields.curve);
         const Octets& p = curve_params(d.fields.curve).p;
         Octets x(d.input[0].begin(), d.input[0].begin() + size.half_bytes);
         Octets y(d.input[0].begin() + size.half_bytes, d.input[0].end());
         if (s.chance(50)) {
           y = add_small(strip_octets(y), 1);
           Octets padded = pad_octets(y, p.size());
           if (!std::lexicographical_compare(padded.begin(), padded.end(), p.begin(), p.end()))
             y = {1};
         } else {
           x = s.below_value(p);
           y = s.below_value(p);
         }
         set_peer(d, x, y);
         return true;
       }},
  };
  return classes;
}

// Statuses that end a job before its arithmetic or at validation and load
bool early_status(uint8_t status) {
  return (status >= 0x10 && status < 0x40 && status != ST_X25519_ZERO) || status == ST_AXI_READ;
}

CorpusCase assemble(const Draft& draft, Source& source, const std::string& name,
                    const std::string& error_class, uint8_t intended,
                    const std::vector<uint8_t>& defect_codes) {
  CorpusCase entry;
  entry.name = name;
  entry.error_class = error_class;
  entry.intended = intended;
  entry.defect_codes = defect_codes;
  entry.desc = Model::encode(draft.fields);
  entry.read_errors = draft.read_errors;
  const uint64_t addr[3] = {draft.fields.in0_addr, draft.fields.in1_addr, draft.fields.in2_addr};
  for (unsigned input = 0; input < 3; ++input)
    if (!draft.input[input].empty()) entry.regions.push_back({addr[input], draft.input[input]});
  uint32_t pattern_length =
      std::min<uint32_t>(std::max<uint32_t>(draft.fields.result_len, 16), 0x1000);
  Octets pattern(pattern_length);
  for (auto& byte : pattern) byte = uint8_t(source.word() | 1);
  if (draft.fields.result_addr) entry.regions.push_back({draft.fields.result_addr & ~15ull, pattern});
  return entry;
}

}  // namespace

// =============================================================================
// Public interface
// =============================================================================

std::vector<CorpusSlot> curve_corpus_slots(const CurveCorpusConfig& config) {
  Source source(seed_from_name(config.seed_name + "/keys"));
  std::vector<CorpusSlot> slots;
  for (uint8_t curve : {CURVE_P256, CURVE_P384, CURVE_P521})
    slots.push_back({slot_of_curve(curve),
                     curve_key_beats(curve, source.below_value(curve_params(curve).n)), kAllRings});
  slots.push_back({kCurveSlotX25519, curve_key_beats(CURVE_X25519, source.bytes(32)), kAllRings});
  slots.push_back({kCurveSlotUngranted,
                   curve_key_beats(CURVE_P256, source.below_value(curve_params(CURVE_P256).n)),
                   0x00});
  slots.push_back({kCurveSlotZeroD, curve_key_beats(CURVE_P256, {}), kAllRings});
  slots.push_back({kCurveSlotOrderD, curve_key_beats(CURVE_P384, curve_params(CURVE_P384).n),
                   kAllRings});
  slots.push_back({kCurveSlotWideD, curve_key_beats(CURVE_P521, all_ones(521)), kAllRings});
  return slots;
}

std::vector<uint8_t> curve_corpus_codes() {
  std::vector<uint8_t> list;
  for (const CurveDefect& entry : curve_defects())
    if (std::find(list.begin(), list.end(), entry.status) == list.end()) list.push_back(entry.status);
  return list;
}

std::vector<CorpusCase> make_curve_corpus(const CurveCorpusConfig& config, const Model& model) {
  Source source(seed_from_name(config.seed_name));
  const std::vector<CurveDefect>& classes = curve_defects();
  std::vector<CorpusCase> corpus;
  unsigned combinations = config.count * config.combination_percent / 100;
  unsigned singles = config.count - combinations;

  for (unsigned number = 0; number < config.count; ++number) {
    uint64_t area = config.host_base + uint64_t(number) * kCorpusCaseSpan;
    bool single = number < singles;
    const CurveDefect* chosen = single ? &classes[number % classes.size()] : nullptr;

    for (unsigned attempt = 0;; ++attempt) {
      if (attempt > 200) throw std::logic_error("curve corpus: no applicable defect");
      Draft draft = base_job(source, area);
      std::string error_class;
      uint8_t intended = ST_OK;
      std::vector<uint8_t> codes;
      if (single) {
        if (!chosen->apply(draft, source)) continue;
        error_class = chosen->name;
        intended = chosen->status;
        codes.push_back(chosen->status);
      } else {
        unsigned wanted = source.range(2, 3);
        error_class = "combination";
        for (unsigned tries = 0; codes.size() < wanted && tries < 20; ++tries) {
          // The other defects need a known curve, so a bad curve comes last
          bool known = draft.fields.opcode == OP_X25519 ? draft.fields.curve == CURVE_X25519
                                                        : draft.fields.curve <= CURVE_P521;
          if (!known) break;
          const CurveDefect& extra = classes[source.below(unsigned(classes.size()))];
          if (!extra.apply(draft, source)) continue;
          error_class += std::string(codes.empty() ? ":" : "+") + extra.name;
          codes.push_back(extra.status);
        }
        if (codes.size() < 2) continue;
      }

      std::string name = config.seed_name + "/" + (single ? chosen->name : "combination") + "/" +
                         std::to_string(number);
      CorpusCase entry = assemble(draft, source, name, error_class, intended, codes);
      Expected expected = entry.predict(model, 0, 0);
      if (!early_status(expected.status)) continue;
      entry.status = expected.status;
      corpus.push_back(std::move(entry));
      break;
    }
  }
  return corpus;
}

}  // namespace pri
