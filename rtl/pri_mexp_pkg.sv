// =============================================================================
// pri_mexp_pkg.sv : sequencer phases and fixed array settings
// =============================================================================

package pri_mexp_pkg;

  import pri_pkg::*;

  // ===========================================================================
  // Settings and types
  // ===========================================================================

  localparam logic [1:0] MontSlot = 2'd0;
  localparam logic [1:0] ModId = 2'd1;
  localparam logic ModContext = 1'b0;
  localparam int unsigned TableW = WidthMax - 1;

  typedef logic [TableW-1:0] table_index_t;

  typedef enum logic [5:0] {
    PH_IDLE,
    PH_CHECK_MODULUS,
    PH_CHECK_RANGE_A,
    PH_CHECK_RANGE_B,
    PH_CHECK_EXPONENT,
    PH_CHECK_INVERSE,
    PH_LOAD_ALU,
    PH_LOAD_MONT,
    PH_INV_TWO,
    PH_INV_ZERO,
    PH_INV_EXPONENT,
    PH_INV_TOP,
    PH_INV_LENGTH,
    PH_SEED,
    PH_DOUBLE,
    PH_SQUARE_R2,
    PH_ONE,
    PH_MUL_ENTER,
    PH_MUL_PRODUCT,
    PH_RED_COPY,
    PH_RED_HIGH,
    PH_RED_LOW,
    PH_RED_EXIT,
    PH_RED_ADD,
    PH_TABLE_ENTER,
    PH_TABLE_SQUARE,
    PH_TABLE_NEXT,
    PH_TOKEN,
    PH_SQUARE,
    PH_MULTIPLY,
    PH_EXIT,
    PH_RANGE,
    PH_DRAIN,
    PH_DONE
  } phase_e;

  // Unit that takes the command of a phase
  typedef enum logic [1:0] {
    UNIT_NONE,
    UNIT_ALU,
    UNIT_MONT
  } unit_e;

  // ===========================================================================
  // Private-key programs
  // ===========================================================================

  // Modulus identifiers of the array contexts
  localparam logic [1:0] ModIdN = 2'd1;
  localparam logic [1:0] ModIdP = 2'd2;
  localparam logic [1:0] ModIdQ = 2'd3;

  // The p and q ladders run side by side on contexts 0 and 1 up to this
  // size, and one after the other on context 0 above it
  localparam int unsigned DualMaxWords = 16;

  // Side by side, the second ladder's first step waits 8 (s - LagFreeWords)
  // cycles after the first ladder's, so the step boundaries of the two
  // contexts fall apart. Up to LagFreeWords the steps are latency bound and
  // gain nothing from the lag.
  localparam int unsigned LagFreeWords = 8;

  // Verify-after-sign: one ladder step for each bit of the 64-bit e field
  localparam int unsigned VerifySteps = 64;

  // Regions of a program. RSA_CRT uses every name. DH maps the first-prime
  // names onto its own registers (see the region table in pri_mexp_priv).
  typedef enum logic [5:0] {
    PR_M,
    PR_KP,
    PR_KQ,
    PR_KDP,
    PR_KDQ,
    PR_KQINV,
    PR_KN,
    PR_KE,
    PR_R2N,
    PR_SIG,
    PR_DPB,
    PR_DQB,
    PR_YH,
    PR_MH,
    PR_LP0,
    PR_LP1,
    PR_LQ0,
    PR_LQ1,
    PR_R2P,
    PR_ONEP,
    PR_R2Q,
    PR_LP2,
    PR_LP3,
    PR_LQ2,
    PR_LQ3,
    PR_T0,
    PR_T1,
    PR_T2,
    PR_T3,
    PR_T4,
    PR_T5,
    PR_T6,
    PR_YHI,
    PR_MHI,
    PR_RAND0,
    PR_RAND1
  } prog_region_e;

  // The table has an entry for every code, so no read of it can fall off
  // its end; the codes past PR_RAND1 stay at the window base
  localparam int unsigned NumProgRegions = 1 << $bits(prog_region_e);

  typedef enum logic [3:0] {
    SK_ALU,
    SK_MUL,
    SK_LOAD,
    SK_BLIND,
    SK_PAIR,
    SK_SYNC,
    SK_LADDER,
    SK_CHECK,
    SK_END
  } step_kind_e;

  // Operand length of a step
  typedef enum logic [1:0] {
    SZ_N,      // sn words
    SZ_P,      // sp words
    SZ_N_PAD,  // pad4(sn) words, to clear a region with its padding
    SZ_FOUR
  } step_size_e;

  typedef enum logic [2:0] {
    IM_ZERO,
    IM_ONE,
    IM_TOP,    // 2^(size_bits - 1)
    IM_LIMIT,  // 2^size_bits
    IM_SEED    // 2^(128 (2 sp - sn)), seed of R_p^4 mod N
  } step_imm_e;

  // What an ALU step's flags record
  typedef enum logic [2:0] {
    FR_NONE,
    FR_MODULUS,    // zero or even modulus
    FR_BELOW_LEN,  // less: modulus shorter than size_bits
    FR_ABOVE_LEN,  // not less: modulus longer than size_bits
    FR_RANGE_IN,   // not less: input not below its modulus
    FR_EXPONENT,   // zero exponent
    FR_EQUAL,      // verify compare
    FR_RANGE_OUT   // less: result below its modulus
  } flag_rule_e;

  typedef enum logic [1:0] {
    MD_N,
    MD_P,
    MD_Q
  } step_modulus_e;

  typedef enum logic [1:0] {
    RP_ONCE,
    RP_DOUBLE,  // 64 s + s - size_bits + 1 doublings of R mod N
    RP_SQUARE   // six squarings alternating between a and dest
  } step_repeat_e;

  typedef enum logic [2:0] {
    CD_ALWAYS,
    CD_PARTIAL,  // size_bits not a multiple of 64
    CD_DUAL,     // ladders side by side
    CD_SINGLE,   // ladders one after the other
    CD_SPLIT,    // 2 sp differs from sn
    CD_EVEN      // 2 sp equals sn, so R_p^4 mod N is R^2 mod N
  } step_cond_e;

  typedef enum logic [1:0] {
    LD_BOTH,
    LD_FIRST,
    LD_SECOND,
    LD_VERIFY   // s^e mod N over the 64 bits of e, on the first ladder
  } step_ladder_e;

  typedef struct packed {
    step_kind_e    kind;
    malu_op_e      alu_op;
    prog_region_e  a;
    prog_region_e  b;
    prog_region_e  c;
    prog_region_e  dest;
    prog_region_e  dest_b;
    step_size_e    size;
    step_imm_e     imm;
    flag_rule_e    rule;
    step_modulus_e modulus;
    logic          posted;       // go on once issued, without the done
    step_repeat_e  repeat_mode;
    step_cond_e    cond;
    step_ladder_e  ladders;
  } prog_step_t;

  localparam int unsigned ProgCounterW = 7;

  // One ladder: exponent, four registers (two sets of R0 and R1), size,
  // array context, and the word, bit and count of its steps
  typedef struct packed {
    opmem_addr_t       exponent;
    opmem_addr_t [3:0] regs;
    word_count_t       words;
    logic              context1;
    logic [1:0]        mod_id;
    word_count_t       top_word;
    logic [5:0]        top_bit;
    size_bits_t        steps;
  } ladder_cfg_t;

endpackage
