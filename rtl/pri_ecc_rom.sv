// =============================================================================
// pri_ecc_rom.sv : point sequencer micro-program ROM
// =============================================================================

module pri_ecc_rom
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  rom_addr_t  addr_i,
    output uinstr_t    instr_o,
    input  ecc_entry_e entry_i,
    output rom_addr_t  entry_addr_o
);

  // ===========================================================================
  // Labels
  // ===========================================================================

  localparam rom_addr_t LbEntryValidate = 8'd0;
  localparam rom_addr_t LbEntryDouble = 8'd3;
  localparam rom_addr_t LbEntryAdd = 8'd7;
  localparam rom_addr_t LbEntryAffine = 8'd14;
  localparam rom_addr_t LbAffineInfinity = 8'd25;
  localparam rom_addr_t LbExitPoint = 8'd26;
  localparam rom_addr_t LbSetup = 8'd34;
  localparam rom_addr_t LbEnterPoint = 8'd40;
  localparam rom_addr_t LbValidate = 8'd44;
  localparam rom_addr_t LbValidateCurve = 8'd52;
  localparam rom_addr_t LbOffCurve = 8'd62;
  localparam rom_addr_t LbInfinity = 8'd63;
  localparam rom_addr_t LbDouble = 8'd64;
  localparam rom_addr_t LbDoubleMinus3 = 8'd89;
  localparam rom_addr_t LbAdd = 8'd111;
  localparam rom_addr_t LbAddReturn = 8'd133;
  localparam rom_addr_t LbAddTakeQ = 8'd134;
  localparam rom_addr_t LbAddGeneral = 8'd138;
  localparam rom_addr_t LbAffine = 8'd150;
  localparam rom_addr_t LbAffineLoop = 8'd152;
  localparam rom_addr_t LbBadEntry = 8'd255;

  always_comb begin
    unique case (entry_i)
      EP_VALIDATE: entry_addr_o = LbEntryValidate;
      EP_DOUBLE:   entry_addr_o = LbEntryDouble;
      EP_ADD:      entry_addr_o = LbEntryAdd;
      EP_AFFINE:   entry_addr_o = LbEntryAffine;
      default:     entry_addr_o = LbBadEntry;
    endcase
  end

  // ===========================================================================
  // Programs
  // ===========================================================================

  // Products never write a register they read, to avoid relying on the order
  // of the array's operand reads and result writes. ALU commands may work in
  // place.
  always_comb begin
    unique case (addr_i)
      // Entry: validate the affine point (R0, R1)
      8'd0: instr_o = u_flow(UO_CALL, LbSetup);
      8'd1: instr_o = u_flow(UO_CALL, LbValidate);
      8'd2: instr_o = u_end(ST_OK);

      // Entry: double (R0, R1, R2)
      8'd3: instr_o = u_flow(UO_CALL, LbSetup);
      8'd4: instr_o = u_flow(UO_CALL, LbEnterPoint);
      8'd5: instr_o = u_flow(UO_CALL, LbDouble);
      8'd6: instr_o = u_flow(UO_JUMP, LbExitPoint);

      // Entry: add (R3, R4, R5) to (R0, R1, R2)
      8'd7:  instr_o = u_flow(UO_CALL, LbSetup);
      8'd8:  instr_o = u_flow(UO_CALL, LbEnterPoint);
      8'd9:  instr_o = u_mul(RegIo0, RegIo3, RegR2);
      8'd10: instr_o = u_mul(RegIo1, RegIo4, RegR2);
      8'd11: instr_o = u_mul(RegIo2, RegIo5, RegR2);
      8'd12: instr_o = u_flow(UO_CALL, LbAdd);
      8'd13: instr_o = u_flow(UO_JUMP, LbExitPoint);

      // Entry: affine form of (R0, R1, R2)
      8'd14: instr_o = u_flow(UO_CALL, LbSetup);
      8'd15: instr_o = u_flow(UO_CALL, LbEnterPoint);
      8'd16: instr_o = u_flow(UO_CALL, LbAffine);
      8'd17: instr_o = u_imm(RegW5, 1'b1);
      8'd18: instr_o = u_mul(RegIo0, RegX, RegW5);
      8'd19: instr_o = u_mul(RegIo1, RegY, RegW5);
      8'd20: instr_o = u_cmp(RegIo0, RegP, 1'b1);
      8'd21: instr_o = u_cmp(RegIo1, RegP, 1'b1);
      8'd22: instr_o = u_zero(RegZ);
      8'd23: instr_o = u_branch(CD_ZERO, LbAffineInfinity);
      8'd24: instr_o = u_end(ST_OK);
      8'd25: instr_o = u_end(ST_POINT_INFINITY);

      // Leave the Montgomery domain into (R0, R1, R2)
      8'd26: instr_o = u_imm(RegW5, 1'b1);
      8'd27: instr_o = u_mul(RegIo0, RegX, RegW5);
      8'd28: instr_o = u_mul(RegIo1, RegY, RegW5);
      8'd29: instr_o = u_mul(RegIo2, RegZ, RegW5);
      8'd30: instr_o = u_cmp(RegIo0, RegP, 1'b1);
      8'd31: instr_o = u_cmp(RegIo1, RegP, 1'b1);
      8'd32: instr_o = u_cmp(RegIo2, RegP, 1'b1);
      8'd33: instr_o = u_end(ST_OK);

      // Load p into the ALU and every array slot this sequencer owns
      8'd34: instr_o = u_load_alu();
      8'd35: instr_o = u_load_mont(2'd0);
      8'd36: instr_o = u_load_mont(2'd1);
      8'd37: instr_o = u_load_mont(2'd2);
      8'd38: instr_o = u_load_mont(2'd3);
      8'd39: instr_o = u_flow(UO_RET, '0);

      // Enter the Montgomery domain from (R0, R1, R2)
      8'd40: instr_o = u_mul(RegX, RegIo0, RegR2);
      8'd41: instr_o = u_mul(RegY, RegIo1, RegR2);
      8'd42: instr_o = u_mul(RegZ, RegIo2, RegR2);
      8'd43: instr_o = u_flow(UO_RET, '0);

      // Validation: range, infinity, then y^2 = (x^2 + a) x + b
      8'd44: instr_o = u_cmp(RegIo0, RegP, 1'b0);
      8'd45: instr_o = u_branch(CD_NOT_LESS, LbOffCurve);
      8'd46: instr_o = u_cmp(RegIo1, RegP, 1'b0);
      8'd47: instr_o = u_branch(CD_NOT_LESS, LbOffCurve);
      8'd48: instr_o = u_zero(RegIo0);
      8'd49: instr_o = u_branch(CD_NONZERO, LbValidateCurve);
      8'd50: instr_o = u_zero(RegIo1);
      8'd51: instr_o = u_branch(CD_ZERO, LbInfinity);
      8'd52: instr_o = u_mul(RegX, RegIo0, RegR2);
      8'd53: instr_o = u_mul(RegY, RegIo1, RegR2);
      8'd54: instr_o = u_mul(RegW0, RegY, RegY);
      8'd55: instr_o = u_mul(RegW1, RegX, RegX);
      8'd56: instr_o = u_add(RegW1, RegW1, RegA);
      8'd57: instr_o = u_mul(RegW2, RegW1, RegX);
      8'd58: instr_o = u_add(RegW2, RegW2, RegB);
      8'd59: instr_o = u_cmp(RegW0, RegW2, 1'b0);
      8'd60: instr_o = u_branch(CD_NOT_EQUAL, LbOffCurve);
      8'd61: instr_o = u_flow(UO_RET, '0);
      8'd62: instr_o = u_end(ST_POINT_OFF_CURVE);
      8'd63: instr_o = u_end(ST_POINT_INFINITY);

      // Doubling, general a
      8'd64: instr_o = u_branch(CD_A_MINUS3, LbDoubleMinus3);
      8'd65: instr_o = u_mul(RegW0, RegX, RegX);
      8'd66: instr_o = u_add(RegW3, RegY, RegZ);
      8'd67: instr_o = u_mul(RegW1, RegY, RegY);
      8'd68: instr_o = u_mul(RegW2, RegZ, RegZ);
      8'd69: instr_o = u_mul(RegW4, RegW3, RegW3);
      8'd70: instr_o = u_add(RegW5, RegX, RegW1);
      8'd71: instr_o = u_mul(RegW3, RegW5, RegW5);
      8'd72: instr_o = u_sub2(RegZ, RegW4, RegW1, RegW2);
      8'd73: instr_o = u_mul(RegW4, RegW1, RegW1);
      8'd74: instr_o = u_mul(RegW5, RegW2, RegW2);
      8'd75: instr_o = u_mul(RegW2, RegW5, RegA);
      8'd76: instr_o = u_sub2(RegW3, RegW3, RegW0, RegW4);
      8'd77: instr_o = u_add(RegW3, RegW3, RegW3);
      8'd78: instr_o = u_add(RegW1, RegW0, RegW0);
      8'd79: instr_o = u_add(RegW1, RegW1, RegW0);
      8'd80: instr_o = u_add(RegW1, RegW1, RegW2);
      8'd81: instr_o = u_mul(RegW5, RegW1, RegW1);
      8'd82: instr_o = u_sub2(RegX, RegW5, RegW3, RegW3);
      8'd83: instr_o = u_sub(RegW0, RegW3, RegX);
      8'd84: instr_o = u_mul(RegW5, RegW1, RegW0);
      8'd85: instr_o = u_add(RegW4, RegW4, RegW4);
      8'd86: instr_o = u_add(RegW4, RegW4, RegW4);
      8'd87: instr_o = u_sub2(RegY, RegW5, RegW4, RegW4);
      8'd88: instr_o = u_flow(UO_RET, '0);

      // Doubling, a = -3
      8'd89:  instr_o = u_mul(RegW0, RegZ, RegZ);
      8'd90:  instr_o = u_add(RegW3, RegY, RegZ);
      8'd91:  instr_o = u_mul(RegW1, RegY, RegY);
      8'd92:  instr_o = u_sub(RegW4, RegX, RegW0);
      8'd93:  instr_o = u_add(RegW5, RegX, RegW0);
      8'd94:  instr_o = u_mul(RegZ, RegW3, RegW3);
      8'd95:  instr_o = u_mul(RegW2, RegX, RegW1);
      8'd96:  instr_o = u_mul(RegW3, RegW4, RegW5);
      8'd97:  instr_o = u_sub2(RegZ, RegZ, RegW1, RegW0);
      8'd98:  instr_o = u_add(RegW4, RegW3, RegW3);
      8'd99:  instr_o = u_add(RegW4, RegW4, RegW3);
      8'd100: instr_o = u_add(RegW2, RegW2, RegW2);
      8'd101: instr_o = u_add(RegW2, RegW2, RegW2);
      8'd102: instr_o = u_mul(RegW5, RegW4, RegW4);
      8'd103: instr_o = u_mul(RegW0, RegW1, RegW1);
      8'd104: instr_o = u_sub2(RegX, RegW5, RegW2, RegW2);
      8'd105: instr_o = u_sub(RegW3, RegW2, RegX);
      8'd106: instr_o = u_mul(RegW5, RegW4, RegW3);
      8'd107: instr_o = u_add(RegW0, RegW0, RegW0);
      8'd108: instr_o = u_add(RegW0, RegW0, RegW0);
      8'd109: instr_o = u_sub2(RegY, RegW5, RegW0, RegW0);
      8'd110: instr_o = u_flow(UO_RET, '0);

      // Addition of (R0, R1, R2) to the accumulator. The branches read only
      // public points.
      8'd111: instr_o = u_zero(RegZ);
      8'd112: instr_o = u_branch(CD_ZERO, LbAddTakeQ);
      8'd113: instr_o = u_zero(RegIo2);
      8'd114: instr_o = u_branch(CD_ZERO, LbAddReturn);
      8'd115: instr_o = u_mul(RegW0, RegZ, RegZ);
      8'd116: instr_o = u_mul(RegW1, RegIo2, RegIo2);
      8'd117: instr_o = u_mul(RegW2, RegX, RegW1);
      8'd118: instr_o = u_mul(RegW3, RegIo0, RegW0);
      8'd119: instr_o = u_mul(RegW4, RegIo2, RegW1);
      8'd120: instr_o = u_mul(RegW5, RegZ, RegW0);
      8'd121: instr_o = u_mul(RegW1, RegY, RegW4);
      8'd122: instr_o = u_mul(RegW0, RegIo1, RegW5);
      8'd123: instr_o = u_mul(RegIo0, RegZ, RegIo2);
      8'd124: instr_o = u_sub(RegW3, RegW3, RegW2);
      8'd125: instr_o = u_sub(RegW0, RegW0, RegW1);
      8'd126: instr_o = u_zero(RegW3);
      8'd127: instr_o = u_branch(CD_NONZERO, LbAddGeneral);
      8'd128: instr_o = u_zero(RegW0);
      8'd129: instr_o = u_branch(CD_ZERO, LbDouble);
      8'd130: instr_o = u_imm(RegZ, 1'b0);
      8'd131: instr_o = u_copy(RegX, RegOne);
      8'd132: instr_o = u_copy(RegY, RegOne);
      8'd133: instr_o = u_flow(UO_RET, '0);
      8'd134: instr_o = u_copy(RegX, RegIo0);
      8'd135: instr_o = u_copy(RegY, RegIo1);
      8'd136: instr_o = u_copy(RegZ, RegIo2);
      8'd137: instr_o = u_flow(UO_RET, '0);
      8'd138: instr_o = u_mul(RegW4, RegW3, RegW3);
      8'd139: instr_o = u_mul(RegZ, RegIo0, RegW3);
      8'd140: instr_o = u_mul(RegW5, RegW4, RegW3);
      8'd141: instr_o = u_mul(RegIo1, RegW2, RegW4);
      8'd142: instr_o = u_mul(RegIo2, RegW0, RegW0);
      8'd143: instr_o = u_mul(RegW2, RegW1, RegW5);
      8'd144: instr_o = u_sub2(RegX, RegIo2, RegW5, RegIo1);
      8'd145: instr_o = u_sub(RegX, RegX, RegIo1);
      8'd146: instr_o = u_sub(RegW4, RegIo1, RegX);
      8'd147: instr_o = u_mul(RegIo2, RegW0, RegW4);
      8'd148: instr_o = u_sub(RegY, RegIo2, RegW2);
      8'd149: instr_o = u_flow(UO_RET, '0);

      // Affine form: Z^(p-2) by square and always multiply, with the factor
      // chosen by a select on the public bit, then X Z^-2 and Y Z^-3
      8'd150: instr_o = u_copy(RegW0, RegOne);
      8'd151: instr_o = u_flow(UO_SETC, '0);
      8'd152: instr_o = u_select(RegW1, RegOne, RegZ, SL_EXP);
      8'd153: instr_o = u_mul(RegW2, RegW0, RegW0);
      8'd154: instr_o = u_mul(RegW0, RegW2, RegW1);
      8'd155: instr_o = u_flow(UO_LOOP, LbAffineLoop);
      8'd156: instr_o = u_mul(RegW1, RegW0, RegW0);
      8'd157: instr_o = u_mul(RegW2, RegW1, RegW0);
      8'd158: instr_o = u_mul(RegW3, RegX, RegW1);
      8'd159: instr_o = u_mul(RegW4, RegY, RegW2);
      8'd160: instr_o = u_copy(RegX, RegW3);
      8'd161: instr_o = u_copy(RegY, RegW4);
      8'd162: instr_o = u_flow(UO_RET, '0);

      default: instr_o = u_end(ST_BAD_OPCODE);
    endcase
  end

endmodule
