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
    OS_N = 2'd3
  } operand_sel_e;

  // ===========================================================================
  // Half engine
  // ===========================================================================

  typedef enum logic [3:0] {
    HS_IDLE     = 4'd0,
    HS_SEED     = 4'd1,
    HS_NP_MUL   = 4'd2,
    HS_NP_MUL2  = 4'd3,
    HS_NP_WAIT  = 4'd4,
    HS_NP_STORE = 4'd5,
    HS_NP_DONE  = 4'd6,
    HS_A        = 4'd7,
    HS_LOW      = 4'd8,
    HS_Q2       = 4'd9,
    HS_M_WAIT   = 4'd10,
    HS_MN       = 4'd11,
    HS_FINAL    = 4'd12,
    HS_OUT      = 4'd13,
    HS_DONE     = 4'd14
  } half_state_e;

  typedef enum logic [2:0] {
    IK_NONE  = 3'd0,
    IK_A     = 3'd1,
    IK_MN    = 3'd2,
    IK_Q1    = 3'd3,
    IK_Q2    = 3'd4,
    IK_SHORT = 3'd5
  } issue_kind_e;

  // One issue cycle, carried beside the lane pipeline
  typedef struct packed {
    logic        valid;
    logic        context_id;
    issue_kind_e kind;
    logic [6:0]  cycle;
    logic        first;
    logic        last;
    logic [2:0]  shift;
    logic        newton;
    logic        addend;
  } issue_tag_t;

  // Levels of a 3:2 tree reducing terms to two vectors
  function automatic int unsigned tree_levels(int unsigned terms);
    int unsigned count;
    int unsigned level;
    count = terms;
    level = 0;
    while (count > 2) begin
      count = count - count / 3;
      level++;
    end
    return level;
  endfunction

  // Cycles from column terms to the resolved word and carry, with a register
  // after every stage_levels levels of the tree
  function automatic int unsigned column_latency(int unsigned terms, int unsigned stage_levels);
    int unsigned stages;
    stages = (tree_levels(terms) + stage_levels - 1) / stage_levels;
    return ((stages == 0) ? 1 : stages) + 1;
  endfunction

  // Partial product l of a truncated block product multiplies digit
  // pair_a(l) of one factor by digit pair_b(l) of the other. The quotient
  // issue and the quotient sum must agree on this order.
  function automatic int unsigned pair_a(int unsigned digits, int unsigned index);
    int unsigned count;
    count = 0;
    for (int unsigned a = 0; a < digits; a++) begin
      for (int unsigned b = 0; b < digits - a; b++) begin
        if (count == index) return a;
        count++;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned pair_b(int unsigned digits, int unsigned index);
    int unsigned count;
    count = 0;
    for (int unsigned a = 0; a < digits; a++) begin
      for (int unsigned b = 0; b < digits - a; b++) begin
        if (count == index) return b;
        count++;
      end
    end
    return 0;
  endfunction

endpackage
