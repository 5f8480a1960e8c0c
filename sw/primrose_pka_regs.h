// =============================================================================
// primrose_pka_regs.h : Primrose-PKA registers, descriptors and codes
// =============================================================================

#ifndef PRIMROSE_PKA_REGS_H
#define PRIMROSE_PKA_REGS_H

#include <stdint.h>

// =============================================================================
// Sizes
// =============================================================================

#define PKA_NUM_RINGS           8u
#define PKA_NUM_SLOTS           16u
#define PKA_RING_SIZE_MIN       2u
#define PKA_RING_SIZE_MAX       12u
#define PKA_DESC_BYTES          64u
#define PKA_RECORD_BYTES        16u
#define PKA_BUFFER_ALIGN        16u
#define PKA_RING_BASE_ALIGN     64u
#define PKA_MAX_OPERAND_BYTES   512u
#define PKA_MAX_MOD_RED_X_BYTES 1024u
#define PKA_WIDTH_MIN           2u
#define PKA_WIDTH_MAX           6u

// =============================================================================
// Global registers
// =============================================================================

#define PKA_REG_ID          0x000u
#define PKA_REG_VERSION     0x004u
#define PKA_REG_STATUS      0x008u
#define PKA_REG_IRQ_STATUS  0x010u
#define PKA_REG_IRQ_ENABLE  0x014u
#define PKA_REG_WATCHDOG    0x018u
#define PKA_REG_WIDTH       0x01Cu
#define PKA_REG_SLOT_STATUS 0x020u
#define PKA_REG_SLOT_CLEAR  0x024u
#define PKA_REG_ERR_INFO    0x028u
#define PKA_REG_ERR_COUNT   0x02Cu
#define PKA_REG_KEY_STATUS  0x030u
#define PKA_REG_SLOT_GRANT(k) (0x040u + 4u * (uint32_t)(k))

#define PKA_ID_VALUE      0x50524B41u
#define PKA_VERSION_VALUE 0x00010000u

// STATUS
#define PKA_STATUS_READY (1u << 0)
#define PKA_STATUS_ALARM (1u << 1)

// IRQ_STATUS and IRQ_ENABLE
#define PKA_IRQ_RING(r)         (1u << (r))
#define PKA_IRQ_RING_MASK       0x0FFu
#define PKA_IRQ_JOB_FAULT       (1u << 8)
#define PKA_IRQ_KEY_LOAD_ERROR  (1u << 9)
#define PKA_IRQ_ALARM           (1u << 10)
#define PKA_IRQ_ERROR_MASK      0x700u

// WIDTH
#define PKA_WIDTH_MASK  0x7u
#define PKA_WIDTH_RESET 6u

// ERR_INFO
#define PKA_ERR_INFO_STATUS_SHIFT 0
#define PKA_ERR_INFO_STATUS_MASK  0x000000FFu
#define PKA_ERR_INFO_RING_SHIFT   8
#define PKA_ERR_INFO_RING_MASK    0x00000700u
#define PKA_ERR_INFO_RECORD_FAILED (1u << 11)
#define PKA_ERR_INFO_INDEX_SHIFT  16
#define PKA_ERR_INFO_INDEX_MASK   0x0FFF0000u
#define PKA_ERR_INFO_VALID        (1u << 31)

// KEY_STATUS
#define PKA_KEY_STATUS_ERRORS_MASK 0xFFu

// SLOT_GRANT
#define PKA_SLOT_GRANT_MASK 0xFFu

// =============================================================================
// Ring registers
// =============================================================================

#define PKA_RING_BASE    0x100u
#define PKA_RING_STRIDE  0x40u
#define PKA_RING_REG(r, offset) (PKA_RING_BASE + PKA_RING_STRIDE * (uint32_t)(r) + (offset))

#define PKA_RR_SQ_BASE_LO 0x00u
#define PKA_RR_SQ_BASE_HI 0x04u
#define PKA_RR_CQ_BASE_LO 0x08u
#define PKA_RR_CQ_BASE_HI 0x0Cu
#define PKA_RR_SIZE       0x10u
#define PKA_RR_CTRL       0x14u
#define PKA_RR_WEIGHT     0x18u
#define PKA_RR_SQ_TAIL    0x1Cu
#define PKA_RR_SQ_HEAD    0x20u
#define PKA_RR_CQ_TAIL    0x24u
#define PKA_RR_CQ_HEAD    0x28u
#define PKA_RR_STATUS     0x2Cu

