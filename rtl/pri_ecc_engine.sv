// =============================================================================
// pri_ecc_engine.sv : micro-engine, scoreboard and command issue
// =============================================================================

module pri_ecc_engine
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  logic                clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                start_i,
    input  job_t                job_i,
    input  ecc_entry_e          entry_i,
    output compute_done_t       done_o,
    input  logic                halt_i,
    output logic                idle_o,
    input  owner_e        [3:0] owner_map_i,
    output logic                mont_cmd_valid_o,
    input  logic                mont_cmd_ready_i,
    output mont_cmd_t           mont_cmd_o,
    input  logic          [3:0] mont_done_i,
    output logic                malu_cmd_valid_o,
    input  logic                malu_cmd_ready_i,
    output malu_cmd_t           malu_cmd_o,
    input  malu_done_t          malu_done_i,
    output logic                scan_valid_o,
    input  logic                scan_ready_i,
    output scan_req_t           scan_req_o,
    input  logic                token_valid_i,
    output logic                token_ready_o,
    input  scan_token_t         token_i,
    output logic                blind_valid_o,
    input  logic                blind_ready_i,
    output blind_req_t          blind_req_o,
    input  blind_done_t         blind_done_i,
    output logic                svc_valid_o,
    input  logic                svc_ready_i,
    output svc_req_t            svc_req_o,
    input  svc_done_t           svc_done_i,
    output curve_e              curve_o,
    input  curve_info_t         curve_info_i,
    output state_chk_t          state_chk_o
);

  `include "pri_assert.svh"

  // ===========================================================================
  // Local types
  // ===========================================================================

  localparam int unsigned StateBits = 103 + ShamirStateW;
  localparam int unsigned NumMontSlots = 4;

  typedef enum logic [1:0] {
    ES_IDLE = 2'd0,
    ES_RUN  = 2'd1,
    ES_DONE = 2'd2
  } engine_state_e;


  // ===========================================================================
  // Job registers
  // ===========================================================================

  engine_state_e       state_q;
  engine_state_e       state_d;
  logic                scalar_issued_q;
  logic                scalar_issued_d;
  logic                scalar_busy;
  logic                scalar_bit;
  logic                scalar_clear;
  word_t               read_word;
  blind_req_t          scalar_req;
  logic          [1:0] scalar_state;
  logic          [1:0] scalar_state_d;
  word_t               scalar_word;
  word_t               scalar_word_d;
  logic                word_needed;
  curve_e              curve_q;
  word_count_t         words_q;
  logic                window_q;
  curve_info_t         info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      curve_q  <= CURVE_P256;
      words_q  <= word_count_t'(MinWords);
      window_q <= 1'b0;
      info_q   <= '0;
    end else if (start_i && (state_q == ES_IDLE)) begin
      curve_q  <= job_i.curve;
      words_q  <= job_i.words;
      window_q <= job_i.window;
      info_q   <= curve_info_i;
    end
  end

  // The table is read with the job's curve in the start cycle
  assign curve_o = (state_q == ES_IDLE) ? job_i.curve : curve_q;

  // Register k at k pad4(s), random word i at window word 992 + i
  function automatic opmem_addr_t operand_addr(logic window, ecc_reg_t index, word_count_t words);
    logic [WindowAddrW-1:0] offset;
    if (index == RegScalarHigh) begin
      offset = WindowAddrW'(RegScalar) * WindowAddrW'(pad4(words)) + WindowAddrW'(words);
    end else if (index >= RegRandomHigh) begin
      offset = WindowAddrW'(RandomOffset) + WindowAddrW'(words) +
          WindowAddrW'(index - RegRandomHigh);
    end else if (index >= RegRandom) begin
      offset = WindowAddrW'(RandomOffset) + WindowAddrW'(index - RegRandom);
    end else begin
      offset = WindowAddrW'(index) * WindowAddrW'(pad4(words));
    end
    return {window, offset};
  endfunction

  opmem_addr_t   verify_entry;
  logic          verify_ready;
  verify_flags_t verify_flags;
  logic          verify_idle;

  // Table operands name the entry that pri_ecc_shamir selected
  function automatic opmem_addr_t reg_addr(ecc_reg_t index, opmem_addr_t entry, logic window,
                                           word_count_t words);
    if ((index >= RegTabX) && (index <= RegTabZ)) begin
      return entry + (opmem_addr_t'(index) - opmem_addr_t'(RegTabX)) * opmem_addr_t'(pad4(words));
    end
    return operand_addr(window, index, words);
  endfunction

  // ===========================================================================
  // Instruction fetch
  // ===========================================================================

  uinstr_t   ir_q;
  rom_addr_t ir_addr_q;
  rom_addr_t fetch_addr;
  uinstr_t   rom_instr;
  rom_addr_t entry_addr;
  logic      advance;
  rom_addr_t next_addr;

  pri_ecc_rom u_rom (
      .addr_i      (fetch_addr),
      .instr_o     (rom_instr),
      .entry_i     (entry_i),
      .entry_addr_o(entry_addr)
  );

  assign fetch_addr = (state_q == ES_IDLE) ? entry_addr : next_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ir_q      <= u_nop();
      ir_addr_q <= '0;
    end else if ((state_q == ES_IDLE) || advance) begin
      ir_q      <= rom_instr;
      ir_addr_q <= fetch_addr;
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================

  logic     ladder_bit_q;
  logic     ladder_bit_d;
  logic     prev_bit_q;
  logic     prev_bit_d;
  logic     step_tag_q;
  logic     step_tag_d;
  logic     renamed;
  logic     rename_bit;
  logic     instr_tag;
  ecc_reg_t dest;
  ecc_reg_t src_a;
  ecc_reg_t src_b;
  ecc_reg_t src_c;

  // Only operand addresses depend on the scalar bit
  function automatic ecc_reg_t swapped(ecc_reg_t index, logic swap, logic bit_value);
    if (swap && (index >= RegSwapLow) && (index <= RegSwapHigh)) begin
      return index ^ ecc_reg_t'(bit_value);
    end
    return index;
  endfunction

  // The step tag toggles at every UO_BIT. A tail instruction of the step
  // before carries that step's tag.
  assign renamed    = ir_q.swap || ir_q.swap_prev;
  assign rename_bit = ir_q.swap_prev ? prev_bit_q : ladder_bit_q;
  assign instr_tag  = step_tag_q ^ ir_q.swap_prev;

  assign dest       = swapped(ir_q.dest, renamed, rename_bit);
  assign src_a      = swapped(ir_q.src_a, renamed, rename_bit);
  assign src_b      = swapped(ir_q.src_b, renamed, rename_bit);
  assign src_c      = swapped(ir_q.src_c, renamed, rename_bit);


  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  logic                    hazard;
  logic                    stale_busy;
  logic [NumMontSlots-1:0] slot_owned;
  logic [NumMontSlots-1:0] slot_free;
  logic [             1:0] free_slot;
  logic [NumMontSlots-1:0] slot_busy_q;
  logic [   AluCountW-1:0] alu_count_q;
  logic [   AluCountW-1:0] alu_count_d;
  logic                    svc_busy_q;
  logic                    svc_busy_d;
  logic                    drained;

  logic                    mont_valid_q;
  logic                    mont_valid_d;
  logic                    malu_valid_q;
  logic                    malu_valid_d;
  logic                    mont_room;
  logic                    malu_room;

  assign mont_room = !mont_valid_q || mont_cmd_ready_i;
  assign malu_room = (!malu_valid_q || malu_cmd_ready_i) && (alu_count_q < AluCountW'(AluSlots));
  assign drained = !mont_valid_q && !malu_valid_q && (slot_busy_q == '0) && (alu_count_q == '0) &&
      !scalar_busy;

  // ===========================================================================
  // Control flow
  // ===========================================================================

  logic                       zero_q;
  logic                       less_q;
  logic                       equal_q;
  logic                       range_checked_q;
  logic                       range_ok_q;
  logic                       verify_checked_q;
  logic                       verify_ok;
  status_e                    release_status;
  status_e                    status_q;
  status_e                    status_d;
  status_e                    svc_status_q;
  bit_index_t                 counter_q;
  bit_index_t                 counter_d;
  logic                       counter_nonzero_q;
  rom_addr_t                  stack_q           [StackDepth];
  logic       [StackPtrW-1:0] sp_q;
  logic       [StackPtrW-1:0] sp_d;
  logic                       push;

  logic                       issue_mont;
  logic                       issue_alu;
  logic                       issue_svc;
  logic                       issue_scalar;
  logic                       issue_verify;
  logic                       take_bit;
  logic       [          1:0] issue_slot;
  logic                       condition;
  logic                       svc_valid_q;
  logic                       svc_valid_d;

  always_comb begin
    unique case (ir_q.cond)
      CD_ZERO:        condition = zero_q;
      CD_NONZERO:     condition = !zero_q;
      CD_LESS:        condition = less_q;
      CD_NOT_LESS:    condition = !less_q;
      CD_EQUAL:       condition = equal_q;
      CD_NOT_EQUAL:   condition = !equal_q;
      CD_A_MINUS3:    condition = info_q.a_minus3;
      CD_VERIFY_G:    condition = verify_flags.add_g;
      CD_VERIFY_Q:    condition = verify_flags.add_q;
      CD_VERIFY_NEG:  condition = verify_flags.negative;
      CD_VERIFY_LAST: condition = verify_flags.last;
      CD_VERIFY_FULL: condition = verify_flags.full;
      default:        condition = 1'b0;
    endcase
  end


  always_comb begin
    state_d      = state_q;
    status_d     = status_q;
    counter_d    = counter_q;
    sp_d         = sp_q;
    push         = 1'b0;
    advance      = 1'b0;
    next_addr    = ir_addr_q + rom_addr_t'(1);
    issue_mont   = 1'b0;
    issue_alu    = 1'b0;
    issue_svc    = 1'b0;
    issue_scalar = 1'b0;
    issue_verify = 1'b0;
    take_bit     = 1'b0;
    issue_slot   = free_slot;

    unique case (state_q)
      ES_IDLE: begin
        if (start_i) begin
          status_d  = ST_OK;
          sp_d      = '0;
          counter_d = '0;
          if (curve_info_i.known && (curve_info_i.weierstrass == (entry_i != EP_X25519))) begin
            state_d = ES_RUN;
          end else begin
            status_d = ST_BAD_CURVE;
            state_d  = ES_DONE;
          end
        end
      end

      ES_RUN: begin
        unique case (ir_q.op)
          UO_MUL: begin
            if (!hazard && mont_room && (slot_free != '0)) begin
              issue_mont = 1'b1;
              advance    = 1'b1;
            end
          end
          UO_ALU: begin
            if (!hazard && malu_room) begin
              issue_alu = 1'b1;
              advance   = 1'b1;
            end
          end
          UO_MODL: begin
            issue_slot = ir_q.slot;
            if (!slot_owned[ir_q.slot]) begin
              advance = 1'b1;
            end else if (!hazard && mont_room && !slot_busy_q[ir_q.slot]) begin
              issue_mont = 1'b1;
              advance    = 1'b1;
            end
          end
          UO_JUMP: begin
            advance   = 1'b1;
            next_addr = ir_q.target;
          end
          UO_CALL: begin
            advance   = 1'b1;
            push      = 1'b1;
            sp_d      = sp_q + StackPtrW'(1);
            next_addr = ir_q.target;
          end
          UO_RET: begin
            advance   = 1'b1;
            sp_d      = sp_q - StackPtrW'(1);
            next_addr = stack_q[sp_d[$clog2(StackDepth)-1:0]];
          end
          UO_BRANCH: begin
            // Flag conditions wait until the last flag command has finished
            if (drained || (ir_q.cond == CD_A_MINUS3) || (ir_q.cond >= CD_VERIFY_G)) begin
              advance = 1'b1;
              if (condition) begin
                next_addr = ir_q.target;
              end
            end
          end
          UO_SETC: begin
            advance   = 1'b1;
            counter_d = info_q.ladder_top;
          end
          UO_LOOP: begin
            advance = 1'b1;
            if (counter_nonzero_q) begin
              counter_d = counter_q - bit_index_t'(1);
              next_addr = ir_q.target;
            end
          end
          UO_END: begin
            if (drained && !svc_busy_q) begin
              status_d = ir_q.from_checks ? release_status : ir_q.status;
              state_d  = ES_DONE;
            end
          end
          // Blind port commands finish before the next instruction issues.
          // The ladder reads a scalar word at its first bit and at every
          // word boundary, which depends only on the public bit index.
          UO_BLIND, UO_READ: begin
            if (!scalar_issued_q) begin
              issue_scalar = !hazard && !scalar_busy;
            end else begin
              advance = !scalar_busy;
            end
          end
          // The step starts only when no renamed command of the step before
          // the previous one is in flight, because its tag is reused
          UO_BIT: begin
            if (stale_busy) begin
              advance = 1'b0;
            end else if (!word_needed || scalar_issued_q) begin
              advance  = !scalar_busy;
              take_bit = !scalar_busy;
            end else begin
              issue_scalar = !hazard && !scalar_busy;
            end
          end
          UO_SVC: begin
            if (!hazard && !svc_busy_q && !svc_valid_q) begin
              issue_svc = 1'b1;
              advance   = 1'b1;
            end
          end
          UO_SVCW: begin
            if (!svc_busy_q && !svc_valid_q) begin
              if (svc_status_q == ST_OK) begin
                advance = 1'b1;
              end else if (drained) begin
                status_d = svc_status_q;
                state_d  = ES_DONE;
              end
            end
          end
          UO_SYNC: begin
            advance = drained;
          end
          UO_VERIFY: begin
            if (!hazard) begin
              issue_verify = 1'b1;
              advance      = verify_ready;
            end
          end
          default: begin
            status_d = ST_BAD_OPCODE;
            state_d  = ES_DONE;
          end
        endcase
      end

      ES_DONE: begin
        state_d = ES_IDLE;
      end

      default: state_d = ES_IDLE;
    endcase

    if (halt_i) begin
      state_d      = ES_IDLE;
      advance      = 1'b0;
      issue_mont   = 1'b0;
      issue_alu    = 1'b0;
      issue_svc    = 1'b0;
      issue_scalar = 1'b0;
      issue_verify = 1'b0;
      take_bit     = 1'b0;
      push         = 1'b0;
      sp_d         = '0;
      counter_d    = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      stack_q[sp_q[$clog2(StackDepth)-1:0]] <= ir_addr_q + rom_addr_t'(1);
    end
  end

  // The loop reads a registered nonzero flag to keep the counter compare off
  // the fetch path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= ES_IDLE;
      status_q          <= ST_OK;
      counter_q         <= '0;
      counter_nonzero_q <= 1'b0;
      sp_q              <= '0;
    end else begin
      state_q           <= state_d;
      status_q          <= status_d;
      counter_q         <= counter_d;
      counter_nonzero_q <= (counter_d != '0);
      sp_q              <= sp_d;
    end
  end

  // ===========================================================================
  // Blind port and ladder bit
  // ===========================================================================

  // A blind port command holds its instruction until pri_ecc_scalar is idle
  // again, so its data is ready for the next instruction.

  always_comb begin
    scalar_req = '0;
    scalar_req.op = (ir_q.op == UO_BLIND) ? BL_BLIND : BL_READ;
    scalar_req.scalar = (ir_q.op == UO_BLIND);
    scalar_req.words = words_q;
    scalar_req.exponent = reg_addr(src_a, verify_entry, window_q, words_q) +
        ((ir_q.op == UO_BIT) ? opmem_addr_t'(counter_q[BitIndexW-1:6]) :
         opmem_addr_t'(ir_q.imm_index));
    scalar_req.modulus = reg_addr(src_b, verify_entry, window_q, words_q);
    scalar_req.random = reg_addr(src_c, verify_entry, window_q, words_q);
    scalar_req.constant = reg_addr(RegC, verify_entry, window_q, words_q);
    scalar_req.dest = reg_addr(dest, verify_entry, window_q, words_q);
  end

  assign word_needed     = (counter_q == info_q.ladder_top) || (counter_q[5:0] == 6'h3f);

  assign scalar_clear    = halt_i || (state_q != ES_RUN);
  assign scalar_issued_d = !scalar_clear && ((scalar_issued_q && !advance) || issue_scalar);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scalar_issued_q <= 1'b0;
      ladder_bit_q    <= 1'b0;
      prev_bit_q      <= 1'b0;
      step_tag_q      <= 1'b0;
    end else begin
      scalar_issued_q <= scalar_issued_d;
      ladder_bit_q    <= ladder_bit_d;
      prev_bit_q      <= prev_bit_d;
      step_tag_q      <= step_tag_d;
    end
  end

  pri_ecc_scalar u_scalar (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (scalar_clear),
      .start_i        (issue_scalar),
      .op_i           (ir_q.op),
      .req_i          (scalar_req),
      .busy_o         (scalar_busy),
      .read_word_o    (read_word),
      .bit_index_i    (counter_q),
      .clamp_i        (!info_q.weierstrass),
      .bit_o          (scalar_bit),
      .blind_valid_o  (blind_valid_o),
      .blind_ready_i  (blind_ready_i),
      .blind_req_o    (blind_req_o),
      .blind_done_i   (blind_done_i),
      .state_o        (scalar_state),
      .state_d_o      (scalar_state_d),
      .scalar_word_o  (scalar_word),
      .scalar_word_d_o(scalar_word_d)
  );

  // ===========================================================================
  // Commands
  // ===========================================================================

  mont_cmd_t mont_cmd_q;
  mont_cmd_t mont_cmd;
  malu_cmd_t malu_cmd_q;
  malu_cmd_t malu_cmd;
  svc_req_t  svc_req_q;
  svc_req_t  svc_req;

  always_comb begin
    mont_cmd             = '0;
    mont_cmd.op          = (ir_q.op == UO_MODL) ? MC_MOD_LOAD : MC_MUL;
    mont_cmd.owner       = OWN_ECC;
    mont_cmd.slot        = issue_slot;
    mont_cmd.mod_id      = ir_q.modn ? EccModIdN : EccModIdP;
    mont_cmd.both_halves = 1'b0;
    mont_cmd.words       = words_q;
    mont_cmd.src_a.addr  = reg_addr(src_a, verify_entry, window_q, words_q);
    mont_cmd.src_b.addr  = reg_addr(src_b, verify_entry, window_q, words_q);
    mont_cmd.dest_a      = reg_addr(dest, verify_entry, window_q, words_q);
  end

  always_comb begin
    malu_cmd             = '0;
    malu_cmd.op          = ir_q.alu_op;
    malu_cmd.mod_context = EccAluContext;
    malu_cmd.words       = words_q;
    malu_cmd.src_a       = reg_addr(src_a, verify_entry, window_q, words_q);
    malu_cmd.src_b       = reg_addr(src_b, verify_entry, window_q, words_q);
    malu_cmd.src_c       = reg_addr(src_c, verify_entry, window_q, words_q);
    malu_cmd.dest        = reg_addr(dest, verify_entry, window_q, words_q);
    malu_cmd.imm_index   = 6'(ir_q.imm_index);
    unique case (ir_q.imm)
      IM_ONE:  malu_cmd.imm_value = word_t'(1);
      IM_TOP:  malu_cmd.imm_value = {1'b1, {(WordW - 1) {1'b0}}};
      IM_READ: begin
        malu_cmd.imm_value = read_word;
        if (ir_q.imm_set_low) begin
          malu_cmd.imm_value[0] = 1'b1;
        end
        if (ir_q.imm_clear_top) begin
          malu_cmd.imm_value[WordW-1-:2] = 2'b00;
        end
      end
      default: malu_cmd.imm_value = '0;
    endcase
    unique case (ir_q.select)
      SL_ONE:  malu_cmd.select = 1'b1;
      SL_BIT:  malu_cmd.select = ladder_bit_q;
      SL_READ: malu_cmd.select = read_word[WordW-1];
      SL_LESS: malu_cmd.select = less_q;
      default: malu_cmd.select = 1'b0;
    endcase
  end

  always_comb begin
    svc_req          = '0;
    svc_req.op       = SV_INV;
    svc_req.mod_id   = ir_q.modn ? EccModIdN : EccModIdP;
    svc_req.words    = words_q;
    svc_req.src      = reg_addr(src_a, verify_entry, window_q, words_q);
    svc_req.dest     = reg_addr(dest, verify_entry, window_q, words_q);
    svc_req.modulus  = reg_addr(ir_q.modn ? RegN : RegP, verify_entry, window_q, words_q);
    svc_req.one      = reg_addr(ir_q.modn ? RegOneN : RegOne, verify_entry, window_q, words_q);
    svc_req.exponent = reg_addr(ir_q.modn ? RegNm2 : RegPm2, verify_entry, window_q, words_q);
    svc_req.scratch  = reg_addr(src_b, verify_entry, window_q, words_q);
  end

  always_comb begin
    mont_valid_d = (mont_valid_q && !mont_cmd_ready_i) || issue_mont;
    malu_valid_d = (malu_valid_q && !malu_cmd_ready_i) || issue_alu;
    svc_valid_d  = (svc_valid_q && !svc_ready_i) || issue_svc;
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
    if (issue_mont) begin
      mont_cmd_q <= mont_cmd;
    end
    if (issue_alu) begin
      malu_cmd_q <= malu_cmd;
    end
    if (issue_svc) begin
      svc_req_q <= svc_req;
    end
  end

  assign mont_cmd_valid_o = mont_valid_q && !halt_i;
  assign mont_cmd_o       = mont_cmd_q;
  assign malu_cmd_valid_o = malu_valid_q && !halt_i;
  assign malu_cmd_o       = malu_cmd_q;
  assign svc_valid_o      = svc_valid_q && !halt_i;
  assign svc_req_o        = svc_req_q;

  // ===========================================================================
  // Scoreboard and check flags
  // ===========================================================================

  pri_ecc_board u_board (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (halt_i || (state_q == ES_IDLE)),
      .start_i         ((state_q == ES_IDLE) && start_i),
      .owner_map_i     (owner_map_i),
      .instr_i         (ir_q),
      .dest_i          (dest),
      .src_a_i         (src_a),
      .src_b_i         (src_b),
      .src_c_i         (src_c),
      .renamed_i       (renamed),
      .instr_tag_i     (instr_tag),
      .step_tag_i      (step_tag_q),
      .issue_mont_i    (issue_mont),
      .issue_slot_i    (issue_slot),
      .issue_alu_i     (issue_alu),
      .issue_svc_i     (issue_svc),
      .mont_done_i     (mont_done_i),
      .malu_done_i     (malu_done_i),
      .svc_done_i      (svc_done_i),
      .hazard_o        (hazard),
      .stale_busy_o    (stale_busy),
      .slot_owned_o    (slot_owned),
      .slot_free_o     (slot_free),
      .free_slot_o     (free_slot),
      .slot_busy_o     (slot_busy_q),
      .alu_count_o     (alu_count_q),
      .alu_count_d_o   (alu_count_d),
      .svc_busy_o      (svc_busy_q),
      .svc_busy_d_o    (svc_busy_d),
      .svc_status_o    (svc_status_q),
      .zero_o          (zero_q),
      .less_o          (less_q),
      .equal_o         (equal_q),
      .range_checked_o (range_checked_q),
      .range_ok_o      (range_ok_q),
      .verify_checked_o(verify_checked_q),
      .verify_ok_o     (verify_ok),
      .release_status_o(release_status)
  );

  // ===========================================================================
  // Completion
  // ===========================================================================

  always_comb begin
    done_o                = '0;
    done_o.valid          = (state_q == ES_DONE) && !halt_i;
    done_o.status         = status_q;
    done_o.range_checked  = range_checked_q;
    done_o.range_ok       = range_checked_q && range_ok_q;
    done_o.verify_checked = verify_checked_q;
    done_o.verify_ok      = verify_checked_q && verify_ok;
  end

  assign idle_o = (state_q == ES_IDLE) && verify_idle;

  // ===========================================================================
  // Double-scalar digits of ECDSA_VERIFY
  // ===========================================================================

  verify_cmd_t                    verify_cmd;
  logic        [ShamirStateW-1:0] shamir_state;
  logic        [ShamirStateW-1:0] shamir_state_d;

  assign verify_cmd.func = verify_func_e'(ir_q.imm_index[2:0]);
  assign verify_cmd.u1   = reg_addr(src_a, verify_entry, window_q, words_q);
  assign verify_cmd.u2   = reg_addr(src_b, verify_entry, window_q, words_q);

  pri_ecc_shamir u_shamir (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i && (state_q == ES_IDLE)),
      .job_i        (job_i),
      .halt_i       (halt_i),
      .cmd_valid_i  (issue_verify),
      .cmd_ready_o  (verify_ready),
      .cmd_i        (verify_cmd),
      .flags_o      (verify_flags),
      .entry_o      (verify_entry),
      .idle_o       (verify_idle),
      .scan_valid_o (scan_valid_o),
      .scan_ready_i (scan_ready_i),
      .scan_req_o   (scan_req_o),
      .token_valid_i(token_valid_i),
      .token_ready_o(token_ready_o),
      .token_i      (token_i),
      .state_q_o    (shamir_state),
      .state_d_o    (shamir_state_d)
  );

  logic unused_inputs;
  assign unused_inputs = ^{job_i.ring, job_i.index, job_i.tag, job_i.opcode, job_i.slot,
                           job_i.size_bits, job_i.in0_bits, job_i.in1_bits, job_i.in2_bits,
                           info_q.known, info_q.words, curve_q};

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  // The state, the scalar word and the ladder bit are folded to the 32 bits
  // of the guard's compare. A flipped bit still changes exactly one folded
  // bit, and the full copy is compared here by an assertion.
  localparam int unsigned FoldWords = (StateBits + StateChkW - 1) / StateChkW;
  localparam int unsigned FoldBits = FoldWords * StateChkW;

  logic [StateBits-1:0] state_bits_q;
  logic [StateBits-1:0] state_bits_d;
  (* keep *)logic [StateBits-1:0] state_copy_n_q;

  assign ladder_bit_d = scalar_clear ? 1'b0 : (take_bit ? scalar_bit : ladder_bit_q);
  assign prev_bit_d = scalar_clear ? 1'b0 : (take_bit ? ladder_bit_q : prev_bit_q);
  assign step_tag_d = !scalar_clear && (step_tag_q ^ take_bit);

  assign state_bits_q = {
    state_q,
    ir_addr_q,
    counter_q,
    counter_nonzero_q,
    sp_q,
    mont_valid_q,
    malu_valid_q,
    svc_valid_q,
    svc_busy_q,
    alu_count_q,
    scalar_issued_q,
    scalar_state,
    ladder_bit_q,
    prev_bit_q,
    step_tag_q,
    scalar_word,
    shamir_state
  };
  assign state_bits_d = {
    state_d,
    (((state_q == ES_IDLE) || advance) ? fetch_addr : ir_addr_q),
    counter_d,
    (counter_d != '0),
    sp_d,
    mont_valid_d,
    malu_valid_d,
    svc_valid_d,
    svc_busy_d,
    alu_count_d,
    scalar_issued_d,
    scalar_state_d,
    ladder_bit_d,
    prev_bit_d,
    step_tag_d,
    scalar_word_d,
    shamir_state_d
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_copy_n_q <= '1;
    end else begin
      state_copy_n_q <= ~state_bits_d;
    end
  end

  function automatic logic [StateChkW-1:0] fold(logic [FoldBits-1:0] bits);
    logic [StateChkW-1:0] folded;
    folded = '0;
    for (int unsigned chunk = 0; chunk < FoldWords; chunk++) begin
      folded = folded ^ bits[chunk*StateChkW+:StateChkW];
    end
    return folded;
  endfunction

  // The copy is padded with ones so that each of its chunks is the
  // complement of the value's, and an even chunk count needs one inversion.
  assign state_chk_o.value = fold({{(FoldBits - StateBits) {1'b0}}, state_bits_q});
  assign state_chk_o.value_n = fold(
      {{(FoldBits - StateBits) {1'b1}}, state_copy_n_q}
  ) ^ {StateChkW{FoldWords % 2 == 0}};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(mont_handshake, mont_cmd_valid_o, mont_cmd_ready_i, mont_cmd_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT_HANDSHAKE(malu_handshake, malu_cmd_valid_o, malu_cmd_ready_i, malu_cmd_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT_HANDSHAKE(svc_handshake, svc_valid_o, svc_ready_i, svc_req_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT(start_when_idle, start_i |-> idle_o)
  `PRI_ASSERT(job_words_match, start_i && curve_info_i.known |-> job_i.words == curve_info_i.words)
  `PRI_ASSERT(stack_bounds, (state_q == ES_RUN) |-> sp_q <= StackPtrW'(StackDepth))
  `PRI_ASSERT(mont_done_expected,
              (state_q != ES_IDLE) |-> (mont_done_i & slot_owned & ~slot_busy_q) == '0)
  `PRI_ASSERT(owns_a_slot, (state_q == ES_RUN) |-> slot_owned != '0)
  `PRI_ASSERT(issue_to_owned_slot, mont_cmd_valid_o |-> owner_map_i[mont_cmd_o.slot] == OWN_ECC)
  `PRI_ASSERT(
      no_product_in_place,
      mont_cmd_valid_o && (mont_cmd_o.op == MC_MUL) |-> (mont_cmd_o.dest_a != mont_cmd_o.src_a.addr) && (mont_cmd_o.dest_a != mont_cmd_o.src_b.addr))
  `PRI_ASSERT(state_copy_matches, state_copy_n_q == ~state_bits_q)
  `PRI_ASSERT(no_forwarding,
              mont_cmd_valid_o |-> !mont_cmd_o.src_a.forward && !mont_cmd_o.src_b.forward)
  `PRI_ASSERT(registers_below_random, (state_q == ES_RUN) |-> reg_addr(RegLast, verify_entry,
                                                                       window_q, words_q
                                      ) < {window_q, WindowAddrW'(RandomOffset)})

endmodule
