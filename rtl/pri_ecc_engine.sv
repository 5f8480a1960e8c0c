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

  localparam int unsigned StateBits = 100 + ShamirStateW;
  localparam int unsigned NumMontSlots = 4;

  typedef enum logic [1:0] {
    ES_IDLE = 2'd0,
    ES_RUN  = 2'd1,
    ES_DONE = 2'd2
  } engine_state_e;

  typedef struct packed {
    reg_mask_t reads;
    reg_mask_t writes;
    logic      flags;    // MA_CMP or MA_ZERO
    logic      zero_op;  // MA_ZERO
    check_e    check;
  } alu_entry_t;

  typedef logic [$clog2(AluSlots)-1:0] alu_ptr_t;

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
  function automatic opmem_addr_t reg_addr(ecc_reg_t index);
    if ((index >= RegTabX) && (index <= RegTabZ)) begin
      return verify_entry +
          (opmem_addr_t'(index) - opmem_addr_t'(RegTabX)) * opmem_addr_t'(pad4(words_q));
    end
    return operand_addr(window_q, index, words_q);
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

  logic      ladder_bit_q;
  logic      ladder_bit_d;
  ecc_reg_t  dest;
  ecc_reg_t  src_a;
  ecc_reg_t  src_b;
  ecc_reg_t  src_c;
  reg_mask_t read_mask;
  reg_mask_t write_mask;
  logic      alu_flags;

  // Only operand addresses depend on the scalar bit
  function automatic ecc_reg_t swapped(ecc_reg_t index, logic swap, logic bit_value);
    if (swap && (index >= RegSwapLow) && (index <= RegSwapHigh)) begin
      return index ^ ecc_reg_t'(bit_value);
    end
    return index;
  endfunction

  function automatic reg_mask_t onehot(ecc_reg_t index);
    if (index > RegLast) begin
      return '0;
    end
    return reg_mask_t'(1) << index;
  endfunction

  // Registers index to index + 3
  function automatic reg_mask_t four(ecc_reg_t index);
    return onehot(index) | onehot(index + 7'd1) | onehot(index + 7'd2) | onehot(index + 7'd3);
  endfunction

  assign dest  = swapped(ir_q.dest, ir_q.swap, ladder_bit_q);
  assign src_a = swapped(ir_q.src_a, ir_q.swap, ladder_bit_q);
  assign src_b = swapped(ir_q.src_b, ir_q.swap, ladder_bit_q);
  assign src_c = swapped(ir_q.src_c, ir_q.swap, ladder_bit_q);

  always_comb begin
    read_mask  = '0;
    write_mask = '0;
    alu_flags  = 1'b0;
    unique case (ir_q.op)
      UO_MUL: begin
        read_mask  = onehot(src_a) | onehot(src_b);
        write_mask = onehot(dest);
      end
      UO_MODL: begin
        read_mask = onehot(src_a);
      end
      UO_ALU: begin
        unique case (ir_q.alu_op)
          MA_LOAD_MOD, MA_ZERO: read_mask = onehot(src_a);
          MA_CMP:               read_mask = onehot(src_a) | onehot(src_b);
          MA_ADD, MA_SUB, MA_SELECT: begin
            read_mask  = onehot(src_a) | onehot(src_b);
            write_mask = onehot(dest);
          end
          MA_ADD_SUB, MA_SUB_SUB: begin
            read_mask  = onehot(src_a) | onehot(src_b) | onehot(src_c);
            write_mask = onehot(dest);
          end
          MA_HALVE, MA_COPY: begin
            read_mask  = onehot(src_a);
            write_mask = onehot(dest);
          end
          MA_IMM:               write_mask = onehot(dest);
          default: begin
            read_mask  = '0;
            write_mask = '0;
          end
        endcase
        alu_flags = (ir_q.alu_op == MA_CMP) || (ir_q.alu_op == MA_ZERO);
      end
      UO_BLIND: begin
        read_mask  = onehot(src_a) | onehot(src_b) | onehot(src_c) | onehot(RegC);
        write_mask = onehot(dest) | onehot(dest + 7'd1);
      end
      UO_READ, UO_BIT: begin
        read_mask = onehot(src_a);
      end
      UO_VERIFY: begin
        if (verify_func_e'(ir_q.imm_index[2:0]) == VF_SCAN) begin
          read_mask = onehot(src_a) | onehot(src_b);
        end
      end
      UO_SVC: begin
        read_mask = onehot(src_a) | (ir_q.modn ? (onehot(RegN) | onehot(RegOneN) | onehot(RegNm2)) :
                                     (onehot(RegP) | onehot(RegOne) | onehot(RegPm2)));
        write_mask = onehot(dest) | four(src_b);
      end
      default: begin
        read_mask  = '0;
        write_mask = '0;
      end
    endcase
  end

  // ===========================================================================
  // Scoreboard
  // ===========================================================================

  // A register is busy from the issue of a command that reads or writes it
  // until that command's done pulse. The ALU returns dones in issue order,
  // so its entries form a queue. The array has one entry per slot.
  logic       [NumMontSlots-1:0] slot_busy_q;
  logic       [NumMontSlots-1:0] slot_busy_d;
  logic       [NumMontSlots-1:0] slot_loaded_q;
  logic       [NumMontSlots-1:0] slot_loaded_d;
  logic       [NumMontSlots-1:0] slot_modn_q;
  logic       [NumMontSlots-1:0] slot_modn_d;
  logic                          svc_busy_q;
  logic                          svc_busy_d;
  reg_mask_t                     svc_reads_q;
  reg_mask_t                     svc_writes_q;
  reg_mask_t                     slot_reads_q  [NumMontSlots];
  reg_mask_t                     slot_writes_q [NumMontSlots];
  alu_entry_t                    alu_entry_q   [    AluSlots];
  alu_ptr_t                      alu_head_q;
  alu_ptr_t                      alu_head_d;
  alu_ptr_t                      alu_tail_q;
  alu_ptr_t                      alu_tail_d;
  logic       [   AluCountW-1:0] alu_count_q;
  logic       [   AluCountW-1:0] alu_count_d;
  logic       [    AluSlots-1:0] alu_live_q;
  logic       [    AluSlots-1:0] alu_live_d;

  reg_mask_t                     busy_reads;
  reg_mask_t                     busy_writes;
  logic                          hazard;
  logic       [NumMontSlots-1:0] slot_owned;
  logic       [NumMontSlots-1:0] slot_free;
  logic       [             1:0] free_slot;
  logic                          drained;

  always_comb begin
    busy_reads  = '0;
    busy_writes = '0;
    for (int unsigned slot = 0; slot < NumMontSlots; slot++) begin
      if (slot_busy_q[slot]) begin
        busy_reads  = busy_reads | slot_reads_q[slot];
        busy_writes = busy_writes | slot_writes_q[slot];
      end
    end
    for (int unsigned entry = 0; entry < AluSlots; entry++) begin
      if (alu_live_q[entry]) begin
        busy_reads  = busy_reads | alu_entry_q[entry].reads;
        busy_writes = busy_writes | alu_entry_q[entry].writes;
      end
    end
    if (svc_busy_q) begin
      busy_reads  = busy_reads | svc_reads_q;
      busy_writes = busy_writes | svc_writes_q;
    end
  end

  assign hazard = |(read_mask & busy_writes) || |(write_mask & (busy_writes | busy_reads));

  localparam reg_mask_t PairMask = reg_mask_t'(4'hf) << RegSwapLow;

  logic pair_busy;
  assign pair_busy = |((busy_reads | busy_writes) & PairMask);

  always_comb begin
    free_slot = '0;
    for (int slot = NumMontSlots - 1; slot >= 0; slot--) begin
      slot_owned[slot] = (owner_map_i[slot] == OWN_ECC);
      slot_free[slot]  = slot_owned[slot] && slot_loaded_q[slot] && !slot_busy_q[slot] &&
          (slot_modn_q[slot] == ir_q.modn);
      if (slot_free[slot]) begin
        free_slot = 2'(slot);
      end
    end
  end

  logic mont_valid_q;
  logic mont_valid_d;
  logic malu_valid_q;
  logic malu_valid_d;
  logic mont_room;
  logic malu_room;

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
  logic                       curve_fail_q;
  logic                       verify_fail_q;
  logic                       retry_q;
  logic                       zero_out_q;
  status_e                    release_status;
  status_e                    status_q;
  status_e                    status_d;
  status_e                    svc_status_q;
  bit_index_t                 counter_q;
  bit_index_t                 counter_d;
  rom_addr_t                  stack_q          [StackDepth];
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
    if (retry_q) begin
      release_status = StSignRetry;
    end else if (curve_fail_q) begin
      release_status = ST_CURVE_RECHECK;
    end else if (range_checked_q && !range_ok_q) begin
      release_status = ST_RESULT_RANGE;
    end else if (verify_fail_q) begin
      release_status = ST_VERIFY_FAIL;
    end else if (zero_out_q) begin
      release_status = ST_X25519_ZERO;
    end else begin
      release_status = ir_q.status;
    end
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
            if (counter_q != '0) begin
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
          // The step starts only when no command reads or writes a ladder
          // pair register, so its issue times do not depend on whether the
          // bit repeats the previous one.
          UO_BIT: begin
            if (pair_busy) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ES_IDLE;
      status_q  <= ST_OK;
      counter_q <= '0;
      sp_q      <= '0;
    end else begin
      state_q   <= state_d;
      status_q  <= status_d;
      counter_q <= counter_d;
      sp_q      <= sp_d;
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
    scalar_req.exponent = reg_addr(src_a) +
        ((ir_q.op == UO_BIT) ? opmem_addr_t'(counter_q[BitIndexW-1:6]) :
         opmem_addr_t'(ir_q.imm_index));
    scalar_req.modulus = reg_addr(src_b);
    scalar_req.random = reg_addr(src_c);
    scalar_req.constant = reg_addr(RegC);
    scalar_req.dest = reg_addr(dest);
  end

  assign word_needed     = (counter_q == info_q.ladder_top) || (counter_q[5:0] == 6'h3f);

  assign scalar_clear    = halt_i || (state_q != ES_RUN);
  assign scalar_issued_d = !scalar_clear && ((scalar_issued_q && !advance) || issue_scalar);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scalar_issued_q <= 1'b0;
      ladder_bit_q    <= 1'b0;
    end else begin
      scalar_issued_q <= scalar_issued_d;
      ladder_bit_q    <= ladder_bit_d;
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
    mont_cmd.src_a.addr  = reg_addr(src_a);
    mont_cmd.src_b.addr  = reg_addr(src_b);
    mont_cmd.dest_a      = reg_addr(dest);
  end

  always_comb begin
    malu_cmd             = '0;
    malu_cmd.op          = ir_q.alu_op;
    malu_cmd.mod_context = EccAluContext;
    malu_cmd.words       = words_q;
    malu_cmd.src_a       = reg_addr(src_a);
    malu_cmd.src_b       = reg_addr(src_b);
    malu_cmd.src_c       = reg_addr(src_c);
    malu_cmd.dest        = reg_addr(dest);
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
      default: malu_cmd.select = 1'b0;
    endcase
  end

  always_comb begin
    svc_req          = '0;
    svc_req.op       = SV_INV;
    svc_req.mod_id   = ir_q.modn ? EccModIdN : EccModIdP;
    svc_req.words    = words_q;
    svc_req.src      = reg_addr(src_a);
    svc_req.dest     = reg_addr(dest);
    svc_req.modulus  = reg_addr(ir_q.modn ? RegN : RegP);
    svc_req.one      = reg_addr(ir_q.modn ? RegOneN : RegOne);
    svc_req.exponent = reg_addr(ir_q.modn ? RegNm2 : RegPm2);
    svc_req.scratch  = reg_addr(src_b);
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
  // Scoreboard update
  // ===========================================================================

  logic alu_pop;

  assign alu_pop = malu_done_i.valid && (alu_count_q != '0);

  always_comb begin
    slot_busy_d   = slot_busy_q & ~mont_done_i;
    slot_loaded_d = slot_loaded_q;
    slot_modn_d   = slot_modn_q;
    svc_busy_d    = (svc_busy_q && !svc_done_i.valid) || issue_svc;
    alu_head_d    = alu_head_q + alu_ptr_t'(alu_pop);
    alu_tail_d    = alu_tail_q + alu_ptr_t'(issue_alu);
    alu_count_d   = alu_count_q + AluCountW'(issue_alu) - AluCountW'(alu_pop);
    alu_live_d    = alu_live_q;
    if (alu_pop) begin
      alu_live_d[alu_head_q] = 1'b0;
    end
    if (issue_alu) begin
      alu_live_d[alu_tail_q] = 1'b1;
    end
    if (issue_mont) begin
      slot_busy_d[issue_slot] = 1'b1;
      if (ir_q.op == UO_MODL) begin
        slot_loaded_d[issue_slot] = 1'b1;
        slot_modn_d[issue_slot]   = ir_q.modn;
      end
    end
    if (halt_i || (state_q == ES_IDLE)) begin
      slot_busy_d   = '0;
      slot_loaded_d = '0;
      slot_modn_d   = '0;
      svc_busy_d    = 1'b0;
      alu_head_d    = '0;
      alu_tail_d    = '0;
      alu_count_d   = '0;
      alu_live_d    = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q   <= '0;
      slot_loaded_q <= '0;
      slot_modn_q   <= '0;
      svc_busy_q    <= 1'b0;
      alu_head_q    <= '0;
      alu_tail_q    <= '0;
      alu_count_q   <= '0;
      alu_live_q    <= '0;
    end else begin
      slot_busy_q   <= slot_busy_d;
      slot_loaded_q <= slot_loaded_d;
      slot_modn_q   <= slot_modn_d;
      svc_busy_q    <= svc_busy_d;
      alu_head_q    <= alu_head_d;
      alu_tail_q    <= alu_tail_d;
      alu_count_q   <= alu_count_d;
      alu_live_q    <= alu_live_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_mont) begin
      slot_reads_q[issue_slot]  <= read_mask;
      slot_writes_q[issue_slot] <= write_mask;
    end
    if (issue_svc) begin
      svc_reads_q  <= read_mask;
      svc_writes_q <= write_mask;
    end
    if (issue_alu) begin
      alu_entry_q[alu_tail_q] <= '{
          reads: read_mask,
          writes: write_mask,
          flags: alu_flags,
          zero_op: (ir_q.alu_op == MA_ZERO),
          check: ir_q.check
      };
    end
  end

  // ===========================================================================
  // Flags and release checks
  // ===========================================================================

  logic   head_flags;
  logic   head_zero_op;
  check_e head_check;

  assign head_flags   = alu_entry_q[alu_head_q].flags;
  assign head_zero_op = alu_entry_q[alu_head_q].zero_op;
  assign head_check   = alu_entry_q[alu_head_q].check;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q           <= 1'b0;
      less_q           <= 1'b0;
      equal_q          <= 1'b0;
      range_checked_q  <= 1'b0;
      range_ok_q       <= 1'b0;
      verify_checked_q <= 1'b0;
      curve_fail_q     <= 1'b0;
      verify_fail_q    <= 1'b0;
      retry_q          <= 1'b0;
      zero_out_q       <= 1'b0;
      svc_status_q     <= ST_OK;
    end else if ((state_q == ES_IDLE) && start_i) begin
      zero_q           <= 1'b0;
      less_q           <= 1'b0;
      equal_q          <= 1'b0;
      range_checked_q  <= 1'b0;
      range_ok_q       <= 1'b1;
      verify_checked_q <= 1'b0;
      curve_fail_q     <= 1'b0;
      verify_fail_q    <= 1'b0;
      retry_q          <= 1'b0;
      zero_out_q       <= 1'b0;
      svc_status_q     <= ST_OK;
    end else begin
      if (svc_done_i.valid && svc_busy_q) begin
        svc_status_q <= svc_done_i.status;
      end
      if (alu_pop) begin
        if (head_flags) begin
          zero_q  <= malu_done_i.zero;
          less_q  <= malu_done_i.less;
          equal_q <= malu_done_i.equal;
        end
        unique case (head_check)
          CK_RANGE: begin
            range_checked_q <= 1'b1;
            range_ok_q      <= range_ok_q && malu_done_i.less;
          end
          CK_CURVE: begin
            verify_checked_q <= 1'b1;
            if (head_zero_op ? malu_done_i.zero : !malu_done_i.equal) begin
              curve_fail_q <= 1'b1;
            end
          end
          CK_VERIFY: begin
            verify_checked_q <= 1'b1;
            if (!malu_done_i.equal) begin
              verify_fail_q <= 1'b1;
            end
          end
          CK_RETRY: begin
            if (malu_done_i.zero) begin
              retry_q <= 1'b1;
            end
          end
          CK_ZERO: begin
            if (malu_done_i.zero) begin
              zero_out_q <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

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
    done_o.verify_ok      = verify_checked_q && !curve_fail_q && !verify_fail_q;
  end

  assign idle_o = (state_q == ES_IDLE) && verify_idle;

  // ===========================================================================
  // Double-scalar digits of ECDSA_VERIFY
  // ===========================================================================

  verify_cmd_t                    verify_cmd;
  logic        [ShamirStateW-1:0] shamir_state;
  logic        [ShamirStateW-1:0] shamir_state_d;

  assign verify_cmd.func = verify_func_e'(ir_q.imm_index[2:0]);
  assign verify_cmd.u1   = reg_addr(src_a);
  assign verify_cmd.u2   = reg_addr(src_b);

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
                           malu_done_i.odd, info_q.known, info_q.words, curve_q};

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

  assign state_bits_q = {
    state_q,
    ir_addr_q,
    counter_q,
    sp_q,
    mont_valid_q,
    malu_valid_q,
    svc_valid_q,
    svc_busy_q,
    alu_count_q,
    scalar_issued_q,
    scalar_state,
    ladder_bit_q,
    scalar_word,
    shamir_state
  };
  assign state_bits_d = {
    state_d,
    (((state_q == ES_IDLE) || advance) ? fetch_addr : ir_addr_q),
    counter_d,
    sp_d,
    mont_valid_d,
    malu_valid_d,
    svc_valid_d,
    svc_busy_d,
    alu_count_d,
    scalar_issued_d,
    scalar_state_d,
    ladder_bit_d,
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
  `PRI_ASSERT(alu_done_expected, malu_done_i.valid && (state_q != ES_IDLE) |-> alu_count_q != '0)
  `PRI_ASSERT(svc_done_expected, svc_done_i.valid && (state_q != ES_IDLE) |-> svc_busy_q)
  `PRI_ASSERT(mont_done_expected,
              (state_q != ES_IDLE) |-> (mont_done_i & slot_owned & ~slot_busy_q) == '0)
  `PRI_ASSERT(owns_a_slot, (state_q == ES_RUN) |-> slot_owned != '0)
  `PRI_ASSERT(issue_to_owned_slot, mont_cmd_valid_o |-> owner_map_i[mont_cmd_o.slot] == OWN_ECC)
  `PRI_ASSERT(
      no_product_in_place,
      mont_cmd_valid_o && (mont_cmd_o.op == MC_MUL) |-> (mont_cmd_o.dest_a != mont_cmd_o.src_a.addr) && (mont_cmd_o.dest_a != mont_cmd_o.src_b.addr))
  `PRI_ASSERT(alu_queue_count, $countones(alu_live_q) == int'(alu_count_q))
  `PRI_ASSERT(state_copy_matches, state_copy_n_q == ~state_bits_q)
  `PRI_ASSERT(no_forwarding,
              mont_cmd_valid_o |-> !mont_cmd_o.src_a.forward && !mont_cmd_o.src_b.forward)
  `PRI_ASSERT(registers_below_random, (state_q == ES_RUN) |-> reg_addr(RegLast
                                      ) < {window_q, WindowAddrW'(RandomOffset)})

endmodule
