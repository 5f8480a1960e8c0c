// =============================================================================
// pri_mexp_priv.sv : RSA_CRT and DH program sequencer
// =============================================================================

`include "pri_assert.svh"

module pri_mexp_priv
  import pri_pkg::*;
  import pri_mexp_pkg::*;
  import pri_mexp_prog_pkg::*;
(
    input logic clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic          start_i,
    input  job_t          job_i,
    output compute_done_t done_o,
    input  logic          halt_i,
    output logic          idle_o,

    output logic             mont_cmd_valid_o,
    output logic             mont_cmd_claim_o,
    input  logic             mont_cmd_ready_i,
    output mont_cmd_t        mont_cmd_o,
    input  logic       [3:0] mont_done_i,
    input  logic             mont_place_busy_i,
    input  chain_seq_t       mont_seq_i,

    output logic       malu_cmd_valid_o,
    output logic       malu_cmd_claim_o,
    input  logic       malu_cmd_ready_i,
    output malu_cmd_t  malu_cmd_o,
    input  malu_done_t malu_done_i,

    output logic        blind_valid_o,
    input  logic        blind_ready_i,
    output blind_req_t  blind_req_o,
    input  blind_done_t blind_done_i,

    output logic              ladder_start_o,
    output logic        [1:0] ladder_enable_o,
    output ladder_cfg_t [1:0] ladder_cfg_o,
    input  logic              ladder_done_i,

    output logic [StateChkW-1:0] state_o,
    output logic [StateChkW-1:0] state_n_o
);

  typedef enum logic [2:0] {
    PS_IDLE   = 3'd0,
    PS_SETUP  = 3'd1,
    PS_LAYOUT = 3'd2,
    PS_FETCH  = 3'd3,
    PS_DECODE = 3'd4,
    PS_ISSUE  = 3'd5,
    PS_WAIT   = 3'd6,
    PS_DONE   = 3'd7
  } priv_state_e;

  typedef logic [WindowAddrW-1:0] offset_t;
  typedef logic [ProgCounterW-1:0] pc_t;

  // ===========================================================================
  // Job sizes
  // ===========================================================================

  logic        is_dh_q;
  size_bits_t  size_bits_q;
  logic        window_q;
  word_count_t words_n_q;
  word_count_t words_p_q;
  offset_t     pad_n_q;
  offset_t     pad_p_q;
  offset_t     pad_e_q;
  logic        dual_q;
  logic        delta_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      is_dh_q     <= (job_i.opcode == OP_DH);
      size_bits_q <= job_i.size_bits;
      window_q    <= job_i.window;
    end
  end

  // Sizes one cycle after start, offsets one cycle later
  always_ff @(posedge clk_i) begin
    words_n_q <= words_of(size_bits_q);
    words_p_q <= prime_words_of(size_bits_q);
    pad_n_q <= offset_t'(pad4(words_of(size_bits_q)));
    pad_p_q <= offset_t'(pad4(prime_words_of(size_bits_q)));
    pad_e_q <= is_dh_q ? offset_t'(pad4(
        words_of(size_bits_q) + word_count_t'(2)
    )) : offset_t'(pad4(
        prime_words_of(size_bits_q) + word_count_t'(2)
    ));
    dual_q <= !is_dh_q && (prime_words_of(size_bits_q) <= word_count_t'(DualMaxWords));
    delta_q <= (prime_words_of(size_bits_q) << 1) != words_of(size_bits_q);
  end

  // ===========================================================================
  // Sequencer registers
  // ===========================================================================

  priv_state_e                      state_q;
  priv_state_e                      state_d;
  pc_t                              pc_q;
  pc_t                              pc_d;
  prog_step_t                       step_q;
  size_bits_t                       repeat_q;
  size_bits_t                       repeat_d;
  logic                             alternate_q;
  logic                             alternate_d;
  logic        [               3:1] pending_q;
  logic        [               3:0] pending_d;
  logic                             wait_alu_q;
  logic                             wait_alu_d;
  status_e                          status_q;
  status_e                          status_d;
  logic                             zero_q;
  logic                             zero_d;
  logic                             even_q;
  logic                             even_d;
  logic                             length_q;
  logic                             length_d;
  logic                             range_in_q;
  logic                             range_in_d;
  logic                             exponent_q;
  logic                             exponent_d;
  logic                             verify_ok_q;
  logic                             verify_ok_d;
  logic                             range_ok_q;
  logic                             range_ok_d;
  logic                             blind_busy_q;
  logic                             blind_busy_d;

  // ===========================================================================
  // Region addresses and step command
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // Registered in the address unit. The outputs read only the ladder and
  // verify regions.
  opmem_addr_t [NumProgRegions-1:0] region_q;
  /* verilator lint_on UNUSEDSIGNAL */
  prog_step_t                       step;
  logic                             cond_true;
  malu_cmd_t                        alu_cmd;
  mont_cmd_t                        mul_cmd;
  blind_req_t                       blind_req;
  logic        [               3:0] mul_targets;
  logic                             build;
  logic                             build_alternate;

  assign step = is_dh_q ? dh_step(pc_q) : crt_step(pc_q);

  pri_mexp_priv_addr u_addr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (state_q == PS_LAYOUT),
      .window_i     (window_q),
      .is_dh_i      (is_dh_q),
      .pad_n_i      (pad_n_q),
      .pad_p_i      (pad_p_q),
      .pad_e_i      (pad_e_q),
      .step_i       (step_q),
      .alternate_i  (build_alternate),
      .size_bits_i  (size_bits_q),
      .words_n_i    (words_n_q),
      .words_p_i    (words_p_q),
      .dual_i       (dual_q),
      .delta_i      (delta_q),
      .region_o     (region_q),
      .cond_true_o  (cond_true),
      .alu_cmd_o    (alu_cmd),
      .mul_cmd_o    (mul_cmd),
      .mul_targets_o(mul_targets),
      .blind_req_o  (blind_req)
  );

  // ===========================================================================
  // Command registers
  // ===========================================================================

  malu_cmd_t        malu_cmd_q;
  mont_cmd_t        mont_cmd_q;
  blind_req_t       blind_req_q;
  logic             malu_valid_q;
  logic             malu_valid_d;
  logic             mont_valid_q;
  logic             mont_valid_d;
  logic             blind_valid_q;
  logic             blind_valid_d;
  logic             ladder_start_q;
  logic             ladder_start_d;
  logic       [3:0] pending_load_q;  // done pulses a load waits for
  logic             issue;
  logic             accepted;
  logic             unit_done;

  assign accepted = (malu_cmd_valid_o && malu_cmd_ready_i) ||
                    (mont_cmd_valid_o && mont_cmd_ready_i) || (blind_valid_o && blind_ready_i);

  // The command registers follow the step while no command is offered, so
  // they load from registers only and the issue decision, which reads the
  // done inputs, never reaches their data. A repeat is built with the
  // alternation it will issue with.
  assign build = (state_q == PS_DECODE) || (state_q == PS_WAIT);
  assign build_alternate = (state_q == PS_WAIT) && (step_q.repeat_mode == RP_SQUARE) &&
      !alternate_q;

  // A repeated squaring after the first takes its operand from the store
  // of the squaring before it on the slot
  logic       build_chain;
  mont_cmd_t  chained_cmd;
  chain_tag_t chain_tag;
  chain_seq_t last_seq_q;

  assign build_chain = (state_q == PS_WAIT) && (step_q.repeat_mode == RP_SQUARE);
  assign chain_tag   = '{owner: OWN_MEXP, producer: CP_SLOT0, seq: last_seq_q};

  always_comb begin
    chained_cmd = mul_cmd;
    if (build_chain) begin
      chained_cmd.src_a.chain     = 1'b1;
      chained_cmd.src_a.candidate = {chain_tag, chain_tag};
      chained_cmd.src_b           = chained_cmd.src_a;
      chained_cmd.src_b.addr      = mul_cmd.src_b.addr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (build) begin
      malu_cmd_q     <= alu_cmd;
      mont_cmd_q     <= chained_cmd;
      blind_req_q    <= blind_req;
      pending_load_q <= mul_targets;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  logic    flagged;
  status_e flag_status;

  always_comb begin
    flagged     = zero_q || even_q || length_q || range_in_q || exponent_q;
    flag_status = ST_OK;
    if (zero_q) flag_status = ST_ZERO_MODULUS;
    else if (even_q) flag_status = ST_EVEN_MODULUS;
    else if (length_q) flag_status = ST_MODULUS_LENGTH;
    else if (range_in_q) flag_status = ST_OPERAND_RANGE;
    else if (exponent_q) flag_status = ST_ZERO_EXPONENT;
  end

  // ===========================================================================
  // Done pulses owed
  // ===========================================================================

  // Every slot owes at most one done pulse, except slot 0, where chained
  // squarings leave up to two products behind the running one, so slot 0
  // keeps a count. A squaring chained on the one before is offered once
  // that one has launched and every product before it is written back.
  logic [1:0] owed0_q;
  logic [1:0] owed0_d;
  logic       taken_q;
  logic       mont_take;
  logic       slot0_done;
  logic       chain_go;

  assign mont_take  = mont_cmd_valid_o && mont_cmd_ready_i;
  assign slot0_done = mont_done_i[0] && (owed0_q != '0);
  assign chain_go   = !taken_q && !mont_place_busy_i && (owed0_q <= 2'd1);

  always_comb begin
    owed0_d        = owed0_q + 2'(mont_take && pending_load_q[0]) - 2'(slot0_done);
    pending_d[0]   = (owed0_d != '0);
    pending_d[3:1] = pending_q[3:1] & ~mont_done_i[3:1];
    if (mont_take) pending_d[3:1] = pending_d[3:1] | pending_load_q[3:1];
    if (halt_i || (state_q == PS_IDLE)) begin
      owed0_d   = '0;
      pending_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed0_q <= '0;
      taken_q <= 1'b0;
    end else begin
      owed0_q <= owed0_d;
      taken_q <= mont_take && !halt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mont_take && (mont_cmd_q.op == MC_MUL)) last_seq_q <= mont_seq_i;
  end

  assign unit_done = wait_alu_q ? malu_done_i.valid : (pending_d == '0);

  always_comb begin
    state_d        = state_q;
    pc_d           = pc_q;
    repeat_d       = repeat_q;
    alternate_d    = alternate_q;
    wait_alu_d     = wait_alu_q;
    status_d       = status_q;
    zero_d         = zero_q;
    even_d         = even_q;
    length_d       = length_q;
    range_in_d     = range_in_q;
    exponent_d     = exponent_q;
    verify_ok_d    = verify_ok_q;
    range_ok_d     = range_ok_q;
    blind_busy_d   = blind_busy_q && !blind_done_i.valid;
    issue          = 1'b0;
    malu_valid_d   = malu_valid_q && !malu_cmd_ready_i;
    mont_valid_d   = mont_valid_q && !mont_cmd_ready_i;
    blind_valid_d  = blind_valid_q && !blind_ready_i;
    ladder_start_d = 1'b0;

    // Only the state reads the start, so the job's opcode decode stays off
    // the other registers
    unique case (state_q)
      PS_IDLE: begin
        pc_d        = '0;
        status_d    = ST_OK;
        zero_d      = 1'b0;
        even_d      = 1'b0;
        length_d    = 1'b0;
        range_in_d  = 1'b0;
        exponent_d  = 1'b0;
        verify_ok_d = 1'b0;
        range_ok_d  = 1'b0;
        if (start_i) state_d = PS_SETUP;
      end
      PS_SETUP:  state_d = PS_LAYOUT;
      PS_LAYOUT: state_d = PS_FETCH;
      PS_FETCH:  state_d = PS_DECODE;
      PS_DECODE: begin
        alternate_d = 1'b0;
        unique case (step_q.repeat_mode)
          RP_DOUBLE: begin
            repeat_d = size_bits_t'({words_n_q, 6'd0}) + size_bits_t'(words_n_q) - size_bits_q;
          end
          RP_SQUARE: repeat_d = size_bits_t'(5);
          default:   repeat_d = '0;
        endcase
        if (!cond_true) begin
          pc_d    = pc_q + pc_t'(1);
          state_d = PS_FETCH;
        end else begin
          unique case (step_q.kind)
            SK_CHECK: begin
              pc_d    = pc_q + pc_t'(1);
              state_d = PS_FETCH;
              if (flagged) begin
                status_d = flag_status;
                state_d  = PS_DONE;
              end
            end
            SK_END:  state_d = PS_DONE;
            SK_SYNC: state_d = PS_WAIT;
            SK_LADDER: begin
              ladder_start_d = 1'b1;
              wait_alu_d     = 1'b0;
              state_d        = PS_WAIT;
            end
            // Done pulses name only the slot, so an array step waits in
            // decode until a posted command on its own slots is done
            default: begin
              if (!(step_q.kind inside {SK_MUL, SK_PAIR, SK_LOAD}) ||
                  ((pending_d & mul_targets) == '0)) begin
                issue   = 1'b1;
                state_d = PS_ISSUE;
              end
            end
          endcase
        end
      end
      // A posted load or blinding goes on once accepted. Later products
      // wait for the load through the slot, and SK_SYNC for the blinding.
      PS_ISSUE: begin
        if (accepted) begin
          state_d = PS_WAIT;
          if (step_q.posted) begin
            pc_d    = pc_q + pc_t'(1);
            state_d = PS_FETCH;
          end
        end
      end
      PS_WAIT: begin
        unique case (step_q.kind)
          SK_ALU: begin
            if (malu_done_i.valid) begin
              unique case (step_q.rule)
                FR_MODULUS: begin
                  zero_d = zero_q || malu_done_i.zero;
                  even_d = even_q || !malu_done_i.odd;
                end
                FR_BELOW_LEN: length_d = length_q || malu_done_i.less;
                FR_ABOVE_LEN: length_d = length_q || !malu_done_i.less;
                FR_RANGE_IN:  range_in_d = range_in_q || !malu_done_i.less;
                FR_EXPONENT:  exponent_d = exponent_q || malu_done_i.zero;
                FR_EQUAL:     verify_ok_d = malu_done_i.equal;
                FR_RANGE_OUT: range_ok_d = malu_done_i.less;
                default:      ;
              endcase
            end
          end
          SK_LADDER: if (ladder_done_i) state_d = PS_FETCH;
          SK_SYNC:   if (!blind_busy_d) state_d = PS_FETCH;
          default:   ;
        endcase

        if ((step_q.kind inside {SK_ALU, SK_MUL, SK_PAIR, SK_LOAD} && unit_done) ||
            (step_q.kind == SK_BLIND && blind_done_i.valid) ||
            (build_chain && (repeat_q != '0) && chain_go)) begin
          if (repeat_q != '0) begin
            repeat_d    = repeat_q - size_bits_t'(1);
            alternate_d = (step_q.repeat_mode == RP_SQUARE) && !alternate_q;
            issue       = 1'b1;
            state_d     = PS_ISSUE;
          end else begin
            state_d = PS_FETCH;
          end
        end
        if (state_d == PS_FETCH) begin
          pc_d = pc_q + pc_t'(1);
        end
      end
      PS_DONE:   state_d = PS_IDLE;
      default:   state_d = PS_IDLE;
    endcase

    // Issue raises the valid of the step's unit
    if (issue) begin
      malu_valid_d  = (step_q.kind == SK_ALU);
      mont_valid_d  = (step_q.kind inside {SK_MUL, SK_PAIR, SK_LOAD});
      blind_valid_d = (step_q.kind == SK_BLIND);
      wait_alu_d    = (step_q.kind == SK_ALU);
    end
    if (blind_valid_o && blind_ready_i && step_q.posted) begin
      blind_busy_d = 1'b1;
    end

    if (halt_i) begin
      state_d        = PS_IDLE;
      malu_valid_d   = 1'b0;
      mont_valid_d   = 1'b0;
      blind_valid_d  = 1'b0;
      ladder_start_d = 1'b0;
      blind_busy_d   = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PS_FETCH) step_q <= step;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= PS_IDLE;
      pc_q           <= '0;
      repeat_q       <= '0;
      alternate_q    <= 1'b0;
      pending_q      <= '0;
      wait_alu_q     <= 1'b0;
      status_q       <= ST_OK;
      zero_q         <= 1'b0;
      even_q         <= 1'b0;
      length_q       <= 1'b0;
      range_in_q     <= 1'b0;
      exponent_q     <= 1'b0;
      verify_ok_q    <= 1'b0;
      range_ok_q     <= 1'b0;
      blind_busy_q   <= 1'b0;
      malu_valid_q   <= 1'b0;
      mont_valid_q   <= 1'b0;
      blind_valid_q  <= 1'b0;
      ladder_start_q <= 1'b0;
    end else begin
      state_q        <= state_d;
      pc_q           <= pc_d;
      repeat_q       <= repeat_d;
      alternate_q    <= alternate_d;
      pending_q      <= pending_d[3:1];
      wait_alu_q     <= wait_alu_d;
      status_q       <= status_d;
      zero_q         <= zero_d;
      even_q         <= even_d;
      length_q       <= length_d;
      range_in_q     <= range_in_d;
      exponent_q     <= exponent_d;
      verify_ok_q    <= verify_ok_d;
      range_ok_q     <= range_ok_d;
      blind_busy_q   <= blind_busy_d;
      malu_valid_q   <= malu_valid_d;
      mont_valid_q   <= mont_valid_d;
      blind_valid_q  <= blind_valid_d;
      ladder_start_q <= ladder_start_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // The claim selects every command field in the merge with the public
  // sequencer, so it comes from a copy of the valid, which keeps those loads
  // off the valid's path into the ALU
  (* keep *) logic malu_claim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) malu_claim_q <= 1'b0;
    else malu_claim_q <= malu_valid_d;
  end

  assign malu_cmd_valid_o = malu_valid_q && !halt_i;
  assign malu_cmd_claim_o = malu_claim_q;
  assign malu_cmd_o = malu_cmd_q;
  assign mont_cmd_valid_o = mont_valid_q && !halt_i;
  assign mont_cmd_claim_o = mont_valid_q;
  assign mont_cmd_o = mont_cmd_q;
  assign blind_valid_o = blind_valid_q && !halt_i;
  assign blind_req_o = blind_req_q;

  assign ladder_start_o = ladder_start_q;
  assign ladder_enable_o = (step_q.ladders inside {LD_FIRST, LD_VERIFY}) ? 2'b01 :
                           (step_q.ladders == LD_SECOND) ? 2'b10 : 2'b11;

  // Secret ladders run 64 s + 65 steps from bit 0 of word s + 1, the
  // verify 64 steps from bit 63 of e
  always_comb begin
    ladder_cfg_o = '0;
    ladder_cfg_o[0].exponent = region_q[PR_DPB];
    ladder_cfg_o[0].regs = {region_q[PR_LP3], region_q[PR_LP2], region_q[PR_LP1], region_q[PR_LP0]};
    ladder_cfg_o[0].words = is_dh_q ? words_n_q : words_p_q;
    ladder_cfg_o[0].context1 = 1'b0;
    ladder_cfg_o[0].mod_id = ModIdP;
    ladder_cfg_o[0].top_word = ladder_cfg_o[0].words + word_count_t'(1);
    ladder_cfg_o[0].top_bit = '0;
    ladder_cfg_o[0].steps = size_bits_t'({ladder_cfg_o[0].words, 6'd0}) + size_bits_t'(65);
    if (step_q.ladders == LD_VERIFY) begin
      ladder_cfg_o[0].exponent = region_q[PR_KE];
      ladder_cfg_o[0].regs = {region_q[PR_T3], region_q[PR_T2], region_q[PR_T1], region_q[PR_T0]};
      ladder_cfg_o[0].words = words_n_q;
      ladder_cfg_o[0].mod_id = ModIdN;
      ladder_cfg_o[0].top_word = '0;
      ladder_cfg_o[0].top_bit = 6'(WordW - 1);
      ladder_cfg_o[0].steps = size_bits_t'(VerifySteps);
    end
    ladder_cfg_o[1].exponent = region_q[PR_DQB];
    ladder_cfg_o[1].regs = {region_q[PR_LQ3], region_q[PR_LQ2], region_q[PR_LQ1], region_q[PR_LQ0]};
    ladder_cfg_o[1].words = words_p_q;
    ladder_cfg_o[1].context1 = dual_q;
    ladder_cfg_o[1].mod_id = ModIdQ;
    ladder_cfg_o[1].top_word = words_p_q + word_count_t'(1);
    ladder_cfg_o[1].top_bit = '0;
    ladder_cfg_o[1].steps = size_bits_t'({words_p_q, 6'd0}) + size_bits_t'(65);
  end

  always_comb begin
    done_o                = '0;
    done_o.valid          = (state_q == PS_DONE) && !halt_i;
    done_o.status         = status_q;
    done_o.range_checked  = (status_q == ST_OK);
    done_o.range_ok       = (status_q == ST_OK) && range_ok_q;
    done_o.verify_checked = (status_q == ST_OK);
    done_o.verify_ok      = (status_q == ST_OK) && verify_ok_q;
  end

  assign idle_o = (state_q == PS_IDLE);

  // Fields of the job and of the blinding result that the programs do not
  // need
  logic unused_inputs;
  assign unused_inputs = ^{job_i.ring, job_i.index, job_i.tag, job_i.curve, job_i.slot,
                           job_i.words, job_i.width, job_i.in0_bits, job_i.in1_bits,
                           job_i.in2_bits, blind_done_i.data};

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  // The state is wider than the copy port, so its top bits are folded onto
  // the low ones, the complement side with the top bits inverted back
  localparam int unsigned PrivStateW = 35;

  logic [PrivStateW-1:0] state_value_q;
  logic [PrivStateW-1:0] state_value_d;
  (* keep *)logic [PrivStateW-1:0] state_copy_n_q;

  assign state_value_q = {
    malu_claim_q,
    state_q,
    pc_q,
    pending_q[3:1],
    owed0_q,
    taken_q,
    wait_alu_q,
    alternate_q,
    zero_q,
    even_q,
    length_q,
    range_in_q,
    exponent_q,
    verify_ok_q,
    range_ok_q,
    blind_busy_q,
    malu_valid_q,
    mont_valid_q,
    blind_valid_q,
    ladder_start_q,
    status_q[3:0]
  };
  assign state_value_d = {
    malu_valid_d,
    state_d,
    pc_d,
    pending_d[3:1],
    owed0_d,
    mont_take && !halt_i,
    wait_alu_d,
    alternate_d,
    zero_d,
    even_d,
    length_d,
    range_in_d,
    exponent_d,
    verify_ok_d,
    range_ok_d,
    blind_busy_d,
    malu_valid_d,
    mont_valid_d,
    blind_valid_d,
    ladder_start_d,
    status_d[3:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_copy_n_q <= '1;
    end else begin
      state_copy_n_q <= ~state_value_d;
    end
  end

  logic [PrivStateW-StateChkW-1:0] state_top;
  logic [PrivStateW-StateChkW-1:0] state_top_n;

  assign state_top   = state_value_q[PrivStateW-1:StateChkW];
  assign state_top_n = ~state_copy_n_q[PrivStateW-1:StateChkW];
  assign state_o     = state_value_q[StateChkW-1:0] ^ StateChkW'(state_top);
  assign state_n_o   = state_copy_n_q[StateChkW-1:0] ^ StateChkW'(state_top_n);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(priv_malu, malu_cmd_valid_o, malu_cmd_ready_i, malu_cmd_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT_HANDSHAKE(priv_mont, mont_cmd_valid_o, mont_cmd_ready_i, mont_cmd_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT_HANDSHAKE(priv_blind, blind_valid_o, blind_ready_i, blind_req_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT(priv_start_idle, start_i |-> idle_o)
  `PRI_ASSERT(priv_one_blinding,
              blind_valid_o && blind_ready_i |-> !blind_busy_q || blind_done_i.valid)
  `PRI_ASSERT(priv_one_unit, $onehot0({malu_cmd_valid_o, mont_cmd_valid_o, blind_valid_o}))
  `PRI_ASSERT(
      priv_mul_aligned,
      mont_cmd_valid_o |-> (mont_cmd_o.src_a.addr[1:0] == '0) && (mont_cmd_o.src_b.addr[1:0] == '0) && (mont_cmd_o.dest_a[1:0] == '0))
  `PRI_ASSERT(priv_window, mont_cmd_valid_o |-> (mont_cmd_o.src_a.addr[OpmemAddrW-1] == window_q))
  `PRI_ASSERT(priv_state_copy, state_copy_n_q == ~state_value_q)
  `PRI_ASSERT(priv_claim_copy, malu_claim_q == malu_valid_q)
  `PRI_ASSERT(priv_owed_fits, mont_take && pending_load_q[0] |-> (owed0_q != 2'd3))
  `PRI_ASSERT(
      priv_chain_slot_zero,
      mont_cmd_valid_o && mont_cmd_o.src_a.chain |-> (mont_cmd_o.slot == 2'd0) && (owed0_q <= 2'd1))

endmodule
