// =============================================================================
// regs_layout.c : compile-time layout checks of the register header
// =============================================================================

#include <assert.h>
#include <stddef.h>
#include "primrose_pka_regs.h"

static_assert(sizeof(pka_desc_t) == PKA_DESC_BYTES, "descriptor size");
static_assert(offsetof(pka_desc_t, in0_addr) == 8, "in0_addr");
static_assert(offsetof(pka_desc_t, in0_len) == 16, "in0_len");
static_assert(offsetof(pka_desc_t, in1_len) == 20, "in1_len");
static_assert(offsetof(pka_desc_t, in1_addr) == 24, "in1_addr");
static_assert(offsetof(pka_desc_t, in2_addr) == 32, "in2_addr");
static_assert(offsetof(pka_desc_t, in2_len) == 40, "in2_len");
static_assert(offsetof(pka_desc_t, result_len) == 44, "result_len");
static_assert(offsetof(pka_desc_t, result_addr) == 48, "result_addr");
static_assert(offsetof(pka_desc_t, reserved7) == 56, "reserved7");

static_assert(sizeof(pka_record_t) == PKA_RECORD_BYTES, "record size");
static_assert(offsetof(pka_record_t, index) == 4, "index");
static_assert(offsetof(pka_record_t, status) == 6, "status");
static_assert(offsetof(pka_record_t, phase) == 7, "phase");
static_assert(offsetof(pka_record_t, cycles) == 8, "cycles");
static_assert(offsetof(pka_record_t, ring) == 12, "ring");

static_assert(PKA_RING_REG(7, PKA_RR_STATUS) == 0x2ECu, "last ring register");
static_assert(PKA_REG_SLOT_GRANT(15) == 0x07Cu, "last grant register");
static_assert((PKA_DESC_SIZE_MASK >> PKA_DESC_SIZE_SHIFT) == 0x1FFFu, "size field");
