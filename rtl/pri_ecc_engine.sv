// =============================================================================
// pri_ecc_engine.sv : micro-engine, scoreboard and command issue
// =============================================================================

module pri_ecc_engine
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  logic                     clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     start_i,
    input  job_t                     job_i,
    input  ecc_entry_e               entry_i,
    output compute_done_t            done_o,
    input  logic                     halt_i,
    output logic                     idle_o,
    input  owner_e             [3:0] owner_map_i,
    output logic                     mont_cmd_valid_o,
    input  logic                     mont_cmd_ready_i,
    output mont_cmd_t                mont_cmd_o,
    input  logic               [3:0] mont_done_i,
    input  logic               [3:0] mont_place_busy_i,
    input  logic               [3:0] mont_read_pending_i,
    input  mont_chain_status_t       mont_chain_i,
    output logic                     malu_cmd_valid_o,
    input  logic                     malu_cmd_ready_i,
    output malu_cmd_t                malu_cmd_o,
    input  malu_done_t               malu_done_i,
    output logic                     scan_valid_o,
    input  logic                     scan_ready_i,
    output scan_req_t                scan_req_o,
    input  logic                     token_valid_i,
    output logic                     token_ready_o,
    input  scan_token_t              token_i,
    output logic                     blind_valid_o,
    input  logic                     blind_ready_i,
    output blind_req_t               blind_req_o,
    input  blind_done_t              blind_done_i,
    output logic                     svc_valid_o,
    input  logic                     svc_ready_i,
    output svc_req_t                 svc_req_o,
    input  svc_done_t                svc_done_i,
    output curve_e                   curve_o,
    input  curve_info_t              curve_info_i,
    output state_chk_t               state_chk_o,
    output state_chk_t               slots_state_chk_o,
    output state_chk_t               program_state_chk_o,
    output state_chk_t               shamir_state_chk_o
);

  `include "pri_assert.svh"

  // ===========================================================================
  // Local types
  // ===========================================================================

  localparam int unsigned StateBits = 114 + $bits(uop_e) + $bits(blind_req_t);
  localparam int unsigned ProgramBits = $bits(
      uinstr_t
  ) + 2 * RomAddrW + $bits(
      flow_t
  ) + StackDepth * RomAddrW + $bits(
      curve_e
  ) + $bits(
      word_count_t
  ) + 1 + $bits(
      curve_info_t
  );
  localparam int unsigned StackIndexW = $clog2(StackDepth);

  typedef enum logic [1:0] {
    ES_IDLE  = 2'd0,
    ES_RUN   = 2'd1,
    ES_DONE  = 2'd2,
    ES_FETCH = 2'd3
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
  uop_e                scalar_op;
  uop_e                scalar_op_d;
  blind_req_t          scalar_req_d;
  logic                word_needed;
  curve_e              curve_q;
  word_count_t         words_q;
  logic                window_q;
  curve_info_t         info_q;
  logic                sign_job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      curve_q    <= CURVE_P256;
      words_q    <= word_count_t'(MinWords);
      window_q   <= 1'b0;
      info_q     <= '0;
      sign_job_q <= 1'b0;
    end else if (start_i && (state_q == ES_IDLE)) begin
      curve_q    <= job_i.curve;
      words_q    <= job_i.words;
      window_q   <= job_i.window;
      info_q     <= curve_info_i;
      sign_job_q <= (entry_i == EP_ECDSA_SIGN);
    end
  end

  // The table is read with the job's curve in the start cycle
  assign curve_o = (state_q == ES_IDLE) ? job_i.curve : curve_q;

  opmem_addr_t   verify_entry;
  logic          verify_ready;
  verify_flags_t verify_flags;
  logic          verify_idle;

  // ===========================================================================
  // Instruction fetch
  // ===========================================================================

  uinstr_t       ir_q;
  rom_addr_t     ir_addr_q;
  rom_addr_t     fetch_addr;
  uinstr_t       rom_instr;
  flow_t         rom_flow;
  rom_addr_t     entry_addr;
  logic          advance;
  rom_addr_t     next_addr;

  pri_ecc_rom u_rom (
      .addr_i      (fetch_addr),
      .instr_o     (rom_instr),
      .flow_o      (rom_flow),
      .entry_i     (entry_i),
      .entry_addr_o(entry_addr)
  );

  // The entry address is registered at the start and fetched in ES_FETCH,
  // which keeps the job's entry decode off the path into the instruction
  // register at the cost of one cycle a job.
  rom_addr_t entry_addr_q;
  logic      load_ir;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_addr_q <= '0;
    end else if (start_i && (state_q == ES_IDLE)) begin
      entry_addr_q <= entry_addr;
    end
  end

  assign fetch_addr = next_addr;
  assign load_ir    = (state_q == ES_FETCH) || advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ir_q      <= u_nop();
      ir_addr_q <= '0;
    end else if (load_ir) begin
      ir_q      <= rom_instr;
      ir_addr_q <= fetch_addr;
    end
  end

  // Next-address decode
  // The address after the instruction and the flow decode of the word,
  // which the ROM holds as a table of its own, are registered with the
  // instruction, so that only the branch flags stand ahead of the ROM
  // decode. Assertions check both, and the copy of the stack top, against
  // the registers they are taken from. The decode is cleared at the start of
  // a job, so that ES_FETCH reads the entry address.
  rom_addr_t seq_addr_q;
  rom_addr_t seq_addr_d;
  rom_addr_t top_q;
  rom_addr_t top_d;
  flow_t     flow_q;
  flow_t     flow_d;

  always_comb begin
    seq_addr_d = seq_addr_q;
    flow_d     = flow_q;
    if (load_ir) begin
      seq_addr_d = fetch_addr + rom_addr_t'(1);
      flow_d     = rom_flow;
    end else if (start_i && (state_q == ES_IDLE)) begin
      flow_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_addr_q <= rom_addr_t'(1);
      top_q      <= '0;
      flow_q     <= '0;
    end else begin
      seq_addr_q <= seq_addr_d;
      top_q      <= top_d;
      flow_q     <= flow_d;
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

  logic                          hazard;
  logic                          stale_busy;
  logic       [NumMontSlots-1:0] slot_owned;
  logic       [NumMontSlots-1:0] slot_free;
  logic       [             1:0] free_slot;
  logic       [NumMontSlots-1:0] slot_busy_q;
  logic       [   AluCountW-1:0] alu_count_q;
  logic       [   AluCountW-1:0] alu_count_d;
  logic                          svc_busy_q;
  logic                          svc_busy_d;
  logic                          drained;
  logic                          alu_drained;
  logic                          chained_a;
  logic                          chained_b;
  chain_tag_t                    tag_a;
  chain_tag_t                    tag_b;
  chain_seq_t                    mont_seq;

  logic                          mont_valid_q;
  logic                          mont_valid_d;
  logic                          malu_valid_q;
  logic                          malu_valid_d;
  logic                          svc_valid_q;
  logic                          svc_valid_d;
  logic                          mont_room;
  logic                          malu_room;

  assign mont_room = !mont_valid_q || mont_cmd_ready_i;
  assign malu_room = (!malu_valid_q || malu_cmd_ready_i) && (alu_count_q < AluCountW'(AluSlots));
  assign drained = !mont_valid_q && !malu_valid_q && (slot_busy_q == '0) && (alu_count_q == '0) &&
      !scalar_busy;
  assign alu_drained = !malu_valid_q && (alu_count_q == '0);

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

  // The next address is decoded from the instruction and registered flags
  // only. It is used when the instruction advances and ignored otherwise,
  // which keeps the issue decision off the microcode read.
  logic       [StackPtrW-1:0] sp_return;

  assign sp_return = sp_q - StackPtrW'(1);

  logic      [15:0] branch_flags;
  logic             take_target;
  rom_addr_t        base_addr;

  always_comb begin
    branch_flags                 = '0;
    branch_flags[CD_ZERO]        = zero_q;
    branch_flags[CD_NONZERO]     = !zero_q;
    branch_flags[CD_LESS]        = less_q;
    branch_flags[CD_NOT_LESS]    = !less_q;
    branch_flags[CD_EQUAL]       = equal_q;
    branch_flags[CD_NOT_EQUAL]   = !equal_q;
    branch_flags[CD_A_MINUS3]    = info_q.a_minus3;
    branch_flags[CD_VERIFY_G]    = verify_flags.add_g;
    branch_flags[CD_VERIFY_Q]    = verify_flags.add_q;
    branch_flags[CD_VERIFY_NEG]  = verify_flags.negative;
    branch_flags[CD_VERIFY_LAST] = verify_flags.last;
    branch_flags[CD_VERIFY_FULL] = verify_flags.full;
    branch_flags[CD_SIGN]        = sign_job_q;
  end

  assign take_target = flow_q.jump || (flow_q.loop && counter_nonzero_q) ||
      ((flow_q.branch & branch_flags) != '0);

  always_comb begin
    base_addr = seq_addr_q;
    if (state_q == ES_FETCH) begin
      base_addr = entry_addr_q;
    end else if (flow_q.ret) begin
      base_addr = top_q;
    end
  end

  assign next_addr = take_target ? ir_q.target : base_addr;

  always_comb begin
    state_d      = state_q;
    status_d     = status_q;
    counter_d    = counter_q;
    sp_d         = sp_q;
    push         = 1'b0;
    advance      = 1'b0;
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
            state_d = ES_FETCH;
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
            advance = 1'b1;
          end
          UO_CALL: begin
            advance = 1'b1;
            push    = 1'b1;
            sp_d    = sp_q + StackPtrW'(1);
          end
          UO_RET: begin
            advance = 1'b1;
            sp_d    = sp_return;
          end
          // Flag conditions wait until the last flag command has finished.
          // With from_checks set they wait for the ALU queue alone, because
          // only ALU commands set the flags and each of them issued after
          // the products it reads. The other programs keep the full drain
          // so that their cycle counts stay as they are.
          UO_BRANCH: begin
            if (drained || (ir_q.from_checks && alu_drained) || (ir_q.cond == CD_A_MINUS3) ||
                (ir_q.cond >= CD_VERIFY_G)) begin
              advance = 1'b1;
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

      ES_FETCH: begin
        state_d = ES_RUN;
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

  // Return address, the top of the stack or zero when it is empty
  logic [StackIndexW-1:0] sp_top;

  assign sp_top = sp_d[StackIndexW-1:0] - StackIndexW'(1);

  always_comb begin
    top_d = '0;
    if (push) begin
      top_d = seq_addr_q;
    end else if (sp_d != '0) begin
      top_d = stack_q[sp_top];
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
      .scalar_word_d_o(scalar_word_d),
      .op_o           (scalar_op),
      .op_d_o         (scalar_op_d),
      .req_d_o        (scalar_req_d)
  );

  // ===========================================================================
  // Commands
  // ===========================================================================

  verify_cmd_t verify_cmd;

  pri_ecc_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .halt_i          (halt_i),
      .running_i       (state_q == ES_RUN),
      .owner_map_i     (owner_map_i),
      .instr_i         (ir_q),
      .dest_i          (dest),
      .src_a_i         (src_a),
      .src_b_i         (src_b),
      .src_c_i         (src_c),
      .words_i         (words_q),
      .window_i        (window_q),
      .entry_i         (verify_entry),
      .counter_i       (counter_q),
      .read_word_i     (read_word),
      .ladder_bit_i    (ladder_bit_q),
      .less_i          (less_q),
      .issue_mont_i    (issue_mont),
      .issue_slot_i    (issue_slot),
      .issue_alu_i     (issue_alu),
      .issue_svc_i     (issue_svc),
      .chained_a_i     (chained_a),
      .chained_b_i     (chained_b),
      .tag_a_i         (tag_a),
      .tag_b_i         (tag_b),
      .seq_i           (mont_seq),
      .scalar_req_o    (scalar_req),
      .verify_cmd_o    (verify_cmd),
      .mont_valid_o    (mont_valid_q),
      .mont_valid_d_o  (mont_valid_d),
      .malu_valid_o    (malu_valid_q),
      .malu_valid_d_o  (malu_valid_d),
      .svc_valid_o     (svc_valid_q),
      .svc_valid_d_o   (svc_valid_d),
      .mont_cmd_valid_o(mont_cmd_valid_o),
      .mont_cmd_ready_i(mont_cmd_ready_i),
      .mont_cmd_o      (mont_cmd_o),
      .malu_cmd_valid_o(malu_cmd_valid_o),
      .malu_cmd_ready_i(malu_cmd_ready_i),
      .malu_cmd_o      (malu_cmd_o),
      .svc_valid_req_o (svc_valid_o),
      .svc_ready_i     (svc_ready_i),
      .svc_req_o       (svc_req_o)
  );

  // ===========================================================================
  // Scoreboard and check flags
  // ===========================================================================

  pri_ecc_board u_board (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .clear_i            (halt_i || (state_q == ES_IDLE)),
      .start_i            ((state_q == ES_IDLE) && start_i),
      .owner_map_i        (owner_map_i),
      .instr_i            (ir_q),
      .dest_i             (dest),
      .src_a_i            (src_a),
      .src_b_i            (src_b),
      .exchange_i         (renamed && rename_bit),
      .renamed_i          (renamed),
      .instr_tag_i        (instr_tag),
      .step_tag_i         (step_tag_q),
      .issue_mont_i       (issue_mont),
      .issue_slot_i       (issue_slot),
      .issue_alu_i        (issue_alu),
      .issue_svc_i        (issue_svc),
      .mont_done_i        (mont_done_i),
      .mont_accept_i      (mont_cmd_valid_o && mont_cmd_ready_i),
      .mont_accept_slot_i (mont_cmd_o.slot),
      .mont_place_busy_i  (mont_place_busy_i),
      .mont_read_pending_i(mont_read_pending_i),
      .mont_chain_i       (mont_chain_i),
      .chained_a_o        (chained_a),
      .chained_b_o        (chained_b),
      .tag_a_o            (tag_a),
      .tag_b_o            (tag_b),
      .seq_o              (mont_seq),
      .malu_done_i        (malu_done_i),
      .svc_done_i         (svc_done_i),
      .hazard_o           (hazard),
      .stale_busy_o       (stale_busy),
      .slot_owned_o       (slot_owned),
      .slot_free_o        (slot_free),
      .free_slot_o        (free_slot),
      .slot_busy_o        (slot_busy_q),
      .alu_count_o        (alu_count_q),
      .alu_count_d_o      (alu_count_d),
      .svc_busy_o         (svc_busy_q),
      .svc_busy_d_o       (svc_busy_d),
      .svc_status_o       (svc_status_q),
      .zero_o             (zero_q),
      .less_o             (less_q),
      .equal_o            (equal_q),
      .range_checked_o    (range_checked_q),
      .range_ok_o         (range_ok_q),
      .verify_checked_o   (verify_checked_q),
      .verify_ok_o        (verify_ok),
      .release_status_o   (release_status),
      .state_chk_o        (slots_state_chk_o)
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

  logic [ShamirStateW-1:0] shamir_state;
  logic [ShamirStateW-1:0] shamir_state_d;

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

  logic [StateBits-1:0] state_bits_q;
  logic [StateBits-1:0] state_bits_d;

  assign ladder_bit_d = scalar_clear ? 1'b0 : (take_bit ? scalar_bit : ladder_bit_q);
  assign prev_bit_d = scalar_clear ? 1'b0 : (take_bit ? ladder_bit_q : prev_bit_q);
  assign step_tag_d = !scalar_clear && (step_tag_q ^ take_bit);

  assign state_bits_q = {
    state_q,
    sign_job_q,
    entry_addr_q,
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
    scalar_op,
    blind_req_o
  };
  assign state_bits_d = {
    state_d,
    ((start_i && (state_q == ES_IDLE)) ? (entry_i == EP_ECDSA_SIGN) : sign_job_q),
    ((start_i && (state_q == ES_IDLE)) ? entry_addr : entry_addr_q),
    (load_ir ? fetch_addr : ir_addr_q),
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
    scalar_op_d,
    scalar_req_d
  };

  // The blind port's command leaves reset as UO_READ
  localparam logic [StateBits-1:0] StateReset = StateBits'({UO_READ, blind_req_t'('0)});

  pri_ecc_copy #(
      .Bits      (StateBits),
      .ResetValue(StateReset)
  ) u_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(state_bits_q),
      .next_i (state_bits_d),
      .chk_o  (state_chk_o)
  );

  // Program, next-address decode, return stack and job registers
  // Stack entries above the pointer are masked, because the stack has no
  // reset and a dead entry is never read.
  logic                        job_load;
  rom_addr_t                   stack_live     [StackDepth];
  rom_addr_t                   stack_live_d   [StackDepth];
  logic      [ProgramBits-1:0] program_bits_q;
  logic      [ProgramBits-1:0] program_bits_d;

  assign job_load = start_i && (state_q == ES_IDLE);

  always_comb begin
    for (int unsigned entry = 0; entry < StackDepth; entry++) begin
      stack_live[entry]   = (StackPtrW'(entry) < sp_q) ? stack_q[entry] : '0;
      stack_live_d[entry] = '0;
      if (StackPtrW'(entry) < sp_d) begin
        stack_live_d[entry] = (push && (sp_q[StackIndexW-1:0] == StackIndexW'(entry))) ?
            ir_addr_q + rom_addr_t'(1) : stack_q[entry];
      end
    end
  end

  assign program_bits_q = {
    ir_q,
    seq_addr_q,
    top_q,
    flow_q,
    stack_live[3],
    stack_live[2],
    stack_live[1],
    stack_live[0],
    curve_q,
    words_q,
    window_q,
    info_q
  };
  assign program_bits_d = {
    (load_ir ? rom_instr : ir_q),
    seq_addr_d,
    top_d,
    flow_d,
    stack_live_d[3],
    stack_live_d[2],
    stack_live_d[1],
    stack_live_d[0],
    (job_load ? job_i.curve : curve_q),
    (job_load ? job_i.words : words_q),
    (job_load ? job_i.window : window_q),
    (job_load ? curve_info_i : info_q)
  };

  // The instruction register and the word count leave reset nonzero
  localparam logic [ProgramBits-1:0] ProgramReset = {
    u_nop(),
    rom_addr_t'(1),
    rom_addr_t'('0),
    flow_t'('0),
    {(StackDepth * RomAddrW) {1'b0}},
    CURVE_P256,
    word_count_t'(MinWords),
    1'b0,
    curve_info_t'('0)
  };

  pri_ecc_copy #(
      .Bits      (ProgramBits),
      .FoldStaged(1'b1),
      .ResetValue(ProgramReset)
  ) u_program_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(program_bits_q),
      .next_i (program_bits_d),
      .chk_o  (program_state_chk_o)
  );

  // Double-scalar unit
  pri_ecc_copy #(
      .Bits(ShamirStateW)
  ) u_shamir_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(shamir_state),
      .next_i (shamir_state_d),
      .chk_o  (shamir_state_chk_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(start_when_idle, start_i |-> idle_o)
  `PRI_ASSERT(job_words_match, start_i && curve_info_i.known |-> job_i.words == curve_info_i.words)
  `PRI_ASSERT(stack_bounds, (state_q == ES_RUN) |-> sp_q <= StackPtrW'(StackDepth))
  `PRI_ASSERT(mont_done_expected,
              (state_q != ES_IDLE) |-> (mont_done_i & slot_owned & ~slot_busy_q) == '0)
  `PRI_ASSERT(owns_a_slot, (state_q == ES_RUN) |-> slot_owned != '0)
  `PRI_ASSERT(seq_addr_copy, seq_addr_q == ir_addr_q + rom_addr_t'(1))
  `PRI_ASSERT(flow_copy, (state_q == ES_RUN) |-> flow_q == flow_decode(ir_q.op, ir_q.cond))
  `PRI_ASSERT(top_copy, top_q == stack_live[sp_return[StackIndexW-1:0]])
  `PRI_ASSERT(flow_cleared, (state_q == ES_FETCH) |-> flow_q == '0)

endmodule
