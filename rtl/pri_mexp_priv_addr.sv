// =============================================================================
// pri_mexp_priv_addr.sv : region addresses and step commands of the programs
// =============================================================================

module pri_mexp_priv_addr
  import pri_pkg::*;
  import pri_mexp_pkg::*;
(
    input  logic                             clk_i,
    // Read only by the assertions' disable condition
    input  logic                             rst_ni,
    input  logic                             load_i,
    input  logic                             window_i,
    input  logic                             is_dh_i,
    input  logic        [   WindowAddrW-1:0] pad_n_i,
    input  logic        [   WindowAddrW-1:0] pad_p_i,
    input  logic        [   WindowAddrW-1:0] pad_e_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The sequencer reads the rule, repeat and ladder fields
    input  prog_step_t                       step_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             alternate_i,
    input  size_bits_t                       size_bits_i,
    input  word_count_t                      words_n_i,
    input  word_count_t                      words_p_i,
    input  logic                             dual_i,
    input  logic                             delta_i,
    output opmem_addr_t [NumProgRegions-1:0] region_o,
    output logic                             cond_true_o,
    output malu_cmd_t                        alu_cmd_o,
    output mont_cmd_t                        mul_cmd_o,
    output logic        [               3:0] mul_targets_o,
    output blind_req_t                       blind_req_o
);

  `include "pri_assert.svh"

  typedef logic [WindowAddrW-1:0] offset_t;

  // ===========================================================================
  // Region table
  // ===========================================================================

  // RSA_CRT: m, key from S, R^2 mod N, s, then fifteen prime registers of E
  // words from PA, with scratch registers of S words over the first ones.
  // DH: g, p, x, R^2, one, g R, scratch, result, ladder, x'.
  function automatic offset_t [NumProgRegions-1:0] layout(logic is_dh, offset_t s, offset_t p,
                                                          offset_t e, word_count_t prime_words);
    offset_t [NumProgRegions-1:0] offset;
    offset_t                      key;
    offset_t                      area;
    offset           = '0;
    offset[PR_RAND0] = offset_t'(RandomOffset);
    offset[PR_RAND1] = offset_t'(RandomOffset + 1);
    if (is_dh) begin
      offset[PR_KP]   = s;
      offset[PR_KDP]  = 2 * s;
      offset[PR_R2N]  = 3 * s;
      offset[PR_ONEP] = 4 * s;
      offset[PR_T0]   = 5 * s;
      offset[PR_T1]   = 6 * s;
      offset[PR_SIG]  = 7 * s;
      offset[PR_LP0]  = 8 * s;
      offset[PR_LP1]  = 9 * s;
      offset[PR_LP2]  = 10 * s;
      offset[PR_LP3]  = 11 * s;
      offset[PR_DPB]  = 12 * s;
    end else begin
      key              = s;
      area             = 4 * s + 5 * p + offset_t'(4);
      offset[PR_KP]    = key;
      offset[PR_KQ]    = key + p;
      offset[PR_KDP]   = key + 2 * p;
      offset[PR_KDQ]   = key + 3 * p;
      offset[PR_KQINV] = key + 4 * p;
      offset[PR_KN]    = key + 5 * p;
      offset[PR_KE]    = 2 * s + 5 * p;
      offset[PR_R2N]   = 2 * s + 5 * p + offset_t'(4);
      offset[PR_SIG]   = 3 * s + 5 * p + offset_t'(4);
      offset[PR_DPB]   = area;
      offset[PR_DQB]   = area + e;
      offset[PR_YH]    = area + 2 * e;
      offset[PR_MH]    = area + 3 * e;
      offset[PR_LP0]   = area + 4 * e;
      offset[PR_LP1]   = area + 5 * e;
      offset[PR_LQ0]   = area + 6 * e;
      offset[PR_LQ1]   = area + 7 * e;
      offset[PR_R2P]   = area + 8 * e;
      offset[PR_ONEP]  = area + 9 * e;
      offset[PR_R2Q]   = area + 10 * e;
      offset[PR_LP2]   = area + 11 * e;
      offset[PR_LP3]   = area + 12 * e;
      offset[PR_LQ2]   = area + 13 * e;
      offset[PR_LQ3]   = area + 14 * e;
      for (int unsigned k = 0; k < 7; k++) begin
        offset[int'(PR_T0)+k] = area + offset_t'(k) * s;
      end
      // High halves of y and m, read by the ALU from any word
      offset[PR_YHI] = offset[PR_SIG] + offset_t'(prime_words);
      offset[PR_MHI] = offset_t'(prime_words);
    end
    return offset;
  endfunction

  opmem_addr_t [NumProgRegions-1:0] region_q;
  offset_t     [NumProgRegions-1:0] offsets;

  assign offsets = layout(is_dh_i, pad_n_i, pad_p_i, pad_e_i, words_p_i);

  // Loaded once per job, before the first step
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int unsigned k = 0; k < NumProgRegions; k++) begin
        region_q[k] <= {window_i, offsets[k]};
      end
    end
  end

  assign region_o = region_q;

  // ===========================================================================
  // Step command
  // ===========================================================================

  word_count_t       step_words;
  opmem_addr_t       addr_a;
  opmem_addr_t       addr_b;
  opmem_addr_t       addr_c;
  opmem_addr_t       addr_dest;
  size_bits_t        top_bit;
  logic        [1:0] mod_id;

  assign top_bit = size_bits_i - size_bits_t'(1);

  always_comb begin
    unique case (step_i.cond)
      CD_PARTIAL: cond_true_o = (size_bits_i[5:0] != '0);
      CD_DUAL:    cond_true_o = dual_i;
      CD_SINGLE:  cond_true_o = !dual_i;
      CD_SPLIT:   cond_true_o = delta_i;
      CD_EVEN:    cond_true_o = !delta_i;
      default:    cond_true_o = 1'b1;
    endcase

    unique case (step_i.size)
      SZ_P:     step_words = words_p_i;
      SZ_N_PAD: step_words = word_count_t'(pad_n_i);
      SZ_FOUR:  step_words = word_count_t'(4);
      default:  step_words = words_n_i;
    endcase

    unique case (step_i.modulus)
      MD_P:    mod_id = ModIdP;
      MD_Q:    mod_id = ModIdQ;
      default: mod_id = ModIdN;
    endcase

    // Squarings alternate between the a and dest regions. The command is
    // registered as it issues, so it follows the next value.
    addr_a    = region_q[step_i.a];
    addr_b    = region_q[step_i.b];
    addr_c    = region_q[step_i.c];
    addr_dest = region_q[step_i.dest];
    if (alternate_i) begin
      addr_a    = region_q[step_i.dest];
      addr_b    = region_q[step_i.dest];
      addr_dest = region_q[step_i.a];
    end
  end

  always_comb begin
    alu_cmd_o             = '0;
    alu_cmd_o.op          = step_i.alu_op;
    alu_cmd_o.mod_context = (step_i.modulus == MD_Q) ? !ModContext : ModContext;
    alu_cmd_o.words       = step_words;
    alu_cmd_o.src_a.addr  = addr_a;
    alu_cmd_o.src_b.addr  = addr_b;
    alu_cmd_o.src_c.addr  = addr_c;
    alu_cmd_o.dest        = addr_dest;
    unique case (step_i.imm)
      IM_ONE:  alu_cmd_o.imm_value = word_t'(1);
      IM_TOP: begin
        alu_cmd_o.imm_index = 6'(top_bit >> 6);
        alu_cmd_o.imm_value = word_t'(1) << top_bit[5:0];
      end
      IM_LIMIT: begin
        alu_cmd_o.imm_index = 6'(size_bits_i >> 6);
        alu_cmd_o.imm_value = word_t'(1) << size_bits_i[5:0];
      end
      IM_SEED: begin
        alu_cmd_o.imm_index = {4'd0, delta_i, 1'b0};
        alu_cmd_o.imm_value = word_t'(1);
      end
      default: alu_cmd_o.imm_value = '0;
    endcase
  end

  // With the ladders side by side, q lives on context 1 from its entry to
  // Garner, so every q step goes there
  logic q_context;

  assign q_context = (step_i.modulus == MD_Q) && dual_i;

  always_comb begin
    mul_cmd_o            = '0;
    mul_cmd_o.owner      = OWN_MEXP;
    mul_cmd_o.mod_id     = mod_id;
    mul_cmd_o.words      = step_words;
    mul_cmd_o.src_a.addr = addr_a;
    mul_cmd_o.src_b.addr = addr_b;
    mul_cmd_o.dest_a     = addr_dest;
    mul_targets_o        = 4'b0001;
    if (step_i.kind == SK_LOAD) begin
      mul_cmd_o.op          = MC_MOD_LOAD;
      mul_cmd_o.slot        = {1'b0, q_context};
      mul_cmd_o.both_halves = 1'b1;
      mul_targets_o         = 4'b0101 << q_context;
    end else if (step_i.kind == SK_PAIR) begin
      mul_cmd_o.op         = MC_PAIR;
      mul_cmd_o.slot       = {1'b0, q_context};
      mul_cmd_o.src_c.addr = addr_c;
      mul_cmd_o.dest_b     = region_q[step_i.dest_b];
      mul_targets_o        = 4'b0101 << q_context;
    end else begin
      mul_cmd_o.op   = MC_MUL;
      mul_cmd_o.slot = {1'b0, q_context};
      mul_targets_o  = 4'b0001 << q_context;
    end
  end

  always_comb begin
    blind_req_o          = '0;
    blind_req_o.op       = BL_BLIND;
    blind_req_o.words    = step_words;
    blind_req_o.exponent = addr_a;
    blind_req_o.modulus  = addr_b;
    blind_req_o.random   = addr_c;
    blind_req_o.dest     = addr_dest;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The array reads whole rows, so every region starts on a row
  `PRI_ASSERT(pads_aligned,
              load_i |-> (pad_n_i[1:0] == '0) && (pad_p_i[1:0] == '0) && (pad_e_i[1:0] == '0))

endmodule
