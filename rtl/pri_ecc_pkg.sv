// =============================================================================
// pri_ecc_pkg.sv : point sequencer types, registers and micro-instructions
// =============================================================================

package pri_ecc_pkg;

  import pri_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned EccRegs = 24;
  localparam int unsigned EccRegW = 5;
  localparam int unsigned RomAddrW = 8;
  localparam int unsigned ExpIndexW = 10;  // bit index into p - 2, up to 520
  localparam int unsigned StackDepth = 4;
  localparam int unsigned StackPtrW = 3;
  localparam int unsigned AluSlots = 4;  // ALU commands in flight
  localparam int unsigned AluCountW = 3;
  localparam int unsigned NumConsts = 9;
  localparam int unsigned ConstW = 4;
  localparam int unsigned RowW = 2;  // four-word rows of one constant, up to 3

  // The array and ALU contexts that hold p
  localparam logic [1:0] EccModId = 2'd2;
  localparam logic EccAluContext = 1'b1;

  typedef logic [EccRegW-1:0] ecc_reg_t;
  typedef logic [EccRegs-1:0] reg_mask_t;
  typedef logic [RomAddrW-1:0] rom_addr_t;
  typedef logic [ExpIndexW-1:0] exp_index_t;

  // ===========================================================================
  // Window registers
  // ===========================================================================

  // Register k starts at region_base(window, k, s), so the load stage's
  // RG_N, RG_A and RG_B are registers 0, 1 and 2. The whole map is kept here
  // for the ring and the later programs, so some names have no reader yet.
  /* verilator lint_off UNUSEDPARAM */
  localparam ecc_reg_t RegIo0 = 5'd0;
  localparam ecc_reg_t RegIo1 = 5'd1;
  localparam ecc_reg_t RegIo2 = 5'd2;
  localparam ecc_reg_t RegIo3 = 5'd3;
  localparam ecc_reg_t RegIo4 = 5'd4;
  localparam ecc_reg_t RegIo5 = 5'd5;

  // Point accumulator (Montgomery domain, Jacobian)
  localparam ecc_reg_t RegX = 5'd6;
  localparam ecc_reg_t RegY = 5'd7;
  localparam ecc_reg_t RegZ = 5'd8;

  // Scratch
  localparam ecc_reg_t RegW0 = 5'd9;
  localparam ecc_reg_t RegW1 = 5'd10;
  localparam ecc_reg_t RegW2 = 5'd11;
  localparam ecc_reg_t RegW3 = 5'd12;
  localparam ecc_reg_t RegW4 = 5'd13;
  localparam ecc_reg_t RegW5 = 5'd14;

  // Curve constants, placed by the constant writer
  localparam ecc_reg_t RegConst = 5'd15;
  localparam ecc_reg_t RegP = 5'd15;
  localparam ecc_reg_t RegN = 5'd16;
  localparam ecc_reg_t RegA = 5'd17;
  localparam ecc_reg_t RegB = 5'd18;
  localparam ecc_reg_t RegGx = 5'd19;
  localparam ecc_reg_t RegGy = 5'd20;
  localparam ecc_reg_t RegC = 5'd21;
  localparam ecc_reg_t RegR2 = 5'd22;
  localparam ecc_reg_t RegOne = 5'd23;
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Curve table
  // ===========================================================================

  // Constants in window order from RegConst. Curve25519 keeps a24 in the
  // a slot and the base u in the Gx slot.
  typedef enum logic [ConstW-1:0] {
    K_P   = 4'd0,  // p
    K_N   = 4'd1,  // n
    K_A   = 4'd2,  // a R mod p
    K_B   = 4'd3,  // b R mod p
    K_GX  = 4'd4,  // Gx R mod p
    K_GY  = 4'd5,  // Gy R mod p
    K_C   = 4'd6,  // ceil(2^(t+65) / n), t = bitlen(n)
    K_R2  = 4'd7,  // R^2 mod p
    K_ONE = 4'd8   // R mod p
  } const_e;

  typedef struct packed {
    logic        known;        // the curve number is in the table
    logic        weierstrass;  // short Weierstrass form
    logic        a_minus3;     // a = p - 3
    word_count_t words;
    exp_index_t  exp_top;      // index of the top bit of p - 2
  } curve_info_t;

  typedef struct packed {
    curve_e      curve;
    opmem_addr_t dest;   // address of K_P, on a four-word boundary
  } const_req_t;

  // ===========================================================================
  // Program entries
  // ===========================================================================

  typedef enum logic [2:0] {
    EP_VALIDATE     = 3'd0,  // affine (R0, R1): range, infinity, on-curve checks
    EP_DOUBLE       = 3'd1,  // Jacobian (R0, R1, R2) doubled in place
    EP_ADD          = 3'd2,  // (R0, R1, R2) + (R3, R4, R5) into (R0, R1, R2)
    EP_AFFINE       = 3'd3,  // Jacobian (R0, R1, R2) to affine (R0, R1)
    EP_ECDSA_SIGN   = 3'd4,  // the job programs, one per curve opcode
    EP_ECDSA_VERIFY = 3'd5,
    EP_ECDH         = 3'd6,
    EP_X25519       = 3'd7
  } ecc_entry_e;

  // ===========================================================================
  // Micro-instructions
  // ===========================================================================

  typedef enum logic [3:0] {
    UO_MUL    = 4'd0,  // dest = a * b * R^-1 mod p on a free array slot
    UO_ALU    = 4'd1,  // ALU command alu_op
    UO_MODL   = 4'd2,  // load p into array slot `slot` when the slot is ours
    UO_JUMP   = 4'd3,
    UO_CALL   = 4'd4,
    UO_RET    = 4'd5,
    UO_BRANCH = 4'd6,  // on cond, after every command has finished
    UO_SETC   = 4'd7,  // counter = exp_top
    UO_LOOP   = 4'd8,  // counter != 0: counter - 1 and jump
    UO_END    = 4'd9   // finish with status, after every command
  } uop_e;

  typedef enum logic [2:0] {
    CD_ZERO      = 3'd0,
    CD_NONZERO   = 3'd1,
    CD_LESS      = 3'd2,
    CD_NOT_LESS  = 3'd3,
    CD_EQUAL     = 3'd4,
    CD_NOT_EQUAL = 3'd5,
    CD_A_MINUS3  = 3'd6
  } cond_e;

  // Select bit of MA_SELECT
  typedef enum logic [1:0] {
    SL_ZERO = 2'd0,
    SL_ONE  = 2'd1,
    SL_EXP  = 2'd2   // bit `counter` of p - 2
  } select_src_e;

  typedef struct packed {
    uop_e        op;
    malu_op_e    alu_op;
    ecc_reg_t    dest;
    ecc_reg_t    src_a;
    ecc_reg_t    src_b;
    ecc_reg_t    src_c;
    select_src_e select;
    logic        imm_one;  // MA_IMM writes 1, else 0
    logic        range;    // MA_CMP is a result range check against p
    cond_e       cond;
    logic [1:0]  slot;
    status_e     status;
    rom_addr_t   target;
  } uinstr_t;

  // ===========================================================================
  // Instruction builders for the ROM
  // ===========================================================================

  function automatic uinstr_t u_nop();
    uinstr_t instr;
    instr        = '0;
    instr.op     = UO_JUMP;
    instr.status = ST_OK;
    return instr;
  endfunction

  function automatic uinstr_t u_mul(ecc_reg_t dest, ecc_reg_t src_a, ecc_reg_t src_b);
    uinstr_t instr;
    instr       = u_nop();
    instr.op    = UO_MUL;
    instr.dest  = dest;
    instr.src_a = src_a;
    instr.src_b = src_b;
    return instr;
  endfunction

  function automatic uinstr_t u_alu(malu_op_e alu_op, ecc_reg_t dest, ecc_reg_t src_a,
                                    ecc_reg_t src_b, ecc_reg_t src_c);
    uinstr_t instr;
    instr        = u_nop();
    instr.op     = UO_ALU;
    instr.alu_op = alu_op;
    instr.dest   = dest;
    instr.src_a  = src_a;
    instr.src_b  = src_b;
    instr.src_c  = src_c;
    return instr;
  endfunction

  function automatic uinstr_t u_add(ecc_reg_t dest, ecc_reg_t src_a, ecc_reg_t src_b);
    return u_alu(MA_ADD, dest, src_a, src_b, src_b);
  endfunction

  function automatic uinstr_t u_sub(ecc_reg_t dest, ecc_reg_t src_a, ecc_reg_t src_b);
    return u_alu(MA_SUB, dest, src_a, src_b, src_b);
  endfunction

  // dest = a - b - c
  function automatic uinstr_t u_sub2(ecc_reg_t dest, ecc_reg_t src_a, ecc_reg_t src_b,
                                     ecc_reg_t src_c);
    return u_alu(MA_SUB_SUB, dest, src_a, src_b, src_c);
  endfunction

  function automatic uinstr_t u_copy(ecc_reg_t dest, ecc_reg_t src_a);
    return u_alu(MA_COPY, dest, src_a, src_a, src_a);
  endfunction

  function automatic uinstr_t u_imm(ecc_reg_t dest, logic one);
    uinstr_t instr;
    instr         = u_alu(MA_IMM, dest, dest, dest, dest);
    instr.imm_one = one;
    return instr;
  endfunction

  // dest = bit ? b : a
  function automatic uinstr_t u_select(ecc_reg_t dest, ecc_reg_t src_a, ecc_reg_t src_b,
                                       select_src_e select);
    uinstr_t instr;
    instr        = u_alu(MA_SELECT, dest, src_a, src_b, src_b);
    instr.select = select;
    return instr;
  endfunction

  function automatic uinstr_t u_cmp(ecc_reg_t src_a, ecc_reg_t src_b, logic range);
    uinstr_t instr;
    instr       = u_alu(MA_CMP, src_a, src_a, src_b, src_b);
    instr.range = range;
    return instr;
  endfunction

  function automatic uinstr_t u_zero(ecc_reg_t src_a);
    return u_alu(MA_ZERO, src_a, src_a, src_a, src_a);
  endfunction

  function automatic uinstr_t u_load_alu();
    return u_alu(MA_LOAD_MOD, RegP, RegP, RegP, RegP);
  endfunction

  function automatic uinstr_t u_load_mont(logic [1:0] slot);
    uinstr_t instr;
    instr       = u_nop();
    instr.op    = UO_MODL;
    instr.dest  = RegP;
    instr.src_a = RegP;
    instr.src_b = RegP;
    instr.slot  = slot;
    return instr;
  endfunction

  function automatic uinstr_t u_flow(uop_e op, rom_addr_t target);
    uinstr_t instr;
    instr        = u_nop();
    instr.op     = op;
    instr.target = target;
    return instr;
  endfunction

  function automatic uinstr_t u_branch(cond_e cond, rom_addr_t target);
    uinstr_t instr;
    instr      = u_flow(UO_BRANCH, target);
    instr.cond = cond;
    return instr;
  endfunction

  function automatic uinstr_t u_end(status_e status);
    uinstr_t instr;
    instr        = u_nop();
    instr.op     = UO_END;
    instr.status = status;
    return instr;
  endfunction

endpackage
