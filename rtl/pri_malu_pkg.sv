// =============================================================================
// pri_malu_pkg.sv : modular ALU widths, decode and tags
// =============================================================================

package pri_malu_pkg;

  import pri_pkg::*;

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned NumCands = 3;
  localparam int unsigned NumSigns = NumCands - 1;
  localparam int unsigned NumOperands = 3;
  localparam int unsigned NumEntries = 2;
  localparam int unsigned NumGroups = MaxWords / NumBanks;
  localparam int unsigned GroupW = $clog2(NumGroups);
  localparam int unsigned LaneW = $clog2(NumBanks);
  localparam int unsigned ChunkW = 4;
  localparam int unsigned NumChunks = WordW / ChunkW;
  localparam int unsigned GroupChunks = NumBanks * NumChunks;
  localparam int unsigned PrefixLevels = $clog2(GroupChunks);
  localparam int unsigned RowW = OpmemAddrW - LaneW;
  localparam int unsigned ModDepth = 2 * NumGroups;
  localparam int unsigned ModAddrW = $clog2(ModDepth);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CreditW = $clog2(QueueDepth + 1);
  localparam int unsigned ReadStateW = 6 + GroupW + NumBanks + CreditW;
  localparam int unsigned StoreWords = 16;
  localparam int unsigned StoreRows = StoreWords / NumBanks;
  localparam int unsigned StoreRowW = $clog2(StoreRows);

  typedef logic [GroupW-1:0] group_t;
  typedef logic [LaneW-1:0] lane_t;
  typedef logic [NumBanks-1:0] lanes_t;
  typedef logic [1:0] operand_t;
  typedef logic [1:0] cand_t;
  typedef logic [2:0] count_t;
  typedef logic [ChunkW-1:0] chunk_t;
  typedef logic [GroupChunks-1:0] chunk_bits_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic [ModAddrW-1:0] mod_addr_t;
  typedef logic [CreditW-1:0] credit_t;
  typedef word_t [NumBanks-1:0] group_data_t;
  typedef logic [NumOperands-1:0] sources_t;
  typedef logic [StoreRowW-1:0] store_row_t;

  // Addend of a candidate: 0, N, -N or 2N
  typedef enum logic [1:0] {
    ADD_NONE    = 2'd0,
    ADD_MOD     = 2'd1,
    ADD_NEG_MOD = 2'd2,
    ADD_TWO_MOD = 2'd3
  } addend_e;

  // Read passes of a command
  typedef enum logic [1:0] {
    RP_MAIN  = 2'd0,
    RP_REDO  = 2'd1,
    RP_FLUSH = 2'd2
  } read_phase_e;

  typedef struct packed {
    logic [1:0] operands;   // operand groups read per word group
    logic       writes;
    logic       use_b;
    logic       neg_b;
    logic       use_c;
    logic       modular;    // candidates a +/- b - c + kN
    logic       k_low;      // k = -1, 0, 1 rather than 0, 1, 2
    logic       halve;
    logic       select;
    logic       imm;
    logic       load_mod;
    logic       stream;     // writes every group as it is read
    logic       modulus;    // reads the modulus copy
    logic       flag_cmp;
    logic       flag_zero;
  } decode_t;

  typedef struct packed {
    logic     valid;
    logic     entry;
    operand_t operand;
    lane_t    rotate;       // lane of word 0 of the group in this operand
    lanes_t   lanes;        // lanes granted
    logic     complete;     // last read of the group
    logic     modulus;      // group reads the modulus copy
    logic     load;         // group writes the modulus copy
    logic     flush;
    logic     redo;
    group_t   group;
    logic     last;         // last group of the main pass
    lanes_t   needed;       // word positions of the group below s
    sources_t chain;        // operands copied from result stores
    logic     push;         // group leaves an entry in the write queue
    logic     done;         // last entry of the command
    group_t   write_group;
    lanes_t   write_lanes;
  } tag_t;

  typedef struct packed {
    logic zero;
    logic odd;
    logic less;
    logic equal;
  } flags_t;

  typedef struct packed {
    owner_e      owner;
    row_t        row;
    lanes_t      lanes;
    logic        done;
    flags_t      flags;
    lanes_t      parity;
    group_data_t data;
  } write_t;

  // ===========================================================================
  // Decode
  // ===========================================================================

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
        result.flag_cmp = 1'b1;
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
        result.stream   = 1'b1;
      end
      MA_ZERO: begin
        result.operands  = 2'd1;
        result.flag_zero = 1'b1;
      end
      MA_IMM: begin
        result.writes = 1'b1;
        result.imm    = 1'b1;
        result.stream = 1'b1;
      end
      MA_COPY: begin
        result.operands = 2'd1;
        result.writes   = 1'b1;
        result.stream   = 1'b1;
      end
      default: result = '0;
    endcase
    result.modulus = result.modular || result.halve;
    return result;
  endfunction

  // ===========================================================================
  // Sources and tags
  // ===========================================================================

  // Each function reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */

  // Operands a command reads, a first
  function automatic sources_t used_sources(decode_t dec);
    case (dec.operands)
      2'd1:    return 3'b001;
      2'd2:    return 3'b011;
      2'd3:    return 3'b111;
      default: return 3'b000;
    endcase
  endfunction

  function automatic sources_t chained_sources(malu_cmd_t cmd, decode_t dec);
    return used_sources(dec) & {cmd.src_c.chain, cmd.src_b.chain, cmd.src_a.chain};
  endfunction

  function automatic mont_src_t source(malu_cmd_t cmd, int unsigned index);
    case (index)
      1:       return cmd.src_b;
      2:       return cmd.src_c;
      default: return cmd.src_a;
    endcase
  endfunction

  function automatic chain_tag_t result_tag(malu_cmd_t cmd);
    chain_tag_t tag;
    tag.owner    = cmd.owner;
    tag.producer = CP_ALU;
    tag.seq      = cmd.seq;
    return tag;
  endfunction

  // A result goes into the store when it is written and fits an entry
  function automatic logic storable(malu_cmd_t cmd, decode_t dec);
    return dec.writes && (cmd.words <= word_count_t'(StoreWords));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Addend of each candidate. A halving adds N to its second candidate and
  // picks it when the operand is odd.
  function automatic addend_e cand_addend(logic modular, logic k_low, logic halve,
                                          int unsigned cand);
    if (modular) begin
      if (k_low) begin
        case (cand)
          0:       return ADD_NEG_MOD;
          1:       return ADD_NONE;
          default: return ADD_MOD;
        endcase
      end
      case (cand)
        0:       return ADD_NONE;
        1:       return ADD_MOD;
        default: return ADD_TWO_MOD;
      endcase
    end
    if (halve && (cand == 1)) return ADD_MOD;
    return ADD_NONE;
  endfunction

endpackage
