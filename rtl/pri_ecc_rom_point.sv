// =============================================================================
// pri_ecc_rom_point.sv : point and job programs, ROM addresses 0 to 511
// =============================================================================

module pri_ecc_rom_point
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  rom_bank_addr_t addr_i,
    output uinstr_t        instr_o,
    output flow_t          flow_o,
    input  ecc_entry_e     entry_i,
    output rom_addr_t      entry_addr_o
);

  // ===========================================================================
  // Labels
  // ===========================================================================

  localparam rom_addr_t LbEntryValidate = 10'd0;
  localparam rom_addr_t LbEntryDouble = 10'd3;
  localparam rom_addr_t LbEntryAdd = 10'd7;
  localparam rom_addr_t LbEntryAffine = 10'd14;
  localparam rom_addr_t LbExitPoint = 10'd27;
  localparam rom_addr_t LbSetup = 10'd35;
  localparam rom_addr_t LbSetupN = 10'd42;
  localparam rom_addr_t LbEnterPoint = 10'd49;
  localparam rom_addr_t LbValidate = 10'd53;
  localparam rom_addr_t LbCheckQ = 10'd58;
  localparam rom_addr_t LbValidateZero = 10'd62;
  localparam rom_addr_t LbValidateNonzero = 10'd67;
  localparam rom_addr_t LbValidateJump = 10'd69;
  localparam rom_addr_t LbValidateCurve = 10'd70;
  localparam rom_addr_t LbOffCurve = 10'd80;
  localparam rom_addr_t LbPointInfinity = 10'd81;
  localparam rom_addr_t LbOperandRange = 10'd82;
  localparam rom_addr_t LbScalarRange = 10'd83;
  localparam rom_addr_t LbBlindFail = 10'd84;
  localparam rom_addr_t LbDouble = 10'd85;
  localparam rom_addr_t LbDoubleMinus3 = 10'd110;
  localparam rom_addr_t LbAdd = 10'd132;
  localparam rom_addr_t LbAddReturn = 10'd154;
  localparam rom_addr_t LbAddTakeQ = 10'd155;
  localparam rom_addr_t LbAddGeneral = 10'd159;
  localparam rom_addr_t LbAffine = 10'd171;
  localparam rom_addr_t LbEcdh = 10'd178;
  localparam rom_addr_t LbCheckScalar = 10'd193;
  localparam rom_addr_t LbFold = 10'd198;
  localparam rom_addr_t LbCheckBlind = 10'd204;
  localparam rom_addr_t LbLadder = 10'd218;
  localparam rom_addr_t LbLadderStep = 10'd274;
  localparam rom_addr_t LbFinish = 10'd311;
  localparam rom_addr_t LbSign = 10'd323;
  localparam rom_addr_t LbX25519 = 10'd380;
  localparam rom_addr_t LbX25519Step = 10'd405;
  localparam rom_addr_t LbFirstNoZt = 10'd252;
  localparam rom_addr_t LbFirstNoZ = 10'd268;
  localparam rom_addr_t LbStepNoZt = 10'd286;
  localparam rom_addr_t LbStepNoZ = 10'd302;
  localparam rom_addr_t LbFinishAffine = 10'd313;

  always_comb begin
    unique case (entry_i)
      EP_VALIDATE:   entry_addr_o = LbEntryValidate;
      EP_DOUBLE:     entry_addr_o = LbEntryDouble;
      EP_ADD:        entry_addr_o = LbEntryAdd;
      EP_AFFINE:     entry_addr_o = LbEntryAffine;
      EP_ECDSA_SIGN: entry_addr_o = LbSign;
      EP_ECDH:       entry_addr_o = LbEcdh;
      EP_X25519:     entry_addr_o = LbX25519;
      default:       entry_addr_o = LbOperandRange;
    endcase
  end

  // ===========================================================================
  // Programs
  // ===========================================================================

  // Products never write a register they read, to avoid relying on the order
  // of the array's operand reads and result writes. ALU commands may work in
  // place. Every job program issues the same commands for every key, input
  // and random word once its input checks have passed.
  function automatic uinstr_t word(rom_bank_addr_t addr);
    unique case (rom_addr_t'(addr))
      // Entry: validate the affine point (R0, R1)
      10'd0:   word = u_flow(UO_CALL, LbSetup);
      10'd1:   word = u_flow(UO_CALL, LbValidate);
      10'd2:   word = u_end(ST_OK);
      // Entry: double (R0, R1, R2)
      10'd3:   word = u_flow(UO_CALL, LbSetup);
      10'd4:   word = u_flow(UO_CALL, LbEnterPoint);
      10'd5:   word = u_flow(UO_CALL, LbDouble);
      10'd6:   word = u_flow(UO_JUMP, LbExitPoint);
      // Entry: add (R3, R4, R5) to (R0, R1, R2)
      10'd7:   word = u_flow(UO_CALL, LbSetup);
      10'd8:   word = u_flow(UO_CALL, LbEnterPoint);
      10'd9:   word = u_mul(RegIo0, RegIo3, RegR2);
      10'd10:  word = u_mul(RegIo1, RegIo4, RegR2);
      10'd11:  word = u_mul(RegIo2, RegIo5, RegR2);
      10'd12:  word = u_flow(UO_CALL, LbAdd);
      10'd13:  word = u_flow(UO_JUMP, LbExitPoint);
      // Entry: affine form of (R0, R1, R2)
      10'd14:  word = u_flow(UO_CALL, LbSetup);
      10'd15:  word = u_flow(UO_CALL, LbEnterPoint);
      10'd16:  word = u_svc(RegW0, RegZ, RegSvcScratch, 1'b0);
      10'd17:  word = u_op(UO_SVCW);
      10'd18:  word = u_flow(UO_CALL, LbAffine);
      10'd19:  word = u_imm(RegW5, 1'b1);
      10'd20:  word = u_mul(RegIo0, RegX, RegW5);
      10'd21:  word = u_mul(RegIo1, RegY, RegW5);
      10'd22:  word = u_cmp(RegIo0, RegP, CK_RANGE);
      10'd23:  word = u_cmp(RegIo1, RegP, CK_RANGE);
      10'd24:  word = u_zero(RegZ, CK_NONE);
      10'd25:  word = u_branch(CD_ZERO, LbPointInfinity);
      10'd26:  word = u_end(ST_OK);
      // Leave the Montgomery domain into (R0, R1, R2)
      10'd27:  word = u_imm(RegW5, 1'b1);
      10'd28:  word = u_mul(RegIo0, RegX, RegW5);
      10'd29:  word = u_mul(RegIo1, RegY, RegW5);
      10'd30:  word = u_mul(RegIo2, RegZ, RegW5);
      10'd31:  word = u_cmp(RegIo0, RegP, CK_RANGE);
      10'd32:  word = u_cmp(RegIo1, RegP, CK_RANGE);
      10'd33:  word = u_cmp(RegIo2, RegP, CK_RANGE);
      10'd34:  word = u_end(ST_OK);
      // Load p, or n from LbSetupN, into the ALU and every owned array slot
      10'd35:  word = u_op(UO_SYNC);
      10'd36:  word = u_load_alu(1'b0);
      10'd37:  word = u_load_mont(2'd0, 1'b0);
      10'd38:  word = u_load_mont(2'd1, 1'b0);
      10'd39:  word = u_load_mont(2'd2, 1'b0);
      10'd40:  word = u_load_mont(2'd3, 1'b0);
      10'd41:  word = u_flow(UO_RET, '0);
      10'd42:  word = u_op(UO_SYNC);
      10'd43:  word = u_load_alu(1'b1);
      10'd44:  word = u_load_mont(2'd0, 1'b1);
      10'd45:  word = u_load_mont(2'd1, 1'b1);
      10'd46:  word = u_load_mont(2'd2, 1'b1);
      10'd47:  word = u_load_mont(2'd3, 1'b1);
      10'd48:  word = u_flow(UO_RET, '0);
      // Enter the Montgomery domain from (R0, R1, R2)
      10'd49:  word = u_mul(RegX, RegIo0, RegR2);
      10'd50:  word = u_mul(RegY, RegIo1, RegR2);
      10'd51:  word = u_mul(RegZ, RegIo2, RegR2);
      10'd52:  word = u_flow(UO_RET, '0);
      // Validation: range, infinity, then y^2 = (x^2 + a) x + b. LbCheckQ
      // gives ST_OPERAND_RANGE for a coordinate not below p instead.
      10'd53:  word = u_cmp(RegIo0, RegP, CK_NONE);
      10'd54:  word = u_branch(CD_NOT_LESS, LbOffCurve);
      10'd55:  word = u_cmp(RegIo1, RegP, CK_NONE);
      10'd56:  word = u_branch(CD_NOT_LESS, LbOffCurve);
      10'd57:  word = u_flow(UO_JUMP, LbValidateZero);
      10'd58:  word = u_cmp(RegIo0, RegP, CK_NONE);
      10'd59:  word = u_branch(CD_NOT_LESS, LbOperandRange);
      10'd60:  word = u_cmp(RegIo1, RegP, CK_NONE);
      10'd61:  word = u_branch(CD_NOT_LESS, LbOperandRange);
      // Both paths into the curve check issue the same commands
      10'd62:  word = u_zero(RegIo0, CK_NONE);
      10'd63:  word = u_branch(CD_NONZERO, LbValidateNonzero);
      10'd64:  word = u_zero(RegIo1, CK_NONE);
      10'd65:  word = u_branch(CD_ZERO, LbPointInfinity);
      10'd66:  word = u_flow(UO_JUMP, LbValidateCurve);
      10'd67:  word = u_zero(RegIo1, CK_NONE);
      10'd68:  word = u_branch(CD_ZERO, LbValidateJump);
      10'd69:  word = u_flow(UO_JUMP, LbValidateCurve);
      10'd70:  word = u_mul(RegX, RegIo0, RegR2);
      10'd71:  word = u_mul(RegY, RegIo1, RegR2);
      10'd72:  word = u_mul(RegW0, RegY, RegY);
      10'd73:  word = u_mul(RegW1, RegX, RegX);
      10'd74:  word = u_add(RegW1, RegW1, RegA);
      10'd75:  word = u_mul(RegW2, RegW1, RegX);
      10'd76:  word = u_add(RegW2, RegW2, RegB);
      10'd77:  word = u_cmp(RegW0, RegW2, CK_NONE);
      10'd78:  word = u_branch(CD_NOT_EQUAL, LbOffCurve);
      10'd79:  word = u_flow(UO_RET, '0);
      // Job endings
      10'd80:  word = u_end(ST_POINT_OFF_CURVE);
      10'd81:  word = u_end(ST_POINT_INFINITY);
      10'd82:  word = u_end(ST_OPERAND_RANGE);
      10'd83:  word = u_end(ST_SCALAR_RANGE);
      10'd84:  word = u_end(ST_VERIFY_FAIL);
      // Doubling, general a
      10'd85:  word = u_branch(CD_A_MINUS3, LbDoubleMinus3);
      10'd86:  word = u_mul(RegW0, RegX, RegX);
      10'd87:  word = u_add(RegW3, RegY, RegZ);
      10'd88:  word = u_mul(RegW1, RegY, RegY);
      10'd89:  word = u_mul(RegW2, RegZ, RegZ);
      10'd90:  word = u_mul(RegW4, RegW3, RegW3);
      10'd91:  word = u_add(RegW5, RegX, RegW1);
      10'd92:  word = u_mul(RegW3, RegW5, RegW5);
      10'd93:  word = u_sub2(RegZ, RegW4, RegW1, RegW2);
      10'd94:  word = u_mul(RegW4, RegW1, RegW1);
      10'd95:  word = u_mul(RegW5, RegW2, RegW2);
      10'd96:  word = u_mul(RegW2, RegW5, RegA);
      10'd97:  word = u_sub2(RegW3, RegW3, RegW0, RegW4);
      10'd98:  word = u_add(RegW3, RegW3, RegW3);
      10'd99:  word = u_add(RegW1, RegW0, RegW0);
      10'd100: word = u_add(RegW1, RegW1, RegW0);
      10'd101: word = u_add(RegW1, RegW1, RegW2);
      10'd102: word = u_mul(RegW5, RegW1, RegW1);
      10'd103: word = u_sub2(RegX, RegW5, RegW3, RegW3);
      10'd104: word = u_sub(RegW0, RegW3, RegX);
      10'd105: word = u_mul(RegW5, RegW1, RegW0);
      10'd106: word = u_add(RegW4, RegW4, RegW4);
      10'd107: word = u_add(RegW4, RegW4, RegW4);
      10'd108: word = u_sub2(RegY, RegW5, RegW4, RegW4);
      10'd109: word = u_flow(UO_RET, '0);
      // Doubling, a = -3
      10'd110: word = u_mul(RegW0, RegZ, RegZ);
      10'd111: word = u_add(RegW3, RegY, RegZ);
      10'd112: word = u_mul(RegW1, RegY, RegY);
      10'd113: word = u_sub(RegW4, RegX, RegW0);
      10'd114: word = u_add(RegW5, RegX, RegW0);
      10'd115: word = u_mul(RegZ, RegW3, RegW3);
      10'd116: word = u_mul(RegW2, RegX, RegW1);
      10'd117: word = u_mul(RegW3, RegW4, RegW5);
      10'd118: word = u_sub2(RegZ, RegZ, RegW1, RegW0);
      10'd119: word = u_add(RegW4, RegW3, RegW3);
      10'd120: word = u_add(RegW4, RegW4, RegW3);
      10'd121: word = u_add(RegW2, RegW2, RegW2);
      10'd122: word = u_add(RegW2, RegW2, RegW2);
      10'd123: word = u_mul(RegW5, RegW4, RegW4);
      10'd124: word = u_mul(RegW0, RegW1, RegW1);
      10'd125: word = u_sub2(RegX, RegW5, RegW2, RegW2);
      10'd126: word = u_sub(RegW3, RegW2, RegX);
      10'd127: word = u_mul(RegW5, RegW4, RegW3);
      10'd128: word = u_add(RegW0, RegW0, RegW0);
      10'd129: word = u_add(RegW0, RegW0, RegW0);
      10'd130: word = u_sub2(RegY, RegW5, RegW0, RegW0);
      10'd131: word = u_flow(UO_RET, '0);
      // Addition of (R0, R1, R2) to the accumulator. The branches read only
      // public points.
      10'd132: word = u_zero(RegZ, CK_NONE);
      10'd133: word = u_branch(CD_ZERO, LbAddTakeQ);
      10'd134: word = u_zero(RegIo2, CK_NONE);
      10'd135: word = u_branch(CD_ZERO, LbAddReturn);
      10'd136: word = u_mul(RegW0, RegZ, RegZ);
      10'd137: word = u_mul(RegW1, RegIo2, RegIo2);
      10'd138: word = u_mul(RegW2, RegX, RegW1);
      10'd139: word = u_mul(RegW3, RegIo0, RegW0);
      10'd140: word = u_mul(RegW4, RegIo2, RegW1);
      10'd141: word = u_mul(RegW5, RegZ, RegW0);
      10'd142: word = u_mul(RegW1, RegY, RegW4);
      10'd143: word = u_mul(RegW0, RegIo1, RegW5);
      10'd144: word = u_mul(RegIo0, RegZ, RegIo2);
      10'd145: word = u_sub(RegW3, RegW3, RegW2);
      10'd146: word = u_sub(RegW0, RegW0, RegW1);
      10'd147: word = u_zero(RegW3, CK_NONE);
      10'd148: word = u_branch(CD_NONZERO, LbAddGeneral);
      10'd149: word = u_zero(RegW0, CK_NONE);
      10'd150: word = u_branch(CD_ZERO, LbDouble);
      10'd151: word = u_imm(RegZ, 1'b0);
      10'd152: word = u_copy(RegX, RegOne);
      10'd153: word = u_copy(RegY, RegOne);
      10'd154: word = u_flow(UO_RET, '0);
      10'd155: word = u_copy(RegX, RegIo0);
      10'd156: word = u_copy(RegY, RegIo1);
      10'd157: word = u_copy(RegZ, RegIo2);
      10'd158: word = u_flow(UO_RET, '0);
      10'd159: word = u_mul(RegW4, RegW3, RegW3);
      10'd160: word = u_mul(RegZ, RegIo0, RegW3);
      10'd161: word = u_mul(RegW5, RegW4, RegW3);
      10'd162: word = u_mul(RegIo1, RegW2, RegW4);
      10'd163: word = u_mul(RegIo2, RegW0, RegW0);
      10'd164: word = u_mul(RegW2, RegW1, RegW5);
      10'd165: word = u_sub2(RegX, RegIo2, RegW5, RegIo1);
      10'd166: word = u_sub(RegX, RegX, RegIo1);
      10'd167: word = u_sub(RegW4, RegIo1, RegX);
      10'd168: word = u_mul(RegIo2, RegW0, RegW4);
      10'd169: word = u_sub(RegY, RegIo2, RegW2);
      10'd170: word = u_flow(UO_RET, '0);
      // Affine form with W0 = Z^-1: X Z^-2 and Y Z^-3
      10'd171: word = u_mul(RegW1, RegW0, RegW0);
      10'd172: word = u_mul(RegW2, RegW1, RegW0);
      10'd173: word = u_mul(RegW3, RegX, RegW1);
      10'd174: word = u_mul(RegW4, RegY, RegW2);
      10'd175: word = u_copy(RegX, RegW3);
      10'd176: word = u_copy(RegY, RegW4);
      10'd177: word = u_flow(UO_RET, '0);
      // ECDH: checks of d and Q, fold and blinding of d, ladder from Q
      10'd178: word = u_flow(UO_CALL, LbSetupN);
      10'd179: word = u_flow(UO_CALL, LbCheckScalar);
      10'd180: word = u_muln(RegK, RegIo5, RegR2N);
      10'd181: word = u_copy(RegW5, RegIo5);
      10'd182: word = u_flow(UO_CALL, LbFold);
      10'd183: word = u_blind(RegScalar, RegKFold, RegRandom);
      10'd184: word = u_flow(UO_CALL, LbCheckBlind);
      10'd185: word = u_flow(UO_CALL, LbSetup);
      10'd186: word = u_flow(UO_CALL, LbCheckQ);
      10'd187: word = u_flow(UO_CALL, LbLadder);
      10'd188: word = u_svc(RegW0, RegZ, RegSvcScratch, 1'b0);
      10'd189: word = u_flow(UO_CALL, LbFinish);
      10'd190: word = u_copy(RegIo3, RegW9);
      10'd191: word = u_cmp(RegW9, RegP, CK_RANGE);
      10'd192: word = u_end_release();
      // d in 1 to n - 1, with n in the ALU
      10'd193: word = u_zero(RegIo5, CK_NONE);
      10'd194: word = u_branch(CD_ZERO, LbScalarRange);
      10'd195: word = u_cmp(RegIo5, RegN, CK_NONE);
      10'd196: word = u_branch(CD_NOT_LESS, LbScalarRange);
      10'd197: word = u_flow(UO_RET, '0);
      // Fold of the scalar a in W5 to min(a, n - a) in KFold, with n in the ALU.
      // The compare's flag picks the candidate without a branch.
      10'd198: word = u_imm(RegW4, 1'b0);
      10'd199: word = u_sub(RegW4, RegW4, RegW5);
      10'd200: word = u_cmp(RegW4, RegW5, CK_NONE);
      10'd201: word = u_op(UO_SYNC);
      10'd202: word = u_select(RegKFold, RegW5, RegW4, SL_LESS);
      10'd203: word = u_flow(UO_RET, '0);
      // (k' mod n)^2 must equal a^2 mod n, with a R mod n in K. It holds for
      // either fold. The high part of k' is at most two words.
      10'd204: word = u_read(RegScalarHigh, 4'd0);
      10'd205: word = u_imm_read(RegW6, 4'd0, 1'b0, 1'b0);
      10'd206: word = u_read(RegScalarHigh, 4'd1);
      10'd207: word = u_imm_read(RegW7, 4'd1, 1'b0, 1'b0);
      10'd208: word = u_add(RegW6, RegW6, RegW7);
      10'd209: word = u_muln(RegW7, RegScalar, RegR2N);
      10'd210: word = u_muln(RegW8, RegW6, RegR2N);
      10'd211: word = u_muln(RegW9, RegW8, RegR2N);
      10'd212: word = u_add(RegW10, RegW7, RegW9);
      10'd213: word = u_muln(RegW11, RegW10, RegW10);
      10'd214: word = u_muln(RegW12, RegK, RegK);
      10'd215: word = u_cmp(RegW11, RegW12, CK_VERIFY);
      10'd216: word = u_branch(CD_NOT_EQUAL, LbBlindFail);
      10'd217: word = u_flow(UO_RET, '0);
      // Co-Z ladder from the affine point (X, Y), Montgomery form. XYCZ-IDBL
      // gives R1 = 2P and R0 = P on Z = 2y.
      10'd218: word = u_mul(RegW0, RegX, RegX);
      10'd219: word = u_mul(RegW1, RegY, RegY);
      10'd220: word = u_add(RegW2, RegX, RegW1);
      10'd221: word = u_mul(RegW3, RegW1, RegW1);
      10'd222: word = u_mul(RegW4, RegW2, RegW2);
      10'd223: word = u_add(RegW5, RegW0, RegW0);
      10'd224: word = u_add(RegW5, RegW5, RegW0);
      10'd225: word = u_add(RegW5, RegW5, RegA);
      10'd226: word = u_add(RegZ, RegY, RegY);
      10'd227: word = u_sub2(RegW6, RegW4, RegW0, RegW3);
      10'd228: word = u_add(RegW6, RegW6, RegW6);
      10'd229: word = u_mul(RegW7, RegW5, RegW5);
      10'd230: word = u_add(RegW8, RegW3, RegW3);
      10'd231: word = u_add(RegW8, RegW8, RegW8);
      10'd232: word = u_add(RegW8, RegW8, RegW8);
      10'd233: word = u_sub2(RegX1, RegW7, RegW6, RegW6);
      10'd234: word = u_sub(RegW9, RegW6, RegX1);
      10'd235: word = u_mul(RegW10, RegW5, RegW9);
      10'd236: word = u_sub(RegY1, RegW10, RegW8);
      10'd237: word = u_copy(RegX, RegW6);
      10'd238: word = u_copy(RegY, RegW8);
      10'd239: word = u_flow(UO_SETC, '0);
      // One step per bit. X, Y name R_b and X1, Y1 name R_1-b, and the step
      // leaves 2 R_b in X, Y and R_0 + R_1 in X1, Y1 on a new Z. Y of 2 R_b is
      // formed in the next step as F - Y1, where the product F = h q is the
      // sum of both Y coordinates. The first step takes F and q from XYCZ-IDBL.
      10'd240: word = u_bit(RegScalar);
      10'd241: word = u_add(RegCzF, RegY, RegY1);
      10'd242: word = u_sub(RegCzQ, RegX1, RegX);
      10'd243: word = u_mul(RegCzC, RegCzQ, RegCzQ);
      10'd244: word = u_chain(u_swap(u_mul(RegCzWo, RegX1, RegCzC)), 1'b0, 1'b1);
      10'd245: word = u_chain(u_swap(u_mul(RegCzWb, RegX, RegCzC)), 1'b0, 1'b1);
      10'd246: word = u_mul(RegCzDp, RegCzF, RegCzF);
      10'd247: word = u_swap(u_sub(RegCzE, RegY, RegY1));
      10'd248: word = u_mul(RegCzD, RegCzE, RegCzE);
      10'd249: word = u_sub(RegCzV, RegCzWb, RegCzWo);
      10'd250: word = u_branch(CD_SIGN, LbFirstNoZt);
      10'd251: word = u_mul(RegCzZt, RegZ, RegCzQ);
      10'd252: word = u_add(RegCzW, RegCzWb, RegCzWo);
      10'd253: word = u_swap(u_mul(RegCzA1, RegY, RegCzV));
      10'd254: word = u_addsub(RegCzGp, RegCzWb, RegCzW, RegCzDp);
      10'd255: word = u_sub(RegCzDd, RegCzD, RegCzDp);
      10'd256: word = u_mul(RegCzC2, RegCzDd, RegCzDd);
      10'd257: word = u_addsub(RegCzG, RegCzGp, RegCzDp, RegCzD);
      10'd258: word = u_chain(u_mul(RegCzPGp, RegCzF, RegCzGp), 1'b1, 1'b0);
      10'd259: word = u_sub(RegCzXs, RegCzD, RegCzW);
      10'd260: word = u_mul(RegCzPG, RegCzE, RegCzG);
      10'd261: word = u_chain(u_swap(u_mul(RegX1, RegCzXs, RegCzC2)), 1'b0, 1'b1);
      10'd262: word = u_addsub(RegCzXsd, RegCzXs, RegCzDp, RegCzW);
      10'd263: word = u_sub(RegCzH, RegCzPG, RegCzPGp);
      10'd264: word = u_chain(u_mul(RegCzSigma, RegCzXsd, RegCzC2), 1'b0, 1'b1);
      10'd265: word = u_mul(RegCzD2, RegCzH, RegCzH);
      10'd266: word = u_branch(CD_SIGN, LbFirstNoZ);
      10'd267: word = u_chain(u_mul(RegZ, RegCzZt, RegCzDd), 1'b1, 1'b0);
      10'd268: word = u_swap(u_addsub(RegCzVp, RegX1, RegX1, RegCzSigma));
      10'd269: word = u_sub(RegCzYs, RegCzPG, RegCzA1);
      10'd270: word = u_swap(u_addsub(RegCzQ, RegX1, RegCzSigma, RegCzD2));
      10'd271: word = u_swap(u_sub(RegX, RegCzD2, RegCzSigma));
      10'd272: word = u_swap(u_mul(RegY1, RegCzYs, RegCzVp));
      10'd273: word = u_flow(UO_LOOP, LbLadderStep);
      // Later steps
      10'd274: word = u_bit(RegScalar);
      10'd275: word = u_mul(RegCzC, RegCzQ, RegCzQ);
      10'd276: word = u_mul(RegCzF, RegCzH, RegCzQ);
      10'd277: word = u_chain(u_swap(u_mul(RegCzWo, RegX1, RegCzC)), 1'b0, 1'b1);
      10'd278: word = u_chain(u_swap(u_mul(RegCzWb, RegX, RegCzC)), 1'b0, 1'b1);
      10'd279: word = u_chain(u_mul(RegCzDp, RegCzF, RegCzF), 1'b1, 1'b1);
      10'd280: word = u_swap_prev(u_sub(RegY, RegCzF, RegY1));
      10'd281: word = u_swap(u_sub(RegCzE, RegY, RegY1));
      10'd282: word = u_mul(RegCzD, RegCzE, RegCzE);
      10'd283: word = u_sub(RegCzV, RegCzWb, RegCzWo);
      10'd284: word = u_branch(CD_SIGN, LbStepNoZt);
      10'd285: word = u_chain(u_mul(RegCzZt, RegZ, RegCzQ), 1'b1, 1'b0);
      10'd286: word = u_add(RegCzW, RegCzWb, RegCzWo);
      10'd287: word = u_swap(u_mul(RegCzA1, RegY, RegCzV));
      10'd288: word = u_addsub(RegCzGp, RegCzWb, RegCzW, RegCzDp);
      10'd289: word = u_sub(RegCzDd, RegCzD, RegCzDp);
      10'd290: word = u_mul(RegCzC2, RegCzDd, RegCzDd);
      10'd291: word = u_addsub(RegCzG, RegCzGp, RegCzDp, RegCzD);
      10'd292: word = u_chain(u_mul(RegCzPGp, RegCzF, RegCzGp), 1'b1, 1'b0);
      10'd293: word = u_sub(RegCzXs, RegCzD, RegCzW);
      10'd294: word = u_mul(RegCzPG, RegCzE, RegCzG);
      10'd295: word = u_chain(u_swap(u_mul(RegX1, RegCzXs, RegCzC2)), 1'b0, 1'b1);
      10'd296: word = u_addsub(RegCzXsd, RegCzXs, RegCzDp, RegCzW);
      10'd297: word = u_sub(RegCzH, RegCzPG, RegCzPGp);
      10'd298: word = u_chain(u_mul(RegCzSigma, RegCzXsd, RegCzC2), 1'b0, 1'b1);
      10'd299: word = u_mul(RegCzD2, RegCzH, RegCzH);
      10'd300: word = u_branch(CD_SIGN, LbStepNoZ);
      10'd301: word = u_chain(u_mul(RegZ, RegCzZt, RegCzDd), 1'b1, 1'b0);
      10'd302: word = u_swap(u_addsub(RegCzVp, RegX1, RegX1, RegCzSigma));
      10'd303: word = u_sub(RegCzYs, RegCzPG, RegCzA1);
      10'd304: word = u_swap(u_addsub(RegCzQ, RegX1, RegCzSigma, RegCzD2));
      10'd305: word = u_swap(u_sub(RegX, RegCzD2, RegCzSigma));
      10'd306: word = u_swap(u_mul(RegY1, RegCzYs, RegCzVp));
      10'd307: word = u_flow(UO_LOOP, LbLadderStep);
      // Y of 2 R_b after the last step
      10'd308: word = u_mul(RegCzF, RegCzH, RegCzQ);
      10'd309: word = u_swap(u_sub(RegY, RegCzF, RegY1));
      10'd310: word = u_flow(UO_RET, '0);
      // Affine (x, y) of R0 with W0 = Z^-1 from the service, the on-curve
      // recheck, and x in plain form in W9
      10'd311: word = u_op(UO_SVCW);
      10'd312: word = u_zero(RegZ, CK_CURVE);
      10'd313: word = u_flow(UO_CALL, LbAffine);
      10'd314: word = u_mul(RegW5, RegY, RegY);
      10'd315: word = u_mul(RegW6, RegX, RegX);
      10'd316: word = u_add(RegW6, RegW6, RegA);
      10'd317: word = u_mul(RegW7, RegW6, RegX);
      10'd318: word = u_add(RegW7, RegW7, RegB);
      10'd319: word = u_cmp(RegW5, RegW7, CK_CURVE);
      10'd320: word = u_imm(RegW8, 1'b1);
      10'd321: word = u_mul(RegW9, RegX, RegW8);
      10'd322: word = u_flow(UO_RET, '0);
      // ECDSA_SIGN: check d, k = v mod n with v = v_low + v_high R, then fold and
      // blind k. K keeps the unfolded k for s.
      10'd323: word = u_flow(UO_CALL, LbSetupN);
      10'd324: word = u_flow(UO_CALL, LbCheckScalar);
      10'd325: word = u_read(RegRandomHigh, 4'd0);
      10'd326: word = u_imm_word(RegW0, IM_READ, 4'd0);
      10'd327: word = u_muln(RegW1, RegRandom, RegR2N);
      10'd328: word = u_muln(RegW2, RegW0, RegR2N);
      10'd329: word = u_muln(RegW3, RegW2, RegR2N);
      10'd330: word = u_add(RegK, RegW1, RegW3);
      10'd331: word = u_imm(RegW4, 1'b1);
      10'd332: word = u_muln(RegW5, RegK, RegW4);
      10'd333: word = u_zero(RegW5, CK_RETRY);
      10'd334: word = u_flow(UO_CALL, LbFold);
      10'd335: word = u_blind(RegScalar, RegKFold, RegRandomHigh + 7'd1);
      10'd336: word = u_flow(UO_CALL, LbCheckBlind);
      // Nonce inversion on the service beside the ladder
      10'd337: word = u_svc(RegKInv, RegK, RegSvcScratch2, 1'b1);
      10'd338: word = u_muln(RegE, RegIo0, RegR2N);
      10'd339: word = u_muln(RegD, RegIo5, RegR2N);
      10'd340: word = u_flow(UO_CALL, LbSetup);
      10'd341: word = u_copy(RegX, RegGx);
      10'd342: word = u_copy(RegY, RegGy);
      10'd343: word = u_flow(UO_CALL, LbLadder);
      10'd344: word = u_op(UO_SVCW);
      // Z of the sign ladder from the difference R_1 - R_0 = G on a common Z
      10'd345: word = u_sub(RegV0, RegX, RegX1);
      10'd346: word = u_mul(RegV1, RegV0, RegV0);
      10'd347: word = u_add(RegV4, RegY, RegY1);
      10'd348: word = u_chain(u_mul(RegV2, RegX, RegV1), 1'b0, 1'b1);
      10'd349: word = u_chain(u_mul(RegV3, RegX1, RegV1), 1'b0, 1'b1);
      10'd350: word = u_mul(RegV5, RegV4, RegV4);
      10'd351: word = u_sub(RegV6, RegV2, RegV3);
      10'd352: word = u_sub2(RegW11, RegV5, RegV2, RegV3);
      10'd353: word = u_mul(RegW10, RegY, RegV6);
      10'd354: word = u_sub(RegW12, RegV2, RegW11);
      10'd355: word = u_mul(RegW16, RegGy, RegW11);
      10'd356: word = u_mul(RegW13, RegV4, RegW12);
      10'd357: word = u_sub(RegW14, RegW13, RegW10);
      10'd358: word = u_mul(RegW15, RegGx, RegW14);
      10'd359: word = u_svc(RegW17, RegW15, RegSvcScratch, 1'b0);
      10'd360: word = u_copy(RegX, RegV2);
      10'd361: word = u_copy(RegY, RegW10);
      10'd362: word = u_op(UO_SVCW);
      10'd363: word = u_mul(RegW0, RegW17, RegW16);
      10'd364: word = u_zero(RegW0, CK_CURVE);
      10'd365: word = u_flow(UO_CALL, LbFinishAffine);
      // r = x1 mod n and s = k^-1 (e + r d), Montgomery form modulo n
      10'd366: word = u_flow(UO_CALL, LbSetupN);
      10'd367: word = u_muln(RegR, RegW9, RegR2N);
      10'd368: word = u_muln(RegW10, RegR, RegD);
      10'd369: word = u_add(RegSum, RegE, RegW10);
      10'd370: word = u_muln(RegS, RegKInv, RegSum);
      10'd371: word = u_muln(RegIo3, RegR, RegW8);
      10'd372: word = u_muln(RegIo4, RegS, RegW8);
      10'd373: word = u_muln(RegW11, RegS, RegK);
      10'd374: word = u_zero(RegIo3, CK_RETRY);
      10'd375: word = u_zero(RegIo4, CK_RETRY);
      10'd376: word = u_cmp(RegIo3, RegN, CK_RANGE);
      10'd377: word = u_cmp(RegIo4, RegN, CK_RANGE);
      10'd378: word = u_cmp(RegW11, RegSum, CK_VERIFY);
      10'd379: word = u_end_release();
      // X25519: clamped k, u with bit 255 cleared and reduced, lambda with
      // bits 255 and 254 cleared and bit 0 set. 2^255 R mod p is 19 R.
      10'd380: word = u_flow(UO_CALL, LbSetup);
      10'd381: word = u_read(RegIo0, 4'd3);
      10'd382: word = u_mul(RegW0, RegIo0, RegR2);
      10'd383: word = u_imm_word(RegW1, IM_TOP, 4'd3);
      10'd384: word = u_mul(RegW2, RegW1, RegR2);
      10'd385: word = u_imm(RegW3, 1'b0);
      10'd386: word = u_select(RegW4, RegW3, RegW2, SL_READ);
      10'd387: word = u_sub(RegU, RegW0, RegW4);
      10'd388: word = u_read(RegRandom, 4'd0);
      10'd389: word = u_imm_read(RegW6, 4'd0, 1'b1, 1'b0);
      10'd390: word = u_read(RegRandom, 4'd1);
      10'd391: word = u_imm_read(RegW7, 4'd1, 1'b0, 1'b0);
      10'd392: word = u_add(RegW6, RegW6, RegW7);
      10'd393: word = u_read(RegRandom, 4'd2);
      10'd394: word = u_imm_read(RegW7, 4'd2, 1'b0, 1'b0);
      10'd395: word = u_add(RegW6, RegW6, RegW7);
      10'd396: word = u_read(RegRandom, 4'd3);
      10'd397: word = u_imm_read(RegW7, 4'd3, 1'b0, 1'b1);
      10'd398: word = u_add(RegW6, RegW6, RegW7);
      10'd399: word = u_mul(RegW8, RegW6, RegR2);
      // (X, Z) = (1 : 0) in X, Y and (lambda u : lambda) in X1, Y1
      10'd400: word = u_copy(RegX, RegOne);
      10'd401: word = u_imm(RegY, 1'b0);
      10'd402: word = u_mul(RegX1, RegW8, RegU);
      10'd403: word = u_copy(RegY1, RegW8);
      10'd404: word = u_flow(UO_SETC, '0);
      // RFC 7748 step: R_b doubled, R_1-b the differential sum
      10'd405: word = u_bit(RegIo5);
      10'd406: word = u_swap(u_sub(RegW1, RegX, RegY));
      10'd407: word = u_swap(u_add(RegW0, RegX, RegY));
      10'd408: word = u_mul(RegW5, RegW1, RegW1);
      10'd409: word = u_mul(RegW4, RegW0, RegW0);
      10'd410: word = u_swap(u_sub(RegW3, RegX1, RegY1));
      10'd411: word = u_swap(u_add(RegW2, RegX1, RegY1));
      10'd412: word = u_mul(RegW6, RegW3, RegW0);
      10'd413: word = u_mul(RegW7, RegW2, RegW1);
      10'd414: word = u_sub(RegW8, RegW4, RegW5);
      10'd415: word = u_mul(RegW9, RegW8, RegA);
      10'd416: word = u_chain(u_swap(u_mul(RegX, RegW4, RegW5)), 1'b1, 1'b1);
      10'd417: word = u_sub(RegW11, RegW6, RegW7);
      10'd418: word = u_mul(RegW13, RegW11, RegW11);
      10'd419: word = u_add(RegW10, RegW6, RegW7);
      10'd420: word = u_add(RegW12, RegW4, RegW9);
      10'd421: word = u_swap(u_mul(RegY, RegW8, RegW12));
      10'd422: word = u_swap(u_mul(RegX1, RegW10, RegW10));
      10'd423: word = u_chain(u_swap(u_mul(RegY1, RegW13, RegU)), 1'b1, 1'b0);
      10'd424: word = u_flow(UO_LOOP, LbX25519Step);
      // Z2^-1 on the service while the Kummer-line check runs
      10'd425: word = u_svc(RegW0, RegY, RegSvcScratch, 1'b0);
      10'd426: word = u_mul(RegW1, RegX, RegY1);
      10'd427: word = u_mul(RegW2, RegX1, RegY);
      10'd428: word = u_mul(RegW3, RegX, RegX1);
      10'd429: word = u_mul(RegW4, RegY, RegY1);
      10'd430: word = u_sub(RegW5, RegW1, RegW2);
      10'd431: word = u_mul(RegW6, RegW5, RegW5);
      10'd432: word = u_mul(RegW7, RegU, RegU);
      10'd433: word = u_mul(RegW8, RegW6, RegW7);
      10'd434: word = u_add(RegW9, RegW3, RegW4);
      10'd435: word = u_add(RegW10, RegW1, RegW2);
      10'd436: word = u_mul(RegW11, RegW9, RegW10);
      10'd437: word = u_mul(RegW12, RegW3, RegW4);
      10'd438: word = u_add(RegW13, RegA, RegA);
      10'd439: word = u_add(RegW13, RegW13, RegW13);
      10'd440: word = u_add(RegW13, RegW13, RegOne);
      10'd441: word = u_add(RegW13, RegW13, RegOne);
      10'd442: word = u_mul(RegW14, RegW13, RegW12);
      10'd443: word = u_add(RegW14, RegW14, RegW14);
      10'd444: word = u_add(RegW15, RegW11, RegW14);
      10'd445: word = u_mul(RegW16, RegW15, RegU);
      10'd446: word = u_add(RegW16, RegW16, RegW16);
      10'd447: word = u_sub(RegW5, RegW3, RegW4);
      10'd448: word = u_mul(RegW6, RegW5, RegW5);
      10'd449: word = u_add(RegW8, RegW8, RegW6);
      10'd450: word = u_cmp(RegW8, RegW16, CK_VERIFY);
      // u' = X2 Z2^-1 in plain form
      10'd451: word = u_op(UO_SVCW);
      10'd452: word = u_mul(RegW1, RegX, RegW0);
      10'd453: word = u_imm(RegW2, 1'b1);
      10'd454: word = u_mul(RegIo3, RegW1, RegW2);
      10'd455: word = u_cmp(RegIo3, RegP, CK_RANGE);
      10'd456: word = u_zero(RegIo3, CK_ZERO);
      10'd457: word = u_end_release();
      default: word = u_end(ST_BAD_OPCODE);
    endcase
  endfunction

  // Flow decode of every word, read as a table of its own so that the
  // engine's next-address decode does not follow the word's read
  typedef logic [(1 << RomBankW)-1:0][$bits(flow_t)-1:0] flow_table_t;

  function automatic flow_table_t flow_table();
    flow_table_t table_bits;
    // Only the op and condition fields are decoded
    /* verilator lint_off UNUSEDSIGNAL */
    uinstr_t     instr;
    /* verilator lint_on UNUSEDSIGNAL */
    for (int unsigned addr = 0; addr < (1 << RomBankW); addr++) begin
      instr            = word(rom_bank_addr_t'(addr));
      table_bits[addr] = flow_decode(instr.op, instr.cond);
    end
    return table_bits;
  endfunction

  localparam flow_table_t FlowTable = flow_table();

  assign instr_o = word(addr_i);
  assign flow_o  = FlowTable[addr_i];

endmodule
