// =============================================================================
// pri_malu_pkg.sv : modular ALU widths, decode and tags
// =============================================================================

package pri_malu_pkg;

  import pri_pkg::*;

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned NumCands = 3;
  localparam int unsigned NumOperands = 3;
  localparam int unsigned NumGroups = MaxWords / NumBanks;
  localparam int unsigned GroupW = $clog2(NumGroups);
  localparam int unsigned LaneW = $clog2(NumBanks);
  localparam int unsigned WordIndexW = $clog2(MaxWords);

  typedef logic [GroupW-1:0] group_t;
  typedef logic [LaneW-1:0] lane_t;
  typedef logic [WordIndexW-1:0] word_index_t;
  typedef logic [NumBanks-1:0] lanes_t;
  typedef logic [1:0] operand_t;
  typedef logic [1:0] cand_t;
  typedef logic [2:0] count_t;

  // Addend of a candidate: 0, N, -N or 2N
  typedef enum logic [1:0] {
    AddNone   = 2'd0,
    AddMod    = 2'd1,
    AddNegMod = 2'd2,
    AddTwoMod = 2'd3
  } addend_e;

  typedef struct packed {
    logic [1:0] operands;  // operand groups read per word group
    logic       writes;
    logic       use_b;
    logic       neg_b;
    logic       use_c;
    logic       modular;   // candidates a +/- b - c + kN
    logic       k_low;     // k = -1, 0, 1 rather than 0, 1, 2
    logic       halve;
    logic       select;
    logic       imm;
    logic       load_mod;
  } decode_t;

  typedef struct packed {
    logic     valid;
    logic     entry;
    group_t   group;
    operand_t operand;
    lanes_t   lanes;
    logic     complete;  // last operand group of the word group
    logic     last;      // last word group of the command
  } tag_t;

  typedef struct packed {
    logic zero;
    logic odd;
    logic less;
    logic equal;
  } flags_t;

  function automatic decode_t decode(malu_op_e op);
    decode_t result;
    result = '0;
    case (op)
      MA_LOAD_MOD: begin
        result.operands = 2'd1;
        result.load_mod = 1'b1;
      end
      MA_ADD: begin
        result.operands = 2'd2;
        result.writes   = 1'b1;
        result.use_b    = 1'b1;
        result.modular  = 1'b1;
        result.k_low    = 1'b1;
      end
      MA_SUB: begin
        result.operands = 2'd2;
        result.writes   = 1'b1;
        result.use_b    = 1'b1;
        result.neg_b    = 1'b1;
        result.modular  = 1'b1;
      end
      MA_ADD_SUB: begin
        result.operands = 2'd3;
        result.writes   = 1'b1;
        result.use_b    = 1'b1;
        result.use_c    = 1'b1;
        result.modular  = 1'b1;
        result.k_low    = 1'b1;
      end
      MA_SUB_SUB: begin
        result.operands = 2'd3;
        result.writes   = 1'b1;
        result.use_b    = 1'b1;
        result.neg_b    = 1'b1;
        result.use_c    = 1'b1;
        result.modular  = 1'b1;
      end
      MA_CMP: begin
        result.operands = 2'd2;
        result.use_b    = 1'b1;
        result.neg_b    = 1'b1;
      end
      MA_HALVE: begin
        result.operands = 2'd1;
        result.writes   = 1'b1;
        result.halve    = 1'b1;
      end
      MA_SELECT: begin
        result.operands = 2'd2;
        result.writes   = 1'b1;
        result.select   = 1'b1;
      end
      MA_ZERO: begin
        result.operands = 2'd1;
      end
      MA_IMM: begin
        result.writes = 1'b1;
        result.imm    = 1'b1;
      end
      MA_COPY: begin
        result.operands = 2'd1;
        result.writes   = 1'b1;
      end
      default: result = '0;
    endcase
    return result;
  endfunction

  function automatic group_t last_group(word_count_t words);
    return group_t'((words - word_count_t'(1)) >> LaneW);
  endfunction

  function automatic lanes_t lanes_needed(group_t group, word_count_t words);
    lanes_t needed;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      needed[lane] = word_count_t'({group, lane_t'(lane)}) < words;
    end
    return needed;
  endfunction

endpackage
