// =============================================================================
// pri_ecc_issue.sv : operand addresses and command registers
// =============================================================================

module pri_ecc_issue
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  logic              clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              halt_i,
    input  logic              running_i,
    input  owner_e      [3:0] owner_map_i,
    input  uinstr_t           instr_i,
    input  ecc_reg_t          dest_i,
    input  ecc_reg_t          src_a_i,
    input  ecc_reg_t          src_b_i,
    input  ecc_reg_t          src_c_i,
    input  word_count_t       words_i,
    input  logic              window_i,
    input  opmem_addr_t       entry_i,
    input  bit_index_t        counter_i,
    input  word_t             read_word_i,
    input  logic              ladder_bit_i,
    input  logic              less_i,
    input  logic              issue_mont_i,
    input  logic        [1:0] issue_slot_i,
    input  logic              issue_alu_i,
    input  logic              issue_svc_i,
    input  logic              chained_a_i,
    input  logic              chained_b_i,
    input  chain_tag_t        tag_a_i,
    input  chain_tag_t        tag_b_i,
    input  chain_seq_t        seq_i,
    output blind_req_t        scalar_req_o,
    output verify_cmd_t       verify_cmd_o,
    output logic              mont_valid_o,
    output logic              mont_valid_d_o,
    output logic              malu_valid_o,
    output logic              malu_valid_d_o,
    output logic              svc_valid_o,
    output logic              svc_valid_d_o,
    output logic              mont_cmd_valid_o,
    input  logic              mont_cmd_ready_i,
    output mont_cmd_t         mont_cmd_o,
    output logic              malu_cmd_valid_o,
    input  logic              malu_cmd_ready_i,
    output malu_cmd_t         malu_cmd_o,
    output logic              svc_valid_req_o,
    input  logic              svc_ready_i,
    output svc_req_t          svc_req_o
);

  `include "pri_assert.svh"

  logic mont_valid_q;
  logic mont_valid_d;
  logic malu_valid_q;
  logic malu_valid_d;
  logic svc_valid_q;
  logic svc_valid_d;

  // ===========================================================================
  // Operand addresses
  // ===========================================================================

  // Register k at k pad4(s), random word i at window word 992 + i. A curve
  // has at most 12 words, so k pad4(s) is the sum of k shifted by two and
  // by three, each taken by one bit of pad4(s) / 4, which keeps a multiplier
  // off the path into the command registers.
  function automatic logic [WindowAddrW-1:0] scaled(logic [WindowAddrW-1:0] index,
                                                    word_count_t words);
    logic [1:0] rows;
    rows = 2'(pad4(words) >> 2);
    return ((index << 2) & {WindowAddrW{rows[0]}}) + ((index << 3) & {WindowAddrW{rows[1]}});
  endfunction

  function automatic opmem_addr_t operand_addr(logic window, ecc_reg_t index, word_count_t words);
    logic [WindowAddrW-1:0] offset;
    if (index == RegScalarHigh) begin
      offset = scaled(WindowAddrW'(RegScalar), words) + WindowAddrW'(words);
    end else if (index >= RegRandomHigh) begin
      offset = WindowAddrW'(RandomOffset) + WindowAddrW'(words) +
          WindowAddrW'(index - RegRandomHigh);
    end else if (index >= RegRandom) begin
      offset = WindowAddrW'(RandomOffset) + WindowAddrW'(index - RegRandom);
    end else begin
      offset = scaled(WindowAddrW'(index), words);
    end
    return {window, offset};
  endfunction


  // Table operands name the entry that pri_ecc_shamir selected
  function automatic opmem_addr_t reg_addr(ecc_reg_t index, opmem_addr_t entry, logic window,
                                           word_count_t words);
    if ((index >= RegTabX) && (index <= RegTabZ)) begin
      return entry + opmem_addr_t'(scaled(WindowAddrW'(index - RegTabX), words));
    end
    return operand_addr(window, index, words);
  endfunction

  always_comb begin
    scalar_req_o = '0;
    scalar_req_o.op = (instr_i.op == UO_BLIND) ? BL_BLIND : BL_READ;
    scalar_req_o.scalar = (instr_i.op == UO_BLIND);
    scalar_req_o.words = words_i;
    scalar_req_o.exponent = reg_addr(src_a_i, entry_i, window_i, words_i) +
        ((instr_i.op == UO_BIT) ? opmem_addr_t'(counter_i[BitIndexW-1:6]) :
         opmem_addr_t'(instr_i.imm_index));
    scalar_req_o.modulus = reg_addr(src_b_i, entry_i, window_i, words_i);
    scalar_req_o.random = reg_addr(src_c_i, entry_i, window_i, words_i);
    scalar_req_o.constant = reg_addr(RegC, entry_i, window_i, words_i);
    scalar_req_o.dest = reg_addr(dest_i, entry_i, window_i, words_i);
  end


  mont_cmd_t mont_cmd_q;
  mont_cmd_t mont_cmd;
  malu_cmd_t malu_cmd_q;
  malu_cmd_t malu_cmd;
  svc_req_t  svc_req_q;
  svc_req_t  svc_req;

  always_comb begin
    mont_cmd             = '0;
    mont_cmd.op          = (instr_i.op == UO_MODL) ? MC_MOD_LOAD : MC_MUL;
    mont_cmd.owner       = OWN_ECC;
    mont_cmd.slot        = issue_slot_i;
    mont_cmd.mod_id      = instr_i.modn ? EccModIdN : EccModIdP;
    mont_cmd.both_halves = 1'b0;
    mont_cmd.words       = words_i;
    mont_cmd.src_a.addr  = reg_addr(src_a_i, entry_i, window_i, words_i);
    mont_cmd.src_b.addr  = reg_addr(src_b_i, entry_i, window_i, words_i);
    mont_cmd.dest_a      = reg_addr(dest_i, entry_i, window_i, words_i);
    if (instr_i.op == UO_MUL) begin
      mont_cmd.seq = seq_i;
    end
    if (chained_a_i) begin
      mont_cmd.src_a.chain     = 1'b1;
      mont_cmd.src_a.candidate = {tag_a_i, tag_a_i};
    end
    if (chained_b_i) begin
      mont_cmd.src_b.chain     = 1'b1;
      mont_cmd.src_b.candidate = {tag_b_i, tag_b_i};
    end
  end

  always_comb begin
    malu_cmd             = '0;
    malu_cmd.op          = instr_i.alu_op;
    malu_cmd.mod_context = EccAluContext;
    malu_cmd.words       = words_i;
    malu_cmd.src_a.addr  = reg_addr(src_a_i, entry_i, window_i, words_i);
    malu_cmd.src_b.addr  = reg_addr(src_b_i, entry_i, window_i, words_i);
    malu_cmd.src_c.addr  = reg_addr(src_c_i, entry_i, window_i, words_i);
    malu_cmd.dest        = reg_addr(dest_i, entry_i, window_i, words_i);
    malu_cmd.imm_index   = 6'(instr_i.imm_index);
    unique case (instr_i.imm)
      IM_ONE:  malu_cmd.imm_value = word_t'(1);
      IM_TOP:  malu_cmd.imm_value = {1'b1, {(WordW - 1) {1'b0}}};
      IM_READ: begin
        malu_cmd.imm_value = read_word_i;
        if (instr_i.imm_set_low) begin
          malu_cmd.imm_value[0] = 1'b1;
        end
        if (instr_i.imm_clear_top) begin
          malu_cmd.imm_value[WordW-1-:2] = 2'b00;
        end
      end
      default: malu_cmd.imm_value = '0;
    endcase
    unique case (instr_i.select)
      SL_ONE:  malu_cmd.select = 1'b1;
      SL_BIT:  malu_cmd.select = ladder_bit_i;
      SL_READ: malu_cmd.select = read_word_i[WordW-1];
      SL_LESS: malu_cmd.select = less_i;
      default: malu_cmd.select = 1'b0;
    endcase
  end

  always_comb begin
    svc_req          = '0;
    svc_req.op       = SV_INV;
    svc_req.mod_id   = instr_i.modn ? EccModIdN : EccModIdP;
    svc_req.words    = words_i;
    svc_req.src      = reg_addr(src_a_i, entry_i, window_i, words_i);
    svc_req.dest     = reg_addr(dest_i, entry_i, window_i, words_i);
    svc_req.modulus  = reg_addr(instr_i.modn ? RegN : RegP, entry_i, window_i, words_i);
    svc_req.one      = reg_addr(instr_i.modn ? RegOneN : RegOne, entry_i, window_i, words_i);
    svc_req.exponent = reg_addr(instr_i.modn ? RegNm2 : RegPm2, entry_i, window_i, words_i);
    svc_req.scratch  = reg_addr(src_b_i, entry_i, window_i, words_i);
  end

  always_comb begin
    mont_valid_d = (mont_valid_q && !mont_cmd_ready_i) || issue_mont_i;
    malu_valid_d = (malu_valid_q && !malu_cmd_ready_i) || issue_alu_i;
    svc_valid_d  = (svc_valid_q && !svc_ready_i) || issue_svc_i;
    if (halt_i) begin
      mont_valid_d = 1'b0;
      malu_valid_d = 1'b0;
      svc_valid_d  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mont_valid_q <= 1'b0;
      malu_valid_q <= 1'b0;
      svc_valid_q  <= 1'b0;
    end else begin
      mont_valid_q <= mont_valid_d;
      malu_valid_q <= malu_valid_d;
      svc_valid_q  <= svc_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_mont_i) begin
      mont_cmd_q <= mont_cmd;
    end
    if (issue_alu_i) begin
      malu_cmd_q <= malu_cmd;
    end
    if (issue_svc_i) begin
      svc_req_q <= svc_req;
    end
  end

  assign mont_cmd_valid_o  = mont_valid_q && !halt_i;
  assign mont_cmd_o        = mont_cmd_q;
  assign malu_cmd_valid_o  = malu_valid_q && !halt_i;
  assign malu_cmd_o        = malu_cmd_q;
  assign svc_valid_req_o   = svc_valid_q && !halt_i;
  assign svc_req_o         = svc_req_q;

  assign mont_valid_o      = mont_valid_q;
  assign mont_valid_d_o    = mont_valid_d;
  assign malu_valid_o      = malu_valid_q;
  assign malu_valid_d_o    = malu_valid_d;
  assign svc_valid_o       = svc_valid_q;
  assign svc_valid_d_o     = svc_valid_d;

  // ===========================================================================
  // Double-scalar command
  // ===========================================================================

  assign verify_cmd_o.func = verify_func_e'(instr_i.imm_index[2:0]);
  assign verify_cmd_o.u1   = reg_addr(src_a_i, entry_i, window_i, words_i);
  assign verify_cmd_o.u2   = reg_addr(src_b_i, entry_i, window_i, words_i);

  logic unused_inputs;
  assign unused_inputs = ^{instr_i, counter_i[5:0], running_i, owner_map_i};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(mont_handshake, mont_cmd_valid_o, mont_cmd_ready_i, mont_cmd_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT_HANDSHAKE(malu_handshake, malu_cmd_valid_o, malu_cmd_ready_i, malu_cmd_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT_HANDSHAKE(svc_handshake, svc_valid_req_o, svc_ready_i, svc_req_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT(issue_to_owned_slot, mont_cmd_valid_o |-> owner_map_i[mont_cmd_o.slot] == OWN_ECC)
  `PRI_ASSERT(
      no_product_in_place,
      mont_cmd_valid_o && (mont_cmd_o.op == MC_MUL) |-> (mont_cmd_o.dest_a != mont_cmd_o.src_a.addr) && (mont_cmd_o.dest_a != mont_cmd_o.src_b.addr))
  `PRI_ASSERT(no_forwarding,
              mont_cmd_valid_o |-> !mont_cmd_o.src_a.forward && !mont_cmd_o.src_b.forward)
  `PRI_ASSERT(curve_words, running_i |-> words_i <= word_count_t'(12))
  `PRI_ASSERT(registers_below_random, running_i |-> reg_addr(RegLast, entry_i, window_i, words_i
                                      ) < {window_i, WindowAddrW'(RandomOffset)})

endmodule
