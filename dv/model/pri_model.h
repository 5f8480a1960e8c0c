// =============================================================================
// pri_model.h : transaction-level reference model of Primrose-PKA
// =============================================================================

#ifndef PRI_MODEL_H
#define PRI_MODEL_H

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

struct bignum_st;

namespace pri {

// =============================================================================
// Codes
// =============================================================================

enum Opcode : uint8_t {
  OP_RSA_PUB      = 0x01,
  OP_RSA_CRT      = 0x02,
  OP_DH           = 0x03,
  OP_ECDSA_SIGN   = 0x10,
  OP_ECDSA_VERIFY = 0x11,
  OP_ECDH         = 0x12,
  OP_X25519       = 0x13,
  OP_MOD_MUL      = 0x20,
  OP_MOD_EXP      = 0x21,
  OP_MOD_INV      = 0x22,
  OP_MOD_RED      = 0x23
};

enum Status : uint8_t {
  ST_OK              = 0x00,
  ST_SIG_INVALID     = 0x01,
  ST_SIGN_RETRY      = 0x02,
  ST_ZERO_MODULUS    = 0x10,
  ST_EVEN_MODULUS    = 0x11,
  ST_SIZE_RANGE      = 0x12,
  ST_OPERAND_RANGE   = 0x13,
  ST_ZERO_EXPONENT   = 0x14,
  ST_SCALAR_RANGE    = 0x15,
  ST_SIG_RANGE       = 0x16,
  ST_POINT_OFF_CURVE = 0x17,
  ST_POINT_INFINITY  = 0x18,
  ST_X25519_ZERO     = 0x19,
  ST_SLOT_EMPTY      = 0x1a,
  ST_SLOT_UNGRANTED  = 0x1b,
  ST_SLOT_TYPE       = 0x1c,
  ST_RESERVED_BITS   = 0x1d,
  ST_BAD_OPCODE      = 0x1e,
  ST_MISALIGNED      = 0x1f,
  ST_OPERAND_LONG    = 0x20,
  ST_RESULT_LENGTH   = 0x21,
  ST_MODULUS_LENGTH  = 0x22,
  ST_NOT_INVERTIBLE  = 0x23,
  ST_BAD_CURVE       = 0x24,
  ST_AXI_READ        = 0x40,
  ST_AXI_WRITE       = 0x41,
  ST_OPMEM_PARITY    = 0x42,
  ST_KEY_PARITY      = 0x43,
  ST_ENTROPY         = 0x44,
  ST_ABORTED         = 0x45,
  ST_WATCHDOG        = 0x46,
  ST_VERIFY_FAIL     = 0x47,
  ST_RESULT_RANGE    = 0x48,
  ST_CURVE_RECHECK   = 0x49,
  ST_STATE_MISMATCH  = 0x4a,
  ST_SLOT_OWNER      = 0x4b,
  ST_WINDOW_ADDR     = 0x4c,
  ST_SECRET_TAG      = 0x4d
};

enum KeyType : uint8_t {
  KEY_NONE    = 0,
  KEY_RSA_CRT = 1,
  KEY_DH      = 2,
  KEY_ECC     = 3,
  KEY_X25519  = 4
};

constexpr unsigned kNumRings   = 8;
constexpr unsigned kNumSlots   = 16;
constexpr unsigned kDescBytes  = 64;
constexpr unsigned kRecordBytes = 16;
constexpr unsigned kPoolWords  = 32;

bool status_is_fault(uint8_t status);
const char* status_name(uint8_t status);

// =============================================================================
// Host memory as the model sees it
// =============================================================================

struct HostView {
  virtual ~HostView() = default;
  virtual uint8_t read(uint64_t addr) const = 0;
  // SLVERR or DECERR on the read of the 16-byte beat holding this byte
  virtual bool read_error(uint64_t addr) const = 0;
  virtual bool write_error(uint64_t addr) const = 0;
};

// Sparse byte memory with error ranges, for tests that need a simple host
class MemoryHost : public HostView {
 public:
  uint8_t read(uint64_t addr) const override;
  bool read_error(uint64_t addr) const override;
  bool write_error(uint64_t addr) const override;

  void write(uint64_t addr, const std::vector<uint8_t>& bytes);
  // Every 16-byte beat that overlaps [addr, addr + length) answers an error
  void add_read_error(uint64_t addr, uint64_t length);
  void add_write_error(uint64_t addr, uint64_t length);
  void clear();

