// =============================================================================
// pri_mont_pkg.sv : Montgomery array local types
// =============================================================================

package pri_mont_pkg;

  localparam int unsigned MulStages = 5;

  typedef enum logic [0:0] {
    CO_NPRIME  = 1'b0,
    CO_PRODUCT = 1'b1
  } core_op_e;

  typedef enum logic [1:0] {
    OS_A = 2'd0,
    OS_B = 2'd1,
    OS_C = 2'd2,
    OS_N = 2'd3
  } operand_sel_e;

endpackage
