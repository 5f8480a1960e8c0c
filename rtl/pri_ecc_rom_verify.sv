// =============================================================================
// pri_ecc_rom_verify.sv : ECDSA_VERIFY program, ROM addresses 512 and up
// =============================================================================

module pri_ecc_rom_verify
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  rom_bank_addr_t addr_i,
    output uinstr_t        instr_o,
    output flow_t          flow_o
);

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Every register of the program lies below 32, where the tables start.
  // K_C is never read here. K_B, K_R2 and K_R2N serve as scratch after the
  // checks, and K_GX and K_GY after the first entry of the G table.
  localparam ecc_reg_t RegQx = 7'd0;
  localparam ecc_reg_t RegQy = 7'd1;
  localparam ecc_reg_t RegDigest = 7'd2;
  localparam ecc_reg_t RegSigR = 7'd3;
  localparam ecc_reg_t RegSigS = 7'd4;
  localparam ecc_reg_t RegU1 = 7'd5;
  localparam ecc_reg_t RegU2 = 7'd2;
  localparam ecc_reg_t RegAccX = 7'd6;
  localparam ecc_reg_t RegAccY = 7'd7;
  localparam ecc_reg_t RegAccZ = 7'd8;
  localparam ecc_reg_t RegOpX = 7'd9;
  localparam ecc_reg_t RegOpY = 7'd10;
  localparam ecc_reg_t RegOpZ = 7'd11;
  localparam ecc_reg_t RegT0 = 7'd12;
  localparam ecc_reg_t RegT1 = 7'd13;
  localparam ecc_reg_t RegT2 = 7'd14;
  localparam ecc_reg_t RegT3 = 7'd0;
  localparam ecc_reg_t RegT4 = 7'd1;
  localparam ecc_reg_t RegT5 = 7'd21;
  localparam ecc_reg_t RegT6 = 7'd18;
  localparam ecc_reg_t RegT7 = 7'd22;
  localparam ecc_reg_t RegT8 = 7'd24;
  localparam ecc_reg_t RegBeta4 = 7'd19;
  localparam ecc_reg_t RegDelta = 7'd20;
  localparam ecc_reg_t RegScratch = 7'd28;

  // ===========================================================================
  // Labels
  // ===========================================================================

  localparam rom_addr_t LbOnCurve = 10'd534;
  localparam rom_addr_t LbBuildG = 10'd567;
  localparam rom_addr_t LbBuildGDone = 10'd575;
  localparam rom_addr_t LbBuildQ = 10'd588;
  localparam rom_addr_t LbBuildQDone = 10'd596;
  localparam rom_addr_t LbLoop = 10'd608;
  localparam rom_addr_t LbAddG = 10'd614;
  localparam rom_addr_t LbAddQ = 10'd620;
  localparam rom_addr_t LbAddQNext = 10'd621;
  localparam rom_addr_t LbAfterAdd = 10'd624;
  localparam rom_addr_t LbFinish = 10'd627;
  localparam rom_addr_t LbSigInvalid = 10'd642;
  localparam rom_addr_t LbSigValid = 10'd643;
  localparam rom_addr_t LbSigRange = 10'd644;
  localparam rom_addr_t LbOperandRange = 10'd645;
  localparam rom_addr_t LbPointInfinity = 10'd646;
  localparam rom_addr_t LbOffCurve = 10'd647;
  localparam rom_addr_t LbLoadEntry = 10'd648;
  localparam rom_addr_t LbLoadNegative = 10'd653;
  localparam rom_addr_t LbAdd = 10'd655;
  localparam rom_addr_t LbAddDouble = 10'd675;
  localparam rom_addr_t LbAddTakeOperand = 10'd678;
  localparam rom_addr_t LbAddGeneral = 10'd682;
  localparam rom_addr_t LbDoublePending = 10'd693;
  localparam rom_addr_t LbPendingMinus3 = 10'd696;
  localparam rom_addr_t LbDoubleFresh = 10'd701;
  localparam rom_addr_t LbDoubleGeneral = 10'd703;
  localparam rom_addr_t LbFreshMinus3 = 10'd715;
  localparam rom_addr_t LbCommonMinus3 = 10'd718;
  localparam rom_addr_t LbDoubleTail = 10'd725;

  // Flag branch that waits for the ALU queue only
  function automatic uinstr_t u_test(cond_e cond, rom_addr_t target);
    uinstr_t instr;
    instr             = u_branch(cond, target);
    instr.from_checks = 1'b1;
    return instr;
  endfunction

  // ===========================================================================
  // Program
  // ===========================================================================

  // Products never write a register they read. Table entries have no
  // scoreboard bit, so a sync ends the last table write before the loop.
  function automatic uinstr_t word(rom_bank_addr_t addr);
    unique case (addr)
      // n in the ALU and slot 1, p in the others
      9'd0: word = u_load_alu(1'b1);
      9'd1: word = u_load_mont(2'd1, 1'b1);
      9'd2: word = u_load_mont(2'd2, 1'b0);
      9'd3: word = u_load_mont(2'd3, 1'b0);
      9'd4: word = u_load_mont(2'd0, 1'b0);

      // r and s in 1 to n - 1
      9'd5:  word = u_zero(RegSigR, CK_NONE);
      9'd6:  word = u_test(CD_ZERO, LbSigRange);
      9'd7:  word = u_cmp(RegSigR, RegN, CK_NONE);
      9'd8:  word = u_test(CD_NOT_LESS, LbSigRange);
      9'd9:  word = u_zero(RegSigS, CK_NONE);
      9'd10: word = u_test(CD_ZERO, LbSigRange);
      9'd11: word = u_cmp(RegSigS, RegN, CK_NONE);
      9'd12: word = u_test(CD_NOT_LESS, LbSigRange);

      // e modulo n, one subtraction as e < 2n
      9'd13: word = u_sub(RegDigest, RegDigest, RegN);

      // Q below p, not (0, 0), on the curve
      9'd14: word = u_cmp(RegQx, RegP, CK_NONE);
      9'd15: word = u_test(CD_NOT_LESS, LbOperandRange);
      9'd16: word = u_cmp(RegQy, RegP, CK_NONE);
      9'd17: word = u_test(CD_NOT_LESS, LbOperandRange);
      9'd18: word = u_zero(RegQx, CK_NONE);
      9'd19: word = u_test(CD_NONZERO, LbOnCurve);
      9'd20: word = u_zero(RegQy, CK_NONE);
      9'd21: word = u_test(CD_ZERO, LbPointInfinity);
      9'd22: word = u_load_alu(1'b0);
      9'd23: word = u_mul(RegAccX, RegQx, RegR2);
      9'd24: word = u_mul(RegAccY, RegQy, RegR2);
      9'd25: word = u_mul(RegT0, RegAccY, RegAccY);
      9'd26: word = u_mul(RegT1, RegAccX, RegAccX);
      9'd27: word = u_add(RegT1, RegT1, RegA);
      9'd28: word = u_mul(RegT2, RegT1, RegAccX);
      9'd29: word = u_add(RegT2, RegT2, RegB);
      9'd30: word = u_cmp(RegT0, RegT2, CK_NONE);
      9'd31: word = u_test(CD_NOT_EQUAL, LbOffCurve);

      // w = s^-1 mod n beside the tables
      9'd32: word = u_muln(RegU1, RegSigS, RegR2N);
      9'd33: word = u_svc(RegSigS, RegU1, RegScratch, 1'b1);
      9'd34: word = u_load_mont(2'd1, 1'b0);

      // Q entry 0, then the G table
      9'd35: word = u_verify(VF_FIRST, RegTabX, RegTabX);
      9'd36: word = u_verify(VF_BUILD_Q, RegTabX, RegTabX);
      9'd37: word = u_copy(RegTabX, RegAccX);
      9'd38: word = u_copy(RegTabY, RegAccY);
      9'd39: word = u_copy(RegTabZ, RegOne);
      9'd40: word = u_verify(VF_BUILD_G, RegTabX, RegTabX);
      9'd41: word = u_copy(RegTabX, RegGx);
      9'd42: word = u_copy(RegTabY, RegGy);
      9'd43: word = u_copy(RegTabZ, RegOne);
      9'd44: word = u_copy(RegAccX, RegGx);
      9'd45: word = u_copy(RegAccY, RegGy);
      9'd46: word = u_copy(RegAccZ, RegOne);
      9'd47: word = u_flow(UO_CALL, LbDoubleFresh);
      9'd48: word = u_sub2(RegAccY, RegT5, RegT2, RegT2);
      9'd49: word = u_copy(RegOpX, RegAccX);
      9'd50: word = u_copy(RegOpY, RegAccY);
      9'd51: word = u_copy(RegOpZ, RegAccZ);
      9'd52: word = u_copy(RegAccX, RegTabX);
      9'd53: word = u_copy(RegAccY, RegTabY);
      9'd54: word = u_copy(RegAccZ, RegTabZ);
      9'd55: word = u_branch(CD_VERIFY_FULL, LbBuildGDone);
      9'd56: word = u_flow(UO_CALL, LbAdd);
      9'd57: word = u_verify(VF_NEXT, RegTabX, RegTabX);
      9'd58: word = u_verify(VF_BUILD_G, RegTabX, RegTabX);
      9'd59: word = u_copy(RegTabX, RegAccX);
      9'd60: word = u_copy(RegTabY, RegAccY);
      9'd61: word = u_copy(RegTabZ, RegAccZ);
      9'd62: word = u_flow(UO_JUMP, LbBuildG);

      // Q table
      9'd63: word = u_verify(VF_FIRST, RegTabX, RegTabX);
      9'd64: word = u_verify(VF_BUILD_Q, RegTabX, RegTabX);
      9'd65: word = u_copy(RegAccX, RegTabX);
      9'd66: word = u_copy(RegAccY, RegTabY);
      9'd67: word = u_copy(RegAccZ, RegTabZ);
      9'd68: word = u_flow(UO_CALL, LbDoubleFresh);
      9'd69: word = u_sub2(RegAccY, RegT5, RegT2, RegT2);
      9'd70: word = u_copy(RegOpX, RegAccX);
      9'd71: word = u_copy(RegOpY, RegAccY);
      9'd72: word = u_copy(RegOpZ, RegAccZ);
      9'd73: word = u_copy(RegAccX, RegTabX);
      9'd74: word = u_copy(RegAccY, RegTabY);
      9'd75: word = u_copy(RegAccZ, RegTabZ);
      9'd76: word = u_branch(CD_VERIFY_FULL, LbBuildQDone);
      9'd77: word = u_flow(UO_CALL, LbAdd);
      9'd78: word = u_verify(VF_NEXT, RegTabX, RegTabX);
      9'd79: word = u_verify(VF_BUILD_Q, RegTabX, RegTabX);
      9'd80: word = u_copy(RegTabX, RegAccX);
      9'd81: word = u_copy(RegTabY, RegAccY);
      9'd82: word = u_copy(RegTabZ, RegAccZ);
      9'd83: word = u_flow(UO_JUMP, LbBuildQ);
      9'd84: word = u_op(UO_SYNC);

      // u1 = e w and u2 = r w on slot 1
      9'd85: word = u_op(UO_SVCW);
      9'd86: word = u_load_mont(2'd1, 1'b1);
      9'd87: word = u_muln(RegU1, RegDigest, RegSigS);
      9'd88: word = u_muln(RegU2, RegSigR, RegSigS);
      9'd89: word = u_load_mont(2'd1, 1'b0);
      9'd90: word = u_verify(VF_SCAN, RegU1, RegU2);

      // Shamir loop from infinity, Y pending as T5 - 2 T2 after a doubling
      9'd91:  word = u_imm(RegAccZ, 1'b0);
      9'd92:  word = u_imm(RegDelta, 1'b0);
      9'd93:  word = u_copy(RegAccX, RegOne);
      9'd94:  word = u_copy(RegT5, RegOne);
      9'd95:  word = u_imm(RegT2, 1'b0);
      9'd96:  word = u_verify(VF_STEP, RegTabX, RegTabX);
      9'd97:  word = u_branch(CD_VERIFY_G, LbAddG);
      9'd98:  word = u_branch(CD_VERIFY_Q, LbAddQ);
      9'd99:  word = u_branch(CD_VERIFY_LAST, LbFinish);
      9'd100: word = u_flow(UO_CALL, LbDoublePending);
      9'd101: word = u_flow(UO_JUMP, LbLoop);
      9'd102: word = u_sub2(RegAccY, RegT5, RegT2, RegT2);
      9'd103: word = u_verify(VF_TABLE_G, RegTabX, RegTabX);
      9'd104: word = u_flow(UO_CALL, LbLoadEntry);
      9'd105: word = u_flow(UO_CALL, LbAdd);
      9'd106: word = u_branch(CD_VERIFY_Q, LbAddQNext);
      9'd107: word = u_flow(UO_JUMP, LbAfterAdd);
      9'd108: word = u_sub2(RegAccY, RegT5, RegT2, RegT2);
      9'd109: word = u_verify(VF_TABLE_Q, RegTabX, RegTabX);
      9'd110: word = u_flow(UO_CALL, LbLoadEntry);
      9'd111: word = u_flow(UO_CALL, LbAdd);
      9'd112: word = u_branch(CD_VERIFY_LAST, LbFinish);
      9'd113: word = u_flow(UO_CALL, LbDoubleFresh);
      9'd114: word = u_flow(UO_JUMP, LbLoop);

      // x = r Z^2 or (r + n) Z^2
      9'd115: word = u_zero(RegAccZ, CK_NONE);
      9'd116: word = u_test(CD_ZERO, LbSigInvalid);
      9'd117: word = u_mul(RegT0, RegAccZ, RegAccZ);
      9'd118: word = u_imm(RegT1, 1'b1);
      9'd119: word = u_mul(RegT2, RegAccX, RegT1);
      9'd120: word = u_mul(RegT3, RegT0, RegSigR);
      9'd121: word = u_sub(RegT4, RegP, RegN);
      9'd122: word = u_cmp(RegT2, RegT3, CK_NONE);
      9'd123: word = u_test(CD_EQUAL, LbSigValid);
      9'd124: word = u_cmp(RegSigR, RegT4, CK_NONE);
      9'd125: word = u_test(CD_NOT_LESS, LbSigInvalid);
      9'd126: word = u_add(RegT5, RegSigR, RegN);
      9'd127: word = u_mul(RegT6, RegT0, RegT5);
      9'd128: word = u_cmp(RegT2, RegT6, CK_NONE);
      9'd129: word = u_test(CD_EQUAL, LbSigValid);
      9'd130: word = u_end(ST_SIG_INVALID);
      9'd131: word = u_end(ST_OK);
      9'd132: word = u_end(ST_SIG_RANGE);
      9'd133: word = u_end(ST_OPERAND_RANGE);
      9'd134: word = u_end(ST_POINT_INFINITY);
      9'd135: word = u_end(ST_POINT_OFF_CURVE);

      // Selected entry into the operand
      9'd136: word = u_copy(RegOpZ, RegTabZ);
      9'd137: word = u_copy(RegOpX, RegTabX);
      9'd138: word = u_branch(CD_VERIFY_NEG, LbLoadNegative);
      9'd139: word = u_copy(RegOpY, RegTabY);
      9'd140: word = u_flow(UO_RET, '0);
      9'd141: word = u_sub(RegOpY, RegP, RegTabY);
      9'd142: word = u_flow(UO_RET, '0);

      // Accumulator plus operand
      9'd143: word = u_zero(RegAccZ, CK_NONE);
      9'd144: word = u_test(CD_ZERO, LbAddTakeOperand);
      9'd145: word = u_mul(RegT0, RegAccZ, RegAccZ);
      9'd146: word = u_mul(RegT1, RegOpZ, RegOpZ);
      9'd147: word = u_mul(RegT2, RegAccZ, RegOpZ);
      9'd148: word = u_mul(RegT4, RegAccZ, RegT0);
      9'd149: word = u_mul(RegT6, RegOpZ, RegT1);
      9'd150: word = u_mul(RegT3, RegOpX, RegT0);
      9'd151: word = u_mul(RegT7, RegOpY, RegT4);
      9'd152: word = u_mul(RegT8, RegAccY, RegT6);
      9'd153: word = u_mul(RegT5, RegAccX, RegT1);
      9'd154: word = u_sub(RegT7, RegT7, RegT8);
      9'd155: word = u_sub(RegT3, RegT3, RegT5);
      9'd156: word = u_mul(RegT0, RegT3, RegT3);
      9'd157: word = u_zero(RegT3, CK_NONE);
      9'd158: word = u_test(CD_NONZERO, LbAddGeneral);
      9'd159: word = u_zero(RegT7, CK_NONE);
      9'd160: word = u_test(CD_ZERO, LbAddDouble);
      9'd161: word = u_imm(RegAccZ, 1'b0);
      9'd162: word = u_flow(UO_RET, '0);
      9'd163: word = u_flow(UO_CALL, LbDoubleFresh);
      9'd164: word = u_sub2(RegAccY, RegT5, RegT2, RegT2);
      9'd165: word = u_flow(UO_RET, '0);
      9'd166: word = u_copy(RegAccX, RegOpX);
      9'd167: word = u_copy(RegAccY, RegOpY);
      9'd168: word = u_copy(RegAccZ, RegOpZ);
      9'd169: word = u_flow(UO_RET, '0);
      9'd170: word = u_mul(RegAccZ, RegT2, RegT3);
      9'd171: word = u_mul(RegT1, RegT7, RegT7);
      9'd172: word = u_mul(RegT4, RegT3, RegT0);
      9'd173: word = u_mul(RegT6, RegT5, RegT0);
      9'd174: word = u_mul(RegT2, RegT8, RegT4);
      9'd175: word = u_sub2(RegAccX, RegT1, RegT4, RegT6);
      9'd176: word = u_sub(RegAccX, RegAccX, RegT6);
      9'd177: word = u_sub(RegT6, RegT6, RegAccX);
      9'd178: word = u_mul(RegT0, RegT7, RegT6);
      9'd179: word = u_sub(RegAccY, RegT0, RegT2);
      9'd180: word = u_flow(UO_RET, '0);

      // Doubling. Delta holds Z^2 on entry and on return, and Y is returned
      // pending as T5 - 2 T2 (T2 = 4 gamma^2), so that the next doubling issues
      // its first product before Y is known.
      9'd181: word = u_branch(CD_A_MINUS3, LbPendingMinus3);
      9'd182: word = u_sub2(RegAccY, RegT5, RegT2, RegT2);
      9'd183: word = u_flow(UO_JUMP, LbDoubleGeneral);
      9'd184: word = u_sub(RegOpX, RegAccX, RegDelta);
      9'd185: word = u_add(RegOpY, RegAccX, RegDelta);
      9'd186: word = u_mul(RegT7, RegOpX, RegOpY);
      9'd187: word = u_sub2(RegAccY, RegT5, RegT2, RegT2);
      9'd188: word = u_flow(UO_JUMP, LbCommonMinus3);
      9'd189: word = u_mul(RegDelta, RegAccZ, RegAccZ);
      9'd190: word = u_branch(CD_A_MINUS3, LbFreshMinus3);

      // General a
      9'd191: word = u_mul(RegT7, RegAccX, RegAccX);
      9'd192: word = u_mul(RegT5, RegDelta, RegA);
      9'd193: word = u_add(RegT6, RegAccX, RegAccX);
      9'd194: word = u_add(RegT6, RegT6, RegT6);
      9'd195: word = u_mul(RegT1, RegAccY, RegAccY);
      9'd196: word = u_add(RegT2, RegAccY, RegAccZ);
      9'd197: word = u_mul(RegT3, RegT2, RegT2);
      9'd198: word = u_mul(RegT4, RegT5, RegDelta);
      9'd199: word = u_add(RegT8, RegT7, RegT7);
      9'd200: word = u_add(RegT8, RegT8, RegT7);
      9'd201: word = u_add(RegT8, RegT8, RegT4);
      9'd202: word = u_flow(UO_JUMP, LbDoubleTail);

      // a = -3
      9'd203: word = u_sub(RegOpX, RegAccX, RegDelta);
      9'd204: word = u_add(RegOpY, RegAccX, RegDelta);
      9'd205: word = u_mul(RegT7, RegOpX, RegOpY);
      9'd206: word = u_mul(RegT1, RegAccY, RegAccY);
      9'd207: word = u_add(RegT2, RegAccY, RegAccZ);
      9'd208: word = u_add(RegT6, RegAccX, RegAccX);
      9'd209: word = u_add(RegT6, RegT6, RegT6);
      9'd210: word = u_mul(RegT3, RegT2, RegT2);
      9'd211: word = u_add(RegT8, RegT7, RegT7);
      9'd212: word = u_add(RegT8, RegT8, RegT7);

      // alpha in T8, 4 X in T6, gamma in T1, (Y + Z)^2 in T3
      9'd213: word = u_mul(RegT0, RegT8, RegT8);
      9'd214: word = u_mul(RegBeta4, RegT6, RegT1);
      9'd215: word = u_sub2(RegAccZ, RegT3, RegT1, RegDelta);
      9'd216: word = u_mul(RegDelta, RegAccZ, RegAccZ);
      9'd217: word = u_add(RegOpZ, RegT1, RegT1);
      9'd218: word = u_mul(RegT2, RegOpZ, RegOpZ);
      9'd219: word = u_sub2(RegAccX, RegT0, RegBeta4, RegBeta4);
      9'd220: word = u_sub(RegT4, RegBeta4, RegAccX);
      9'd221: word = u_mul(RegT5, RegT8, RegT4);
      9'd222: word = u_flow(UO_RET, '0);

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