 private:
  struct Range {
    uint64_t first;
    uint64_t last;
  };
  std::map<uint64_t, uint8_t> bytes_;
  std::vector<Range> read_errors_;
  std::vector<Range> write_errors_;
};

// =============================================================================
// Descriptor fields
// =============================================================================

struct Descriptor {
  uint8_t  opcode      = 0;
  uint8_t  slot        = 0;   // 4 bits
  uint8_t  curve       = 0;   // 4 bits
  uint16_t size_bits   = 0;   // 13 bits
  uint8_t  reserved0   = 0;   // 3 bits, must be zero
  uint32_t tag         = 0;
  uint64_t in0_addr    = 0;
  uint32_t in0_len     = 0;
  uint32_t in1_len     = 0;
  uint64_t in1_addr    = 0;
  uint64_t in2_addr    = 0;
  uint32_t in2_len     = 0;
  uint32_t result_len  = 0;
  uint64_t result_addr = 0;
  uint64_t reserved7   = 0;   // must be zero
};

// =============================================================================
// Predicted completion
// =============================================================================

struct Expected {
  uint8_t  status = ST_OK;
  uint32_t tag = 0;
  uint16_t index = 0;
  uint8_t  ring = 0;
  bool     result_written = false;
  uint64_t result_addr = 0;
  std::vector<uint8_t> result;     // the bytes written at result_addr
  bool     fault = false;          // raises the error interrupt
  bool     result_zeroed = false;  // result range rewritten with zeros
  uint32_t result_bytes = 0;       // ceil(size / 8), the length of the result write
  std::string note;                // check that decided the status
};

// =============================================================================
// Model
// =============================================================================

class Model {
 public:
  Model() { reset(); }

  // State after rst_ni
  void reset();

  // Mirror of every register write that the bus accepted (OKAY response)
  void write_reg(uint32_t addr, uint32_t data);

  // Header beat followed by the data beats, as sent on the key-load port.
  // Returns true when the slot ends up loaded, false when load_error pulses.
  bool key_load(unsigned slot, const std::vector<uint64_t>& beats);

  // Completion of the descriptor at SQ index `index` of ring `ring`
  Expected predict(unsigned ring, uint16_t index, const uint8_t desc[64],
                   const HostView& host) const;

  // Completion when the descriptor read itself failed
  static Expected predict_desc_read_error(unsigned ring, uint16_t index);

  // Completion of a job that was aborted or timed out before its store stage
  static Expected predict_cancelled(unsigned ring, uint16_t index,
                                    const uint8_t desc[64], uint8_t status);

  static std::array<uint8_t, 64> encode(const Descriptor& fields);
  static Descriptor decode(const uint8_t desc[64]);

  // Mirrored state
  uint32_t width_reg() const { return width_; }
  uint32_t watchdog_reg() const { return watchdog_; }
  uint8_t  slot_grant(unsigned slot) const { return grant_[slot & 15]; }
  bool     slot_loaded(unsigned slot) const { return slots_[slot & 15].loaded; }
  uint16_t slot_status() const;

  // Health flag on every random word the next jobs take
  void set_entropy_fail(bool fail) { entropy_fail_ = fail; }
  bool entropy_fail() const { return entropy_fail_; }

  // Random words that the next job's prediction takes, in the order the job
  // takes them (r_p then r_q, or r, for RSA_CRT and DH; word 0 first for a
  // curve job). Missing RSA_CRT and DH words count as zero, which gives the
  // unblinded result, the same as the engine's only when the moduli are prime.
  void set_random_words(const std::vector<uint64_t>& words) { random_words_ = words; }
  void clear_random_words() { random_words_.clear(); }
  const std::vector<uint64_t>& random_words() const { return random_words_; }

  // Exponent window width that the load stage gives a job of this size
  unsigned effective_width(uint16_t size_bits) const;

  // Width that the compute stage takes, the load-stage width limited by the
  // significant bits of the exponent scanned (see scanned_bits)
  unsigned job_width(uint16_t size_bits, unsigned exponent_bits) const;
  static unsigned exponent_width(unsigned exponent_bits);

  // Significant bits of the exponent a job scans: e (big-endian octets) for
  // RSA_PUB and MOD_EXP, N - 2 for MOD_INV
  static unsigned scanned_bits(uint8_t opcode, const std::vector<uint8_t>& n,
                               const std::vector<uint8_t>& e);

  // Words of a size (s), at least three
  static unsigned words_of(unsigned size_bits);
  static unsigned max_width(unsigned words);

  // Data words a key-load header must announce, 0 when the header is invalid
  static unsigned key_words(uint8_t key_type, uint16_t size_bits, uint8_t curve);

  struct Slot {
    bool loaded = false;
    uint8_t key_type = KEY_NONE;
    uint16_t size_bits = 0;
    uint8_t curve = 0;
    std::vector<uint64_t> data;
  };
  const Slot& slot(unsigned index) const { return slots_[index & 15]; }

 private:
  static Expected store(Expected expected, const Descriptor& fields, const bignum_st* value,
                        const HostView& host);

  bool entropy_fail_ = false;
  std::vector<uint64_t> random_words_;
  uint32_t width_ = 6;
  uint32_t watchdog_ = 0;
  std::array<uint8_t, kNumSlots> grant_{};
  std::array<Slot, kNumSlots> slots_{};
};

}  // namespace pri

#endif  // PRI_MODEL_H
