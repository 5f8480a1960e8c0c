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
    output curve_e              curve_o,
    input  curve_info_t         curve_info_i,
    output exp_index_t          exp_index_o,
    input  logic                exp_bit_i,
    output state_chk_t          state_chk_o
);

  `include "pri_assert.svh"

  // ===========================================================================
  // Local types
  // ===========================================================================

  localparam int unsigned StateBits = 30;
  localparam int unsigned NumMontSlots = 4;

  typedef enum logic [1:0] {
    ES_IDLE = 2'd0,
    ES_RUN  = 2'd1,
    ES_DONE = 2'd2
  } engine_state_e;

  typedef struct packed {
    reg_mask_t reads;
    reg_mask_t writes;
    logic      flags;   // MA_CMP or MA_ZERO
    logic      range;
  } alu_entry_t;

  typedef logic [$clog2(AluSlots)-1:0] alu_ptr_t;

  // ===========================================================================
  // Job registers
  // ===========================================================================

  engine_state_e state_q;
  engine_state_e state_d;
  curve_e        curve_q;
  word_count_t   words_q;
  curve_info_t   info_q;
  opmem_addr_t   reg_addr_q[EccRegs];

  always_ff @(posedge clk_i) begin
    if (start_i && (state_q == ES_IDLE)) begin
      curve_q <= job_i.curve;
      words_q <= job_i.words;
      info_q  <= curve_info_i;
      for (int unsigned index = 0; index < EccRegs; index++) begin
        reg_addr_q[index] <= region_base(job_i.window, index, job_i.words);
      end
    end
  end

  // The table is read with the job's curve in the start cycle
  assign curve_o = (state_q == ES_IDLE) ? job_i.curve : curve_q;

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
  // Operand masks
  // ===========================================================================

  reg_mask_t read_mask;
  reg_mask_t write_mask;
  logic      alu_flags;

  function automatic reg_mask_t onehot(ecc_reg_t index);
    return reg_mask_t'(1) << index;
  endfunction

  always_comb begin
    read_mask  = '0;
    write_mask = '0;
    alu_flags  = 1'b0;
    unique case (ir_q.op)
      UO_MUL: begin
        read_mask  = onehot(ir_q.src_a) | onehot(ir_q.src_b);
        write_mask = onehot(ir_q.dest);
      end
      UO_MODL: begin
        read_mask = onehot(ir_q.src_a);
      end
      UO_ALU: begin
        unique case (ir_q.alu_op)
          MA_LOAD_MOD, MA_ZERO: read_mask = onehot(ir_q.src_a);
          MA_CMP:               read_mask = onehot(ir_q.src_a) | onehot(ir_q.src_b);
          MA_ADD, MA_SUB, MA_SELECT: begin
            read_mask  = onehot(ir_q.src_a) | onehot(ir_q.src_b);
            write_mask = onehot(ir_q.dest);
          end
          MA_ADD_SUB, MA_SUB_SUB: begin
            read_mask  = onehot(ir_q.src_a) | onehot(ir_q.src_b) | onehot(ir_q.src_c);
            write_mask = onehot(ir_q.dest);
          end
          MA_HALVE, MA_COPY: begin
            read_mask  = onehot(ir_q.src_a);
            write_mask = onehot(ir_q.dest);
          end
          MA_IMM:               write_mask = onehot(ir_q.dest);
          default: begin
            read_mask  = '0;
            write_mask = '0;
          end
        endcase
        alu_flags = (ir_q.alu_op == MA_CMP) || (ir_q.alu_op == MA_ZERO);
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
  end

  assign hazard = |(read_mask & busy_writes) || |(write_mask & (busy_writes | busy_reads));

  always_comb begin
    free_slot = '0;
    for (int slot = NumMontSlots - 1; slot >= 0; slot--) begin
      slot_owned[slot] = (owner_map_i[slot] == OWN_ECC);
      slot_free[slot]  = slot_owned[slot] && slot_loaded_q[slot] && !slot_busy_q[slot];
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
  assign drained   = !mont_valid_q && !malu_valid_q && (slot_busy_q == '0) && (alu_count_q == '0);

  // ===========================================================================
  // Control flow
  // ===========================================================================

  logic                       zero_q;
  logic                       less_q;
  logic                       equal_q;
  logic                       range_checked_q;
  logic                       range_ok_q;
  status_e                    status_q;
  status_e                    status_d;
  exp_index_t                 counter_q;
  exp_index_t                 counter_d;
  rom_addr_t                  stack_q         [StackDepth];
  logic       [StackPtrW-1:0] sp_q;
  logic       [StackPtrW-1:0] sp_d;
  logic                       push;

  logic                       issue_mont;
  logic                       issue_alu;
  logic       [          1:0] issue_slot;
  logic                       condition;

  always_comb begin
    unique case (ir_q.cond)
      CD_ZERO:      condition = zero_q;
      CD_NONZERO:   condition = !zero_q;
      CD_LESS:      condition = less_q;
      CD_NOT_LESS:  condition = !less_q;
      CD_EQUAL:     condition = equal_q;
      CD_NOT_EQUAL: condition = !equal_q;
      CD_A_MINUS3:  condition = info_q.a_minus3;
      default:      condition = 1'b0;
    endcase
  end

  always_comb begin
    state_d    = state_q;
    status_d   = status_q;
    counter_d  = counter_q;
    sp_d       = sp_q;
    push       = 1'b0;
    advance    = 1'b0;
    next_addr  = ir_addr_q + rom_addr_t'(1);
    issue_mont = 1'b0;
    issue_alu  = 1'b0;
    issue_slot = free_slot;

    unique case (state_q)
      ES_IDLE: begin
        if (start_i) begin
          status_d  = ST_OK;
          sp_d      = '0;
          counter_d = '0;
          if (curve_info_i.known && curve_info_i.weierstrass) begin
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
            if (drained || (ir_q.cond == CD_A_MINUS3)) begin
              advance = 1'b1;
              if (condition) begin
                next_addr = ir_q.target;
              end
            end
          end
          UO_SETC: begin
            advance   = 1'b1;
            counter_d = info_q.exp_top;
          end
          UO_LOOP: begin
            advance = 1'b1;
            if (counter_q != '0) begin
              counter_d = counter_q - exp_index_t'(1);
              next_addr = ir_q.target;
            end
          end
          UO_END: begin
            if (drained) begin
              status_d = ir_q.status;
              state_d  = ES_DONE;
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
      state_d    = ES_IDLE;
      advance    = 1'b0;
      issue_mont = 1'b0;
      issue_alu  = 1'b0;
      push       = 1'b0;
      sp_d       = '0;
      counter_d  = '0;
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
  // Commands
  // ===========================================================================

  mont_cmd_t mont_cmd_q;
  mont_cmd_t mont_cmd;
  malu_cmd_t malu_cmd_q;
  malu_cmd_t malu_cmd;

  assign exp_index_o = counter_q;

  always_comb begin
    mont_cmd             = '0;
    mont_cmd.op          = (ir_q.op == UO_MODL) ? MC_MOD_LOAD : MC_MUL;
    mont_cmd.owner       = OWN_ECC;
    mont_cmd.slot        = issue_slot;
    mont_cmd.mod_id      = EccModId;
    mont_cmd.both_halves = 1'b0;
    mont_cmd.words       = words_q;
    mont_cmd.src_a.addr  = reg_addr_q[ir_q.src_a];
    mont_cmd.src_b.addr  = reg_addr_q[ir_q.src_b];
    mont_cmd.dest_a      = reg_addr_q[ir_q.dest];
  end

  always_comb begin
    malu_cmd             = '0;
    malu_cmd.op          = ir_q.alu_op;
    malu_cmd.mod_context = EccAluContext;
    malu_cmd.words       = words_q;
    malu_cmd.src_a       = reg_addr_q[ir_q.src_a];
    malu_cmd.src_b       = reg_addr_q[ir_q.src_b];
    malu_cmd.src_c       = reg_addr_q[ir_q.src_c];
    malu_cmd.dest        = reg_addr_q[ir_q.dest];
    malu_cmd.imm_index   = '0;
    malu_cmd.imm_value   = word_t'(ir_q.imm_one);
    unique case (ir_q.select)
      SL_ONE:  malu_cmd.select = 1'b1;
      SL_EXP:  malu_cmd.select = exp_bit_i;
      default: malu_cmd.select = 1'b0;
    endcase
  end

  always_comb begin
    mont_valid_d = (mont_valid_q && !mont_cmd_ready_i) || issue_mont;
    malu_valid_d = (malu_valid_q && !malu_cmd_ready_i) || issue_alu;
    if (halt_i) begin
      mont_valid_d = 1'b0;
      malu_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mont_valid_q <= 1'b0;
      malu_valid_q <= 1'b0;
    end else begin
      mont_valid_q <= mont_valid_d;
      malu_valid_q <= malu_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_mont) begin
      mont_cmd_q <= mont_cmd;
    end
    if (issue_alu) begin
      malu_cmd_q <= malu_cmd;
    end
  end

  assign mont_cmd_valid_o = mont_valid_q && !halt_i;
  assign mont_cmd_o       = mont_cmd_q;
  assign malu_cmd_valid_o = malu_valid_q && !halt_i;
  assign malu_cmd_o       = malu_cmd_q;

  // ===========================================================================
  // Scoreboard update
  // ===========================================================================

  logic alu_pop;

  assign alu_pop = malu_done_i.valid && (alu_count_q != '0);

  always_comb begin
    slot_busy_d   = slot_busy_q & ~mont_done_i;
    slot_loaded_d = slot_loaded_q;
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
      end
    end
    if (halt_i || (state_q == ES_IDLE)) begin
      slot_busy_d   = '0;
      slot_loaded_d = '0;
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
      alu_head_q    <= '0;
      alu_tail_q    <= '0;
      alu_count_q   <= '0;
      alu_live_q    <= '0;
    end else begin
      slot_busy_q   <= slot_busy_d;
      slot_loaded_q <= slot_loaded_d;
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
    if (issue_alu) begin
      alu_entry_q[alu_tail_q] <= '{
          reads: read_mask,
          writes: write_mask,
          flags: alu_flags,
          range: ir_q.range
      };
    end
  end

  // ===========================================================================
  // Flags and range checks
  // ===========================================================================

  logic head_flags;
  logic head_range;

  assign head_flags = alu_entry_q[alu_head_q].flags;
  assign head_range = alu_entry_q[alu_head_q].range;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q          <= 1'b0;
      less_q          <= 1'b0;
      equal_q         <= 1'b0;
      range_checked_q <= 1'b0;
      range_ok_q      <= 1'b0;
    end else if ((state_q == ES_IDLE) && start_i) begin
      zero_q          <= 1'b0;
      less_q          <= 1'b0;
      equal_q         <= 1'b0;
      range_checked_q <= 1'b0;
      range_ok_q      <= 1'b1;
    end else if (alu_pop) begin
      if (head_flags) begin
        zero_q  <= malu_done_i.zero;
        less_q  <= malu_done_i.less;
        equal_q <= malu_done_i.equal;
      end
      if (head_range) begin
        range_checked_q <= 1'b1;
        range_ok_q      <= range_ok_q && malu_done_i.less;
      end
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  always_comb begin
    done_o               = '0;
    done_o.valid         = (state_q == ES_DONE) && !halt_i;
    done_o.status        = status_q;
    done_o.range_checked = range_checked_q;
    done_o.range_ok      = range_checked_q && range_ok_q;
  end

  assign idle_o        = (state_q == ES_IDLE);

  // Scalar digits join with the ladder programs
  assign scan_valid_o  = 1'b0;
  assign scan_req_o    = '0;
  assign token_ready_o = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{job_i.ring, job_i.index, job_i.tag, job_i.opcode, job_i.slot,
                           job_i.size_bits, job_i.width, job_i.in0_bits, job_i.in1_bits,
                           job_i.in2_bits, malu_done_i.odd, scan_ready_i, token_valid_i,
                           token_i, info_q.known, info_q.weierstrass, info_q.words};

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  logic [StateBits-1:0] state_bits_q;
  logic [StateBits-1:0] state_bits_d;
  (* keep *)logic [StateBits-1:0] state_copy_n_q;

  assign state_bits_q = {
    state_q, ir_addr_q, counter_q, sp_q, mont_valid_q, malu_valid_q, alu_count_q, status_q[1:0]
  };
  assign state_bits_d = {
    state_d,
    (((state_q == ES_IDLE) || advance) ? fetch_addr : ir_addr_q),
    counter_d,
    sp_d,
    mont_valid_d,
    malu_valid_d,
    alu_count_d,
    status_d[1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_copy_n_q <= '1;
    end else begin
      state_copy_n_q <= ~state_bits_d;
    end
  end

  assign state_chk_o.value   = {{(StateChkW - StateBits) {1'b0}}, state_bits_q};
  assign state_chk_o.value_n = {{(StateChkW - StateBits) {1'b1}}, state_copy_n_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(mont_handshake, mont_cmd_valid_o, mont_cmd_ready_i, mont_cmd_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT_HANDSHAKE(malu_handshake, malu_cmd_valid_o, malu_cmd_ready_i, malu_cmd_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT(start_when_idle, start_i |-> idle_o)
  `PRI_ASSERT(job_words_match, start_i && curve_info_i.known |-> job_i.words == curve_info_i.words)
  `PRI_ASSERT(stack_bounds, (state_q == ES_RUN) |-> sp_q <= StackPtrW'(StackDepth))
  `PRI_ASSERT(alu_done_expected, malu_done_i.valid && (state_q != ES_IDLE) |-> alu_count_q != '0)
  `PRI_ASSERT(mont_done_expected,
              (state_q != ES_IDLE) |-> (mont_done_i & slot_owned & ~slot_busy_q) == '0)
  `PRI_ASSERT(owns_a_slot, (state_q == ES_RUN) |-> slot_owned != '0)
  `PRI_ASSERT(issue_to_owned_slot, mont_cmd_valid_o |-> owner_map_i[mont_cmd_o.slot] == OWN_ECC)
  `PRI_ASSERT(
      no_product_in_place,
      mont_cmd_valid_o && (mont_cmd_o.op == MC_MUL) |-> (mont_cmd_o.dest_a != mont_cmd_o.src_a.addr) && (mont_cmd_o.dest_a != mont_cmd_o.src_b.addr))
  `PRI_ASSERT(alu_queue_count, $countones(alu_live_q) == int'(alu_count_q))
  `PRI_ASSERT(state_copy_matches, state_copy_n_q == ~state_bits_q)

endmodule