// CTRL
#define PKA_CTRL_ENABLE      (1u << 0)
#define PKA_CTRL_ABORT       (1u << 1)
#define PKA_CTRL_RESET_INDEX (1u << 2)

// Ring STATUS
#define PKA_RING_STATUS_ENABLED (1u << 0)
#define PKA_RING_STATUS_STOPPED (1u << 1)
#define PKA_RING_STATUS_BUSY    (1u << 2)
#define PKA_RING_STATUS_PHASE   (1u << 3)

#define PKA_RING_INDEX_MASK 0xFFFu
#define PKA_WEIGHT_MASK     0xFFu

// =============================================================================
// Opcodes, curves and key types
// =============================================================================

#define PKA_OP_RSA_PUB      0x01u
#define PKA_OP_RSA_CRT      0x02u
#define PKA_OP_DH           0x03u
#define PKA_OP_ECDSA_SIGN   0x10u
#define PKA_OP_ECDSA_VERIFY 0x11u
#define PKA_OP_ECDH         0x12u
#define PKA_OP_X25519       0x13u
#define PKA_OP_MOD_MUL      0x20u
#define PKA_OP_MOD_EXP      0x21u
#define PKA_OP_MOD_INV      0x22u
#define PKA_OP_MOD_RED      0x23u

#define PKA_CURVE_P256   0u
#define PKA_CURVE_P384   1u
#define PKA_CURVE_P521   2u
#define PKA_CURVE_X25519 3u

#define PKA_KEY_NONE    0u
#define PKA_KEY_RSA_CRT 1u
#define PKA_KEY_DH      2u
#define PKA_KEY_ECC     3u
#define PKA_KEY_X25519  4u

// =============================================================================
// Status codes
// =============================================================================

#define PKA_ST_OK          0x00u
#define PKA_ST_SIG_INVALID 0x01u
#define PKA_ST_SIGN_RETRY  0x02u

#define PKA_ST_ZERO_MODULUS    0x10u
#define PKA_ST_EVEN_MODULUS    0x11u
#define PKA_ST_SIZE_RANGE      0x12u
#define PKA_ST_OPERAND_RANGE   0x13u
#define PKA_ST_ZERO_EXPONENT   0x14u
#define PKA_ST_SCALAR_RANGE    0x15u
#define PKA_ST_SIG_RANGE       0x16u
#define PKA_ST_POINT_OFF_CURVE 0x17u
#define PKA_ST_POINT_INFINITY  0x18u
#define PKA_ST_X25519_ZERO     0x19u
#define PKA_ST_SLOT_EMPTY      0x1Au
#define PKA_ST_SLOT_UNGRANTED  0x1Bu
#define PKA_ST_SLOT_TYPE       0x1Cu
#define PKA_ST_RESERVED_BITS   0x1Du
#define PKA_ST_BAD_OPCODE      0x1Eu
#define PKA_ST_MISALIGNED      0x1Fu
#define PKA_ST_OPERAND_LONG    0x20u
#define PKA_ST_RESULT_LENGTH   0x21u
#define PKA_ST_MODULUS_LENGTH  0x22u
#define PKA_ST_NOT_INVERTIBLE  0x23u
#define PKA_ST_BAD_CURVE       0x24u

#define PKA_ST_AXI_READ       0x40u
#define PKA_ST_AXI_WRITE      0x41u
#define PKA_ST_OPMEM_PARITY   0x42u
#define PKA_ST_KEY_PARITY     0x43u
#define PKA_ST_ENTROPY        0x44u
#define PKA_ST_ABORTED        0x45u
#define PKA_ST_WATCHDOG       0x46u
#define PKA_ST_VERIFY_FAIL    0x47u
#define PKA_ST_RESULT_RANGE   0x48u
#define PKA_ST_CURVE_RECHECK  0x49u
#define PKA_ST_STATE_MISMATCH 0x4Au
#define PKA_ST_SLOT_OWNER     0x4Bu
#define PKA_ST_WINDOW_ADDR    0x4Cu
#define PKA_ST_SECRET_TAG     0x4Du

