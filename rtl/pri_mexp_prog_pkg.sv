// =============================================================================
// pri_mexp_prog_pkg.sv : RSA_CRT and DH step programs
// =============================================================================

package pri_mexp_prog_pkg;

  import pri_pkg::*;
  import pri_mexp_pkg::*;

  // ===========================================================================
  // Step builders
  // ===========================================================================

  function automatic prog_step_t blank_step(step_kind_e kind);
    prog_step_t step;
    step             = '0;
    step.kind        = kind;
    step.alu_op      = MA_ZERO;
    step.size        = SZ_N;
    step.imm         = IM_ZERO;
    step.rule        = FR_NONE;
    step.modulus     = MD_N;
    step.repeat_mode = RP_ONCE;
    step.cond        = CD_ALWAYS;
    step.ladders     = LD_BOTH;
    return step;
  endfunction

  function automatic prog_step_t alu(
      malu_op_e op, prog_region_e a, prog_region_e b, prog_region_e dest, step_size_e size,
      flag_rule_e rule = FR_NONE, step_imm_e imm = IM_ZERO, step_cond_e cond = CD_ALWAYS,
      step_repeat_e repeat_mode = RP_ONCE);
    prog_step_t step;
    step             = blank_step(SK_ALU);
    step.alu_op      = op;
    step.a           = a;
    step.b           = b;
    step.dest        = dest;
    step.size        = size;
    step.rule        = rule;
    step.imm         = imm;
    step.cond        = cond;
    step.repeat_mode = repeat_mode;
    return step;
  endfunction

  function automatic prog_step_t test(malu_op_e op, prog_region_e a, prog_region_e b,
                                      step_size_e size, flag_rule_e rule,
                                      step_cond_e cond = CD_ALWAYS);
    return alu(op, a, b, PR_T0, size, rule, IM_ZERO, cond);
  endfunction

  function automatic prog_step_t imm(prog_region_e dest, step_size_e size, step_imm_e value,
                                     step_cond_e cond = CD_ALWAYS);
    return alu(MA_IMM, PR_M, PR_M, dest, size, FR_NONE, value, cond);
  endfunction

  function automatic prog_step_t mul(prog_region_e a, prog_region_e b, prog_region_e dest,
                                     step_size_e size, step_modulus_e modulus,
                                     step_repeat_e repeat_mode = RP_ONCE);
    prog_step_t step;
    step             = blank_step(SK_MUL);
    step.a           = a;
    step.b           = b;
    step.dest        = dest;
    step.size        = size;
    step.modulus     = modulus;
    step.repeat_mode = repeat_mode;
    return step;
  endfunction

  function automatic prog_step_t load(prog_region_e modulus_region, step_size_e size,
                                      step_modulus_e modulus);
    prog_step_t step;
    step         = blank_step(SK_LOAD);
    step.a       = modulus_region;
    step.size    = size;
    step.modulus = modulus;
    return step;
  endfunction

  function automatic prog_step_t blind(prog_region_e exponent, prog_region_e modulus,
                                       prog_region_e random, prog_region_e dest, step_size_e size);
    prog_step_t step;
    step      = blank_step(SK_BLIND);
    step.a    = exponent;
    step.b    = modulus;
    step.c    = random;
    step.dest = dest;
    step.size = size;
    return step;
  endfunction

  function automatic prog_step_t pair(prog_region_e a, prog_region_e b, prog_region_e c,
                                      prog_region_e dest, prog_region_e dest_b, step_size_e size,
                                      step_modulus_e modulus);
    prog_step_t step;
    step         = blank_step(SK_PAIR);
    step.a       = a;
    step.b       = b;
    step.c       = c;
    step.dest    = dest;
    step.dest_b  = dest_b;
    step.size    = size;
    step.modulus = modulus;
    return step;
  endfunction

  function automatic prog_step_t when(step_cond_e cond, prog_step_t step);
    prog_step_t conditional;
    conditional      = step;
    conditional.cond = cond;
    return conditional;
  endfunction

  function automatic prog_step_t posted(prog_step_t step);
    prog_step_t unwaited;
    unwaited        = step;
    unwaited.posted = 1'b1;
    return unwaited;
  endfunction

  // ALU steps of q use the ALU's second modulus context
  function automatic prog_step_t on_q(prog_step_t step);
    prog_step_t moved;
    moved         = step;
    moved.modulus = MD_Q;
    return moved;
  endfunction

  function automatic prog_step_t ladder(step_ladder_e ladders, step_cond_e cond);
    prog_step_t step;
    step         = blank_step(SK_LADDER);
    step.ladders = ladders;
    step.cond    = cond;
    return step;
  endfunction

  // ===========================================================================
  // RSA_CRT
  // ===========================================================================

  // R_p = 2^(64 sp). R_p^2 mod p comes from y = R_p^4 mod N, split at word
  // sp: y R_p^-2 = hi R_p^-1 + lo R_p^-2 mod p, so no division is needed.
  // m R_p mod p is formed the same way from the halves of m.
  function automatic prog_step_t crt_step(logic [ProgCounterW-1:0] pc);
    unique case (pc)
      // Moduli, then lengths, range and exponents
      7'd0:  return test(MA_ZERO, PR_KP, PR_KP, SZ_P, FR_MODULUS);
      7'd1:  return test(MA_ZERO, PR_KQ, PR_KQ, SZ_P, FR_MODULUS);
      7'd2:  return test(MA_ZERO, PR_KN, PR_KN, SZ_N, FR_MODULUS);
      7'd3:  return blank_step(SK_CHECK);
      7'd4:  return imm(PR_T0, SZ_N, IM_TOP);
      7'd5:  return test(MA_CMP, PR_KN, PR_T0, SZ_N, FR_BELOW_LEN);
      7'd6:  return imm(PR_T0, SZ_N, IM_LIMIT, CD_PARTIAL);
      7'd7:  return test(MA_CMP, PR_KN, PR_T0, SZ_N, FR_ABOVE_LEN, CD_PARTIAL);
      7'd8:  return blank_step(SK_CHECK);
      7'd9:  return test(MA_CMP, PR_M, PR_KN, SZ_N, FR_RANGE_IN);
      7'd10: return blank_step(SK_CHECK);
      7'd11: return test(MA_ZERO, PR_KDP, PR_KDP, SZ_P, FR_EXPONENT);
      7'd12: return test(MA_ZERO, PR_KDQ, PR_KDQ, SZ_P, FR_EXPONENT);
      7'd13: return test(MA_ZERO, PR_KE, PR_KE, SZ_FOUR, FR_EXPONENT);
      7'd14: return blank_step(SK_CHECK);

      // R^2 mod N, with the load of N and both blindings beside it
      7'd15: return alu(MA_LOAD_MOD, PR_KN, PR_KN, PR_KN, SZ_N);
      7'd16: return posted(load(PR_KN, SZ_N, MD_N));
      7'd17: return posted(blind(PR_KDP, PR_KP, PR_RAND0, PR_DPB, SZ_P));
      7'd18: return imm(PR_R2N, SZ_N, IM_TOP);
      7'd19:
      return alu(MA_ADD, PR_R2N, PR_R2N, PR_R2N, SZ_N, FR_NONE, IM_ZERO, CD_ALWAYS, RP_DOUBLE);
      7'd20: return posted(blind(PR_KDQ, PR_KQ, PR_RAND1, PR_DQB, SZ_P));
      7'd21: return mul(PR_R2N, PR_R2N, PR_SIG, SZ_N, MD_N, RP_SQUARE);

      // y = R_p^4 mod N into the result region, which is free until Garner.
      // y is R^2 mod N itself when 2 sp = sn. The scratch registers lie
      // above the blinded exponents.
      7'd22: return imm(PR_SIG, SZ_N_PAD, IM_ZERO);
      7'd23: return imm(PR_T2, SZ_N, IM_SEED, CD_SPLIT);
      7'd24: return when(CD_SPLIT, mul(PR_T2, PR_R2N, PR_T3, SZ_N, MD_N));
      7'd25: return when(CD_SPLIT, mul(PR_T3, PR_R2N, PR_SIG, SZ_N, MD_N));
      7'd26: return alu(MA_COPY, PR_R2N, PR_R2N, PR_SIG, SZ_N, FR_NONE, IM_ZERO, CD_EVEN);
      7'd27: return alu(MA_COPY, PR_YHI, PR_YHI, PR_YH, SZ_P);
      7'd28: return alu(MA_COPY, PR_MHI, PR_MHI, PR_MH, SZ_P);
      7'd29: return imm(PR_ONEP, SZ_P, IM_ONE);

      // p: R_p^2 = y_hi R_p^-1 + y_lo R_p^-2, m R_p = (m_hi R_p + m_lo) R_p
      // and R_p, the ladder's first registers, and q the same. Side by side,
      // each p product is posted and its q product on context 1 runs beside
      // it, so both primes enter in the time of one.
      7'd30: return alu(MA_LOAD_MOD, PR_KP, PR_KP, PR_KP, SZ_P);
      7'd31: return on_q(alu(MA_LOAD_MOD, PR_KQ, PR_KQ, PR_KQ, SZ_P));
      7'd32: return when(CD_DUAL, posted(load(PR_KP, SZ_P, MD_P)));
      7'd33: return when(CD_DUAL, load(PR_KQ, SZ_P, MD_Q));
      7'd34: return when(CD_DUAL, posted(pair(PR_ONEP, PR_YH, PR_SIG, PR_LP2, PR_LP3, SZ_P, MD_P)));
      7'd35: return when(CD_DUAL, pair(PR_ONEP, PR_YH, PR_SIG, PR_LQ2, PR_LQ3, SZ_P, MD_Q));
      7'd36: return when(CD_DUAL, posted(mul(PR_LP3, PR_ONEP, PR_LP0, SZ_P, MD_P)));
      7'd37: return when(CD_DUAL, mul(PR_LQ3, PR_ONEP, PR_LQ0, SZ_P, MD_Q));
      7'd38: return alu(MA_ADD, PR_LP2, PR_LP0, PR_R2P, SZ_P, FR_NONE, IM_ZERO, CD_DUAL);
      7'd39: return on_q(alu(MA_ADD, PR_LQ2, PR_LQ0, PR_R2Q, SZ_P, FR_NONE, IM_ZERO, CD_DUAL));
      7'd40: return when(CD_DUAL, posted(pair(PR_R2P, PR_MH, PR_M, PR_LP2, PR_LP3, SZ_P, MD_P)));
      7'd41: return when(CD_DUAL, pair(PR_R2Q, PR_MH, PR_M, PR_LQ2, PR_LQ3, SZ_P, MD_Q));
      7'd42:
      return when(CD_DUAL, posted(pair(PR_R2P, PR_LP2, PR_ONEP, PR_LP1, PR_LP0, SZ_P, MD_P)));
      7'd43: return when(CD_DUAL, pair(PR_R2Q, PR_LQ2, PR_ONEP, PR_LQ1, PR_LQ0, SZ_P, MD_Q));
      7'd44: return alu(MA_ADD, PR_LP1, PR_LP3, PR_LP1, SZ_P, FR_NONE, IM_ZERO, CD_DUAL);
      7'd45: return on_q(alu(MA_ADD, PR_LQ1, PR_LQ3, PR_LQ1, SZ_P, FR_NONE, IM_ZERO, CD_DUAL));

      // One after the other, p and then q on context 0
      7'd46: return when(CD_SINGLE, load(PR_KP, SZ_P, MD_P));
      7'd47: return when(CD_SINGLE, pair(PR_ONEP, PR_YH, PR_SIG, PR_LP2, PR_LP3, SZ_P, MD_P));
      7'd48: return when(CD_SINGLE, mul(PR_LP3, PR_ONEP, PR_LP0, SZ_P, MD_P));
      7'd49: return alu(MA_ADD, PR_LP2, PR_LP0, PR_R2P, SZ_P, FR_NONE, IM_ZERO, CD_SINGLE);
      7'd50: return when(CD_SINGLE, pair(PR_R2P, PR_MH, PR_M, PR_LP2, PR_LP3, SZ_P, MD_P));
      7'd51: return when(CD_SINGLE, pair(PR_R2P, PR_LP2, PR_ONEP, PR_LP1, PR_LP0, SZ_P, MD_P));
      7'd52: return alu(MA_ADD, PR_LP1, PR_LP3, PR_LP1, SZ_P, FR_NONE, IM_ZERO, CD_SINGLE);
      7'd53: return when(CD_SINGLE, load(PR_KQ, SZ_P, MD_Q));
      7'd54: return when(CD_SINGLE, pair(PR_ONEP, PR_YH, PR_SIG, PR_LQ2, PR_LQ3, SZ_P, MD_Q));
      7'd55: return when(CD_SINGLE, mul(PR_LQ3, PR_ONEP, PR_LQ0, SZ_P, MD_Q));
      7'd56: return on_q(alu(MA_ADD, PR_LQ2, PR_LQ0, PR_R2Q, SZ_P, FR_NONE, IM_ZERO, CD_SINGLE));
      7'd57: return when(CD_SINGLE, pair(PR_R2Q, PR_MH, PR_M, PR_LQ2, PR_LQ3, SZ_P, MD_Q));
      7'd58: return when(CD_SINGLE, pair(PR_R2Q, PR_LQ2, PR_ONEP, PR_LQ1, PR_LQ0, SZ_P, MD_Q));
      7'd59: return on_q(alu(MA_ADD, PR_LQ1, PR_LQ3, PR_LQ1, SZ_P, FR_NONE, IM_ZERO, CD_SINGLE));

      // Ladders, once the blinded exponents are written
      7'd60: return blank_step(SK_SYNC);
      7'd61: return when(CD_SINGLE, load(PR_KP, SZ_P, MD_P));
      7'd62: return ladder(LD_BOTH, CD_DUAL);
      7'd63: return ladder(LD_FIRST, CD_SINGLE);
      7'd64: return when(CD_SINGLE, load(PR_KQ, SZ_P, MD_Q));
      7'd65: return ladder(LD_SECOND, CD_SINGLE);

      // Garner: s_q, h = qinv (s_p - s_q) mod p, s = s_q + h q mod N. Each
      // prime is still loaded from its ladder, except p when they ran one
      // after the other. The ALU still holds p in its first context.
      7'd66: return imm(PR_T0, SZ_N_PAD, IM_ZERO);
      7'd67: return imm(PR_T1, SZ_N_PAD, IM_ZERO);
      7'd68: return imm(PR_T2, SZ_N_PAD, IM_ZERO);
      7'd69: return mul(PR_LQ2, PR_ONEP, PR_T0, SZ_P, MD_Q);
      7'd70: return when(CD_SINGLE, load(PR_KP, SZ_P, MD_P));
      7'd71: return mul(PR_T0, PR_R2P, PR_LP3, SZ_P, MD_P);
      7'd72: return alu(MA_SUB, PR_LP2, PR_LP3, PR_LQ3, SZ_P);
      7'd73: return mul(PR_LQ3, PR_KQINV, PR_T1, SZ_P, MD_P);
      7'd74: return posted(load(PR_KN, SZ_N, MD_N));
      7'd75: return alu(MA_COPY, PR_KQ, PR_KQ, PR_T2, SZ_P);
      7'd76: return alu(MA_LOAD_MOD, PR_KN, PR_KN, PR_KN, SZ_N);
      7'd77: return mul(PR_T1, PR_T2, PR_T3, SZ_N, MD_N);
      7'd78: return mul(PR_T3, PR_R2N, PR_T1, SZ_N, MD_N);
      7'd79: return alu(MA_ADD, PR_T1, PR_T0, PR_SIG, SZ_N);

      // Verify-after-sign: R mod N and s R, 64 ladder steps over e, exit
      // and compare with m, then the range of s. Every operand of the checks
      // comes from operand memory.
      7'd80:   return imm(PR_T5, SZ_N, IM_ONE);
      7'd81:   return pair(PR_R2N, PR_T5, PR_SIG, PR_T0, PR_T1, SZ_N, MD_N);
      7'd82:   return ladder(LD_VERIFY, CD_ALWAYS);
      7'd83:   return mul(PR_T0, PR_T5, PR_T4, SZ_N, MD_N);
      7'd84:   return test(MA_CMP, PR_T4, PR_M, SZ_N, FR_EQUAL);
      7'd85:   return test(MA_CMP, PR_SIG, PR_KN, SZ_N, FR_RANGE_OUT);
      default: return blank_step(SK_END);
    endcase
  endfunction

  // ===========================================================================
  // DH
  // ===========================================================================

  // Names: PR_KP p, PR_KDP x, PR_R2N R^2 mod p, PR_ONEP one, PR_T0 g R,
  // PR_T1 scratch, PR_SIG result, PR_LP0..3 ladder, PR_DPB x'.
  function automatic prog_step_t dh_step(logic [ProgCounterW-1:0] pc);
    unique case (pc)
      7'd0:  return test(MA_ZERO, PR_KP, PR_KP, SZ_N, FR_MODULUS);
      7'd1:  return blank_step(SK_CHECK);
      7'd2:  return imm(PR_T1, SZ_N, IM_TOP);
      7'd3:  return test(MA_CMP, PR_KP, PR_T1, SZ_N, FR_BELOW_LEN);
      7'd4:  return imm(PR_T1, SZ_N, IM_LIMIT, CD_PARTIAL);
      7'd5:  return test(MA_CMP, PR_KP, PR_T1, SZ_N, FR_ABOVE_LEN, CD_PARTIAL);
      7'd6:  return blank_step(SK_CHECK);
      7'd7:  return test(MA_CMP, PR_M, PR_KP, SZ_N, FR_RANGE_IN);
      7'd8:  return blank_step(SK_CHECK);
      7'd9:  return test(MA_ZERO, PR_KDP, PR_KDP, SZ_N, FR_EXPONENT);
      7'd10: return blank_step(SK_CHECK);

      7'd11: return blind(PR_KDP, PR_KP, PR_RAND0, PR_DPB, SZ_N);
      7'd12: return alu(MA_LOAD_MOD, PR_KP, PR_KP, PR_KP, SZ_N);
      7'd13: return load(PR_KP, SZ_N, MD_P);
      7'd14: return imm(PR_R2N, SZ_N, IM_TOP);
      7'd15:
      return alu(MA_ADD, PR_R2N, PR_R2N, PR_R2N, SZ_N, FR_NONE, IM_ZERO, CD_ALWAYS, RP_DOUBLE);
      7'd16: return mul(PR_R2N, PR_R2N, PR_T1, SZ_N, MD_P, RP_SQUARE);
      7'd17: return imm(PR_ONEP, SZ_N, IM_ONE);
      7'd18: return mul(PR_R2N, PR_ONEP, PR_LP0, SZ_N, MD_P);
      7'd19: return mul(PR_M, PR_R2N, PR_T0, SZ_N, MD_P);
      7'd20: return alu(MA_COPY, PR_T0, PR_T0, PR_LP1, SZ_N);
      7'd21: return ladder(LD_FIRST, CD_ALWAYS);

      // R1 = g R0, then the result and its range
      7'd22:   return mul(PR_T0, PR_LP2, PR_T1, SZ_N, MD_P);
      7'd23:   return test(MA_CMP, PR_T1, PR_LP3, SZ_N, FR_EQUAL);
      7'd24:   return mul(PR_LP2, PR_ONEP, PR_SIG, SZ_N, MD_P);
      7'd25:   return test(MA_CMP, PR_SIG, PR_KP, SZ_N, FR_RANGE_OUT);
      default: return blank_step(SK_END);
    endcase
  endfunction

endpackage
