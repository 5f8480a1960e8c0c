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
    PhIdle,
    PhCheckModulus,
    PhCheckRangeA,
    PhCheckRangeB,
    PhCheckExponent,
    PhCheckInverse,
    PhLoadAlu,
    PhLoadMont,
    PhInvTwo,
    PhInvZero,
    PhInvExponent,
    PhInvTop,
    PhInvLength,
    PhSeed,
    PhDouble,
    PhSquareR2,
    PhOne,
    PhMulEnter,
    PhMulProduct,
    PhRedCopy,
    PhRedHigh,
    PhRedLow,
    PhRedExit,
    PhRedAdd,
    PhTableEnter,
    PhTableSquare,
    PhTableNext,
    PhToken,
    PhSquare,
    PhMultiply,
    PhExit,
    PhRange,
    PhDone
  } phase_e;

  // Unit that takes the command of a phase
  typedef enum logic [1:0] {
    UnitNone,
    UnitAlu,
    UnitMont
  } unit_e;

endpackage
