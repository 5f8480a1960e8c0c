// =============================================================================
// pri_ecc_pkg.sv : point sequencer types, registers and micro-instructions
// =============================================================================

package pri_ecc_pkg;

  import pri_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned EccRegs = 82;  // 82 registers of 12 words below word 992
  localparam int unsigned EccRegW = 7;
  localparam int unsigned RomAddrW = 10;  // upper half: the verify bank
  localparam int unsigned RomBankW = RomAddrW - 1;
  localparam int unsigned BitIndexW = 10;  // ladder bit index, up to 767
  localparam int unsigned StackDepth = 4;
  localparam int unsigned StackPtrW = 3;
  localparam int unsigned AluSlots = 4;  // ALU commands in flight
  localparam int unsigned AluCountW = 3;
  localparam int unsigned NumConsts = 13;
  localparam int unsigned ConstW = 4;
  localparam int unsigned RowW = 2;  // four-word rows of one constant, up to 3
  localparam int unsigned ImmIndexW = 4;
  localparam int unsigned NumMontSlots = 4;
  localparam int unsigned SlotEntries = 2 * NumMontSlots;  // running and waiting

  // Array modulus identifiers and the ALU context of the point sequencer
  localparam logic [1:0] EccModIdP = 2'd2;
  localparam logic [1:0] EccModIdN = 2'd3;
  localparam logic EccAluContext = 1'b1;

  // ECDSA_SIGN outcome for k, r or s zero (status code 0x02)
  localparam status_e StSignRetry = status_e'(8'h02);

  typedef logic [EccRegW-1:0] ecc_reg_t;
  typedef logic [EccRegs-1:0] reg_mask_t;
  typedef logic [RomAddrW-1:0] rom_addr_t;
  typedef logic [RomBankW-1:0] rom_bank_addr_t;
  typedef logic [BitIndexW-1:0] bit_index_t;

  // ===========================================================================
  // Window registers
  // ===========================================================================

  // Register k starts at region_base(window, k, s). Operand codes from
  // RegRandom name single words of the random area at window word 992:
  // RegRandom + i is word i, RegRandomHigh + i is word s + i. RegScalarHigh
  // is word s of RegScalar.
  /* verilator lint_off UNUSEDPARAM */
  localparam ecc_reg_t RegIo0 = 7'd0;
  localparam ecc_reg_t RegIo1 = 7'd1;
  localparam ecc_reg_t RegIo2 = 7'd2;
  localparam ecc_reg_t RegIo3 = 7'd3;
  localparam ecc_reg_t RegIo4 = 7'd4;
  localparam ecc_reg_t RegIo5 = 7'd5;

  // Ladder pairs. An instruction with swap set addresses X0/X1 and Y0/Y1
  // (Z0/Z1 in the X25519 ladder) through the scalar bit: index ^ bit. With
  // swap_prev it uses the bit of the step before the last UO_BIT.
  localparam ecc_reg_t RegX = 7'd6;
  localparam ecc_reg_t RegX1 = 7'd7;
  localparam ecc_reg_t RegY = 7'd8;
  localparam ecc_reg_t RegY1 = 7'd9;
  localparam ecc_reg_t RegZ = 7'd10;
  localparam ecc_reg_t RegSwapLow = 7'd6;
  localparam ecc_reg_t RegSwapHigh = 7'd9;

  function automatic logic pair_reg(ecc_reg_t index);
    return (index >= RegSwapLow) && (index <= RegSwapHigh);
  endfunction

  // Scratch
  localparam ecc_reg_t RegW0 = 7'd11;
  localparam ecc_reg_t RegW1 = 7'd12;
  localparam ecc_reg_t RegW2 = 7'd13;
  localparam ecc_reg_t RegW3 = 7'd14;

  // Curve constants, placed by the constant writer
  localparam ecc_reg_t RegConst = 7'd15;
  localparam ecc_reg_t RegP = 7'd15;
  localparam ecc_reg_t RegN = 7'd16;
  localparam ecc_reg_t RegA = 7'd17;
  localparam ecc_reg_t RegB = 7'd18;
  localparam ecc_reg_t RegGx = 7'd19;
  localparam ecc_reg_t RegGy = 7'd20;
  localparam ecc_reg_t RegC = 7'd21;
  localparam ecc_reg_t RegR2 = 7'd22;
  localparam ecc_reg_t RegOne = 7'd23;
  localparam ecc_reg_t RegR2N = 7'd24;
  localparam ecc_reg_t RegOneN = 7'd25;
  localparam ecc_reg_t RegPm2 = 7'd26;
  localparam ecc_reg_t RegNm2 = 7'd27;

  // Blinded scalar (two registers) and the service's four scratch registers
  localparam ecc_reg_t RegScalar = 7'd28;
  localparam ecc_reg_t RegSvcScratch = 7'd30;
  localparam ecc_reg_t RegSvcScratch2 = 7'd34;

  // Further scratch
  localparam ecc_reg_t RegW4 = 7'd38;
  localparam ecc_reg_t RegW5 = 7'd39;
  localparam ecc_reg_t RegW6 = 7'd40;
  localparam ecc_reg_t RegW7 = 7'd41;
  localparam ecc_reg_t RegW8 = 7'd42;
  localparam ecc_reg_t RegW9 = 7'd43;
  localparam ecc_reg_t RegW10 = 7'd44;
  localparam ecc_reg_t RegW11 = 7'd45;
  localparam ecc_reg_t RegW12 = 7'd46;
  localparam ecc_reg_t RegW13 = 7'd47;
  localparam ecc_reg_t RegW14 = 7'd48;
  localparam ecc_reg_t RegW15 = 7'd49;
  localparam ecc_reg_t RegW16 = 7'd50;
  localparam ecc_reg_t RegW17 = 7'd51;

  // Scalar values of ECDSA_SIGN, Montgomery form modulo n
  localparam ecc_reg_t RegK = 7'd52;
  localparam ecc_reg_t RegKInv = 7'd53;
  localparam ecc_reg_t RegE = 7'd54;
  localparam ecc_reg_t RegD = 7'd55;
  localparam ecc_reg_t RegR = 7'd56;
  localparam ecc_reg_t RegS = 7'd57;
  localparam ecc_reg_t RegSum = 7'd58;

  // Second co-Z Z register and the masked u of X25519
  localparam ecc_reg_t RegZ2 = 7'd59;
  localparam ecc_reg_t RegU = 7'd60;

  // Co-Z sum of XYCZ-ADDC and the scratch of XYCZ-ADD
  localparam ecc_reg_t RegSx = 7'd61;
  localparam ecc_reg_t RegSy = 7'd62;
  localparam ecc_reg_t RegV0 = 7'd63;
  localparam ecc_reg_t RegV1 = 7'd64;
  localparam ecc_reg_t RegV2 = 7'd65;
  localparam ecc_reg_t RegV3 = 7'd66;
  localparam ecc_reg_t RegV4 = 7'd67;
  localparam ecc_reg_t RegV5 = 7'd68;
  localparam ecc_reg_t RegV6 = 7'd69;

  // Folded secret scalar min(a, n - a), plain form
  localparam ecc_reg_t RegKFold = 7'd70;

  // Values of one co-Z ladder step, named as in the interface specification
  localparam ecc_reg_t RegCzF = RegW0;
  localparam ecc_reg_t RegCzC = RegW1;
  localparam ecc_reg_t RegCzE = RegW2;
  localparam ecc_reg_t RegCzDp = RegW3;
  localparam ecc_reg_t RegCzWb = RegW4;
  localparam ecc_reg_t RegCzWo = RegW5;
  localparam ecc_reg_t RegCzD = RegW6;
  localparam ecc_reg_t RegCzW = RegW7;
  localparam ecc_reg_t RegCzGp = RegW8;
  localparam ecc_reg_t RegCzG = RegW9;
  localparam ecc_reg_t RegCzDd = RegW10;
  localparam ecc_reg_t RegCzV = RegW11;
  localparam ecc_reg_t RegCzXs = RegW12;
  localparam ecc_reg_t RegCzXsd = RegW13;
  localparam ecc_reg_t RegCzPGp = RegW14;
  localparam ecc_reg_t RegCzPG = RegW15;
  localparam ecc_reg_t RegCzC2 = RegW16;
  localparam ecc_reg_t RegCzA1 = RegW17;
  localparam ecc_reg_t RegCzZt = RegZ2;
  localparam ecc_reg_t RegCzH = RegV0;
  localparam ecc_reg_t RegCzYs = RegV1;
  localparam ecc_reg_t RegCzSigma = RegV2;
  localparam ecc_reg_t RegCzD2 = RegV3;
  localparam ecc_reg_t RegCzVp = RegV4;
  localparam ecc_reg_t RegCzQ = RegV5;

  localparam ecc_reg_t RegLast = 7'd81;
  localparam ecc_reg_t RegScalarHigh = 7'd95;  // word s of the blinded scalar
  localparam ecc_reg_t RegRandom = 7'd96;
  localparam ecc_reg_t RegRandomHigh = 7'd112;
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Curve table
  // ===========================================================================

  // Constants in window order from RegConst. Curve25519 keeps a24 R in the
  // a slot, the base u in the Gx slot and zero in the n slots.
  typedef enum logic [ConstW-1:0] {
    K_P    = 4'd0,   // p
    K_N    = 4'd1,   // n
    K_A    = 4'd2,   // a R mod p
    K_B    = 4'd3,   // b R mod p
    K_GX   = 4'd4,   // Gx R mod p
    K_GY   = 4'd5,   // Gy R mod p
    K_C    = 4'd6,   // ceil(2^(t+65) / n), t = bitlen(n)
    K_R2   = 4'd7,   // R^2 mod p
    K_ONE  = 4'd8,   // R mod p
    K_R2N  = 4'd9,   // R^2 mod n
    K_ONEN = 4'd10,  // R mod n
    K_PM2  = 4'd11,  // p - 2
    K_NM2  = 4'd12   // n - 2
  } const_e;

  typedef struct packed {
    logic        known;        // the curve number is in the table
    logic        weierstrass;  // short Weierstrass form
    logic        a_minus3;     // a = p - 3
    word_count_t words;
    bit_index_t  ladder_top;   // first ladder bit: t + 64, or 254 for X25519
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

  typedef enum logic [4:0] {
    UO_MUL    = 5'd0,   // dest = a * b * R^-1 mod p (or n) on a free array slot
    UO_ALU    = 5'd1,   // ALU command alu_op
    UO_MODL   = 5'd2,   // load p (or n) into array slot `slot` when the slot is ours
    UO_JUMP   = 5'd3,
    UO_CALL   = 5'd4,
    UO_RET    = 5'd5,
    UO_BRANCH = 5'd6,   // on cond, after every command has finished
    UO_SETC   = 5'd7,   // counter = first ladder bit of the curve
    UO_LOOP   = 5'd8,   // counter != 0: counter - 1 and jump
    UO_END    = 5'd9,   // finish with status, after every command
    UO_BLIND  = 5'd10,  // BL_BLIND of src_a by n: dest, dest + 1
    UO_READ   = 5'd11,  // BL_READ of word imm_index of src_a into the read word
    UO_BIT    = 5'd12,  // ladder bit = bit `counter` of the scalar at src_a
    UO_SVC    = 5'd13,  // service call: dest = src_a^-1 mod p (or n), scratch src_b
    UO_SVCW   = 5'd14,  // wait for the service, end the job on its failure
    UO_SYNC   = 5'd15,  // wait until every command has finished
    UO_VERIFY = 5'd16   // pri_ecc_shamir command, function in imm_index
  } uop_e;

  typedef enum logic [3:0] {
    CD_ZERO        = 4'd0,
    CD_NONZERO     = 4'd1,
    CD_LESS        = 4'd2,
    CD_NOT_LESS    = 4'd3,
    CD_EQUAL       = 4'd4,
    CD_NOT_EQUAL   = 4'd5,
    CD_A_MINUS3    = 4'd6,
    // Flags of pri_ecc_shamir, read without waiting for commands in flight
    CD_VERIFY_G    = 4'd7,
    CD_VERIFY_Q    = 4'd8,
    CD_VERIFY_NEG  = 4'd9,
    CD_VERIFY_LAST = 4'd10,
    CD_VERIFY_FULL = 4'd11,
    CD_SIGN        = 4'd12   // the job is ECDSA_SIGN, whose ladder carries no Z
  } cond_e;

  // Sticky outcome of MA_ZERO and MA_CMP commands
  typedef enum logic [2:0] {
    CK_NONE   = 3'd0,
    CK_RANGE  = 3'd1,  // MA_CMP: a must be below b
    CK_CURVE  = 3'd2,  // MA_CMP: a must equal b, MA_ZERO: a must be nonzero
    CK_VERIFY = 3'd3,  // MA_CMP: a must equal b
    CK_RETRY  = 3'd4,  // MA_ZERO: a zero asks for a new nonce
    CK_ZERO   = 3'd5   // MA_ZERO: a zero X25519 output
  } check_e;

  // Select bit of MA_SELECT
  typedef enum logic [2:0] {
    SL_ZERO = 3'd0,
    SL_ONE  = 3'd1,
    SL_BIT  = 3'd2,  // ladder bit
    SL_READ = 3'd3,  // bit 63 of the read word
    SL_LESS = 3'd4   // less flag of the last MA_CMP
  } select_src_e;

  // Value of MA_IMM, written at word imm_index
  typedef enum logic [1:0] {
    IM_ZERO = 2'd0,
    IM_ONE  = 2'd1,
    IM_TOP  = 2'd2,  // 2^63
    IM_READ = 2'd3   // the read word
  } imm_src_e;

  typedef struct packed {
    uop_e                 op;
    malu_op_e             alu_op;
    ecc_reg_t             dest;
    ecc_reg_t             src_a;
    ecc_reg_t             src_b;
    ecc_reg_t             src_c;
    select_src_e          select;
    imm_src_e             imm;
    logic [ImmIndexW-1:0] imm_index;
    logic                 imm_set_low;    // IM_READ: bit 0 set
    logic                 imm_clear_top;  // IM_READ: bits 63 and 62 cleared
    check_e               check;
    logic                 swap;           // ladder pairs addressed through the bit
    logic                 swap_prev;      // through the bit of the step before
    logic                 chain_a;        // UO_MUL: src_a may name its product in flight
    logic                 chain_b;
    logic                 modn;           // modulus n, else p
    logic                 from_checks;    // UO_END: the check flags choose the status
    cond_e                cond;
    logic [1:0]           slot;
    status_e              status;
    rom_addr_t            target;
  } uinstr_t;

  // Array command of the slot table: registers it reads from operand memory
  // and writes, and the tag of its result
  typedef struct packed {
    logic       live;
    logic       product;
    logic       renamed;
    logic       step_tag;
    reg_mask_t  reads;
    reg_mask_t  writes;
    ecc_reg_t   dest;
    chain_seq_t seq;
  } slot_entry_t;

  // Register masks enter the slot table's complement copy folded by exclusive
  // OR. A full copy of every mask doubled the load on the issue decision, and
  // a flip of one mask bit still changes one folded bit.
  localparam int unsigned MaskFoldW = 8;
  localparam int unsigned MaskFoldWords = (EccRegs + MaskFoldW - 1) / MaskFoldW;

  function automatic logic [MaskFoldW-1:0] mask_fold(reg_mask_t mask);
    logic [MaskFoldWords*MaskFoldW-1:0] padded;
    logic [              MaskFoldW-1:0] folded;
    padded = (MaskFoldWords * MaskFoldW)'(mask);
    folded = '0;
    for (int unsigned chunk = 0; chunk < MaskFoldWords; chunk++) begin
      folded = folded ^ padded[chunk*MaskFoldW+:MaskFoldW];
    end
    return folded;
  endfunction

  // Slot table bits under the table's complement copy: the entries, the
  // sequence counter, and for each slot its head, count, loaded modulus,
  // launch flags, named slots and pending sequence number
  localparam int unsigned SlotEntryW = 4 + 2 * MaskFoldW + EccRegW + ChainSeqW;
  localparam int unsigned SlotTableW = SlotEntries * SlotEntryW + ChainSeqW +
      NumMontSlots * (7 + NumMontSlots + ChainSeqW);

  function automatic logic [SlotEntryW-1:0] slot_entry_bits(slot_entry_t entry);
    return {
      entry.live,
      entry.product,
      entry.renamed,
      entry.step_tag,
      mask_fold(entry.reads),
      mask_fold(entry.writes),
      entry.dest,
      entry.seq
    };
  endfunction

  // ===========================================================================
  // Double-scalar loop of ECDSA_VERIFY
  // ===========================================================================

  localparam int unsigned ShamirStateW = 25;

  // Operand codes of X, Y and Z of the table entry selected in pri_ecc_shamir
  localparam ecc_reg_t RegTabX = 7'd82;
  localparam ecc_reg_t RegTabY = 7'd83;
  localparam ecc_reg_t RegTabZ = 7'd84;

  typedef enum logic [2:0] {
    VF_SCAN    = 3'd0,  // scan u1 at src_a and u2 at src_b
    VF_STEP    = 3'd1,  // next bit position of the loop
    VF_TABLE_G = 3'd2,  // select the G entry of the step
    VF_TABLE_Q = 3'd3,  // select the Q entry of the step
    VF_BUILD_G = 3'd4,  // select the G entry of the build index
    VF_BUILD_Q = 3'd5,
    VF_FIRST   = 3'd6,  // build index 0
    VF_NEXT    = 3'd7   // build index + 1
  } verify_func_e;

  typedef struct packed {
    verify_func_e func;
    opmem_addr_t  u1;
    opmem_addr_t  u2;
  } verify_cmd_t;

  typedef struct packed {
    logic add_g;     // the step adds an entry of the G table
    logic add_q;     // the step adds an entry of the Q table
    logic negative;  // the selected entry is subtracted
    logic last;      // the step is at bit 0
    logic full;      // the build index is the last entry
  } verify_flags_t;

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

  // Product modulo n
  function automatic uinstr_t u_muln(ecc_reg_t dest, ecc_reg_t src_a, ecc_reg_t src_b);
    uinstr_t instr;
    instr      = u_mul(dest, src_a, src_b);
    instr.modn = 1'b1;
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

  // dest = a + b - c
  function automatic uinstr_t u_addsub(ecc_reg_t dest, ecc_reg_t src_a, ecc_reg_t src_b,
                                       ecc_reg_t src_c);
    return u_alu(MA_ADD_SUB, dest, src_a, src_b, src_c);
  endfunction

  function automatic uinstr_t u_copy(ecc_reg_t dest, ecc_reg_t src_a);
    return u_alu(MA_COPY, dest, src_a, src_a, src_a);
  endfunction

  function automatic uinstr_t u_imm(ecc_reg_t dest, logic one);
    uinstr_t instr;
    instr     = u_alu(MA_IMM, dest, dest, dest, dest);
    instr.imm = one ? IM_ONE : IM_ZERO;
    return instr;
  endfunction

  // dest = value at word index, other words zero
  function automatic uinstr_t u_imm_word(ecc_reg_t dest, imm_src_e value,
                                         logic [ImmIndexW-1:0] index);
    uinstr_t instr;
    instr           = u_alu(MA_IMM, dest, dest, dest, dest);
    instr.imm       = value;
    instr.imm_index = index;
    return instr;
  endfunction

  // dest = the read word at word index, bit 0 set or bits 63 and 62 cleared
  // on request
  function automatic uinstr_t u_imm_read(ecc_reg_t dest, logic [ImmIndexW-1:0] index, logic set_low,
                                         logic clear_top);
    uinstr_t instr;
    instr               = u_imm_word(dest, IM_READ, index);
    instr.imm_set_low   = set_low;
    instr.imm_clear_top = clear_top;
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

  function automatic uinstr_t u_cmp(ecc_reg_t src_a, ecc_reg_t src_b, check_e check);
    uinstr_t instr;
    instr       = u_alu(MA_CMP, src_a, src_a, src_b, src_b);
    instr.check = check;
    return instr;
  endfunction

  function automatic uinstr_t u_zero(ecc_reg_t src_a, check_e check);
    uinstr_t instr;
    instr       = u_alu(MA_ZERO, src_a, src_a, src_a, src_a);
    instr.check = check;
    return instr;
  endfunction

  // ALU context 1 takes p, or n with modn
  function automatic uinstr_t u_load_alu(logic modn);
    uinstr_t instr;
    instr      = u_alu(MA_LOAD_MOD, RegP, modn ? RegN : RegP, RegP, RegP);
    instr.modn = modn;
    return instr;
  endfunction

  function automatic uinstr_t u_load_mont(logic [1:0] slot, logic modn);
    uinstr_t instr;
    instr       = u_nop();
    instr.op    = UO_MODL;
    instr.dest  = RegP;
    instr.src_a = modn ? RegN : RegP;
    instr.src_b = instr.src_a;
    instr.slot  = slot;
    instr.modn  = modn;
    return instr;
  endfunction

  // Ladder form: the pair registers follow the scalar bit
  function automatic uinstr_t u_swap(uinstr_t base);
    uinstr_t instr;
    instr      = base;
    instr.swap = 1'b1;
    return instr;
  endfunction

  // Product sources that name the result of a product still in flight
  // instead of waiting for its write-back. Only registers outside the ladder
  // pairs are chained, so the choice never depends on the scalar bit.
  function automatic uinstr_t u_chain(uinstr_t base, logic chain_a, logic chain_b);
    uinstr_t instr;
    instr         = base;
    instr.chain_a = chain_a;
    instr.chain_b = chain_b;
    return instr;
  endfunction

  // Tail of the previous step, issued after the next step's UO_BIT
  function automatic uinstr_t u_swap_prev(uinstr_t base);
    uinstr_t instr;
    instr           = base;
    instr.swap_prev = 1'b1;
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

  // End of a job program: the first failed check in the order retry, curve
  // recheck, range, verify, zero output gives the status, otherwise ST_OK.
  // One instruction for every outcome keeps the cycle count the same.
  function automatic uinstr_t u_end_release();
    uinstr_t instr;
    instr             = u_end(ST_OK);
    instr.from_checks = 1'b1;
    return instr;
  endfunction

  // Scalar src by n with the random word at random, into dest and dest + 1
  function automatic uinstr_t u_blind(ecc_reg_t dest, ecc_reg_t src_a, ecc_reg_t random);
    uinstr_t instr;
    instr       = u_nop();
    instr.op    = UO_BLIND;
    instr.dest  = dest;
    instr.src_a = src_a;
    instr.src_b = RegN;
    instr.src_c = random;
    return instr;
  endfunction

  // Ladder bit from the scalar at src_a
  function automatic uinstr_t u_bit(ecc_reg_t src_a);
    uinstr_t instr;
    instr       = u_nop();
    instr.op    = UO_BIT;
    instr.src_a = src_a;
    return instr;
  endfunction

  function automatic uinstr_t u_read(ecc_reg_t src_a, logic [ImmIndexW-1:0] index);
    uinstr_t instr;
    instr           = u_nop();
    instr.op        = UO_READ;
    instr.src_a     = src_a;
    instr.imm_index = index;
    return instr;
  endfunction

  function automatic uinstr_t u_op(uop_e op);
    uinstr_t instr;
    instr    = u_nop();
    instr.op = op;
    return instr;
  endfunction

  // dest = src^-1 R mod p (or n) on the inversion service
  function automatic uinstr_t u_svc(ecc_reg_t dest, ecc_reg_t src_a, ecc_reg_t scratch, logic modn);
    uinstr_t instr;
    instr       = u_nop();
    instr.op    = UO_SVC;
    instr.dest  = dest;
    instr.src_a = src_a;
    instr.src_b = scratch;
    instr.modn  = modn;
    return instr;
  endfunction

  function automatic uinstr_t u_verify(verify_func_e func, ecc_reg_t src_a, ecc_reg_t src_b);
    uinstr_t instr;
    instr           = u_nop();
    instr.op        = UO_VERIFY;
    instr.src_a     = src_a;
    instr.src_b     = src_b;
    instr.imm_index = ImmIndexW'(func);
    return instr;
  endfunction

  // ===========================================================================
  // Flow decode of a word
  // ===========================================================================

  // Flow op of an instruction, with a branch's condition one-hot
  typedef struct packed {
    logic        jump;
    logic        ret;
    logic        loop;
    logic [15:0] branch;
  } flow_t;

  function automatic flow_t flow_decode(uop_e op, cond_e cond);
    flow_t flow;
    flow.jump   = (op == UO_JUMP) || (op == UO_CALL);
    flow.ret    = (op == UO_RET);
    flow.loop   = (op == UO_LOOP);
    flow.branch = (op == UO_BRANCH) ? (16'd1 << cond) : '0;
    return flow;
  endfunction

endpackage