// Input errors are 0x10..0x3F, faults 0x40..0x7F
#define PKA_ST_IS_INPUT_ERROR(s) ((s) >= 0x10u && (s) <= 0x3Fu)
#define PKA_ST_IS_FAULT(s)       ((s) >= 0x40u && (s) <= 0x7Fu)

// =============================================================================
// Descriptor, eight little-endian 64-bit words
// =============================================================================

typedef struct {
  uint64_t word0;        // opcode, slot, curve, size_bits, tag
  uint64_t in0_addr;
  uint32_t in0_len;
  uint32_t in1_len;
  uint64_t in1_addr;
  uint64_t in2_addr;
  uint32_t in2_len;
  uint32_t result_len;
  uint64_t result_addr;
  uint64_t reserved7;    // must be zero
} pka_desc_t;

#define PKA_DESC_OPCODE_SHIFT 0
#define PKA_DESC_OPCODE_MASK  0x00000000000000FFull
#define PKA_DESC_SLOT_SHIFT   8
#define PKA_DESC_SLOT_MASK    0x0000000000000F00ull
#define PKA_DESC_CURVE_SHIFT  12
#define PKA_DESC_CURVE_MASK   0x000000000000F000ull
#define PKA_DESC_SIZE_SHIFT   16
#define PKA_DESC_SIZE_MASK    0x000000001FFF0000ull
#define PKA_DESC_RSVD0_MASK   0x00000000E0000000ull
#define PKA_DESC_TAG_SHIFT    32
#define PKA_DESC_TAG_MASK     0xFFFFFFFF00000000ull

static inline uint64_t pka_desc_word0(uint32_t opcode, uint32_t slot, uint32_t curve,
                                      uint32_t size_bits, uint32_t tag) {
  return ((uint64_t)(opcode & 0xFFu) << PKA_DESC_OPCODE_SHIFT) |
         ((uint64_t)(slot & 0xFu) << PKA_DESC_SLOT_SHIFT) |
         ((uint64_t)(curve & 0xFu) << PKA_DESC_CURVE_SHIFT) |
         ((uint64_t)(size_bits & 0x1FFFu) << PKA_DESC_SIZE_SHIFT) |
         ((uint64_t)tag << PKA_DESC_TAG_SHIFT);
}

// =============================================================================
// Completion record, 16 bytes
// =============================================================================

typedef struct {
  uint32_t tag;          // 0 after a descriptor read error
  uint16_t index;        // descriptor index in the submission ring
  uint8_t  status;
  uint8_t  phase;        // bit 0, bits 7:1 zero
  uint32_t cycles;       // compute cycles, 0 without compute
  uint8_t  ring;
  uint8_t  reserved[3];
} pka_record_t;

#define PKA_RECORD_PHASE 0x01u

// =============================================================================
// Key-load header beat
// =============================================================================

#define PKA_KEY_HDR_TYPE_SHIFT  0
#define PKA_KEY_HDR_TYPE_MASK   0x00000000000000FFull
#define PKA_KEY_HDR_SIZE_SHIFT  8
#define PKA_KEY_HDR_SIZE_MASK   0x00000000001FFF00ull
#define PKA_KEY_HDR_CURVE_SHIFT 24
#define PKA_KEY_HDR_CURVE_MASK  0x000000000F000000ull
#define PKA_KEY_HDR_WORDS_SHIFT 32
#define PKA_KEY_HDR_WORDS_MASK  0x000000FF00000000ull

static inline uint64_t pka_key_header(uint32_t key_type, uint32_t size_bits, uint32_t curve,
                                      uint32_t words) {
  return ((uint64_t)(key_type & 0xFFu) << PKA_KEY_HDR_TYPE_SHIFT) |
         ((uint64_t)(size_bits & 0x1FFFu) << PKA_KEY_HDR_SIZE_SHIFT) |
         ((uint64_t)(curve & 0xFu) << PKA_KEY_HDR_CURVE_SHIFT) |
         ((uint64_t)(words & 0xFFu) << PKA_KEY_HDR_WORDS_SHIFT);
}

#endif
