// =============================================================================
// pri_mexp_seq.sv : public-exponent sequencer and inversion service
// =============================================================================

module pri_mexp_seq
  import pri_pkg::*;
  import pri_mexp_pkg::*;
(
    input  logic                          clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          start_i,
    input  job_t                          job_i,
    output compute_done_t                 done_o,
    input  logic                          halt_i,
    output logic                          idle_o,
    input  logic                          others_idle_i,
    input  logic                          svc_valid_i,
    output logic                          svc_ready_o,
    input  svc_req_t                      svc_req_i,
    output svc_done_t                     svc_done_o,
    output logic                          mont_cmd_valid_o,
    input  logic                          mont_cmd_ready_i,
    output mont_cmd_t                     mont_cmd_o,
    input  logic          [          3:0] mont_done_i,
    input  logic                          mont_place_busy_i,
    input  chain_seq_t                    mont_seq_i,
    output logic                          malu_cmd_valid_o,
    input  logic                          malu_cmd_ready_i,
    output malu_cmd_t                     malu_cmd_o,
    input  malu_done_t                    malu_done_i,
    output logic                          scan_valid_o,
    input  logic                          scan_ready_i,
    output scan_req_t                     scan_req_o,
    input  logic                          token_valid_i,
    output logic                          token_ready_o,
    input  scan_token_t                   token_i,
    output logic          [StateChkW-1:0] state_o,
    output logic          [StateChkW-1:0] state_n_o
);

  `include "pri_assert.svh"

  localparam int unsigned StateW = StateChkW;

  // ===========================================================================
  // Sequencer registers
  // ===========================================================================

  phase_e            phase_q;
  phase_e            phase_d;
  logic              prepare_q;
  logic              prepare_d;
  logic              wait_q;
  logic              wait_d;
  logic              scan_q;
  logic              scan_d;
  size_bits_t        count_q;
  size_bits_t        count_d;
  logic              first_q;
  logic              first_d;
  logic              last_q;
  logic              last_d;
  logic              multiply_q;
  logic              multiply_d;
  logic              acc_in_acc_q;
  logic              acc_in_acc_d;
  status_e           status_q;
  status_e           status_d;
  logic              range_ok_q;
  logic              range_ok_d;
  logic              last_valid_q;
  opmem_addr_t       last_dest_q;

  // Chained issue on the slot: products accepted whose done pulse is still
  // owed, a product taken in the cycle before, whether the accumulator is
  // the last product, and that product's sequence number
  logic        [1:0] owed_q;
  logic        [1:0] owed_d;
  logic              taken_q;
  logic              acc_chained_q;
  logic              acc_chained_d;
  chain_seq_t        last_seq_q;

  // Inversion service for the point sequencer. It reuses the MOD_EXP table
  // and token phases on slot 0 and never touches the ALU.
  logic              svc_take;
  logic              svc_q;
  logic              svc_d;

  assign svc_take = svc_valid_i && svc_ready_o;

  // The address registers may load in a halted cycle, since a halt leaves
  // the sequencer idle, so their enable skips the halt. Their enables take
  // a registered copy of the idle decode, which keeps the fan-out of the
  // phase decode off them.
  logic addr_idle_q;
  logic svc_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) addr_idle_q <= 1'b1;
    else addr_idle_q <= (phase_d == PH_IDLE);
  end

  assign svc_load = svc_valid_i && addr_idle_q && others_idle_i;

  // Two operand-memory ranges that do not overlap
  function automatic logic apart(opmem_addr_t first, opmem_addr_t second, opmem_addr_t first_words,
                                 opmem_addr_t second_words);
    return ({1'b0, first} + {1'b0, first_words} <= {1'b0, second}) ||
        ({1'b0, second} + {1'b0, second_words} <= {1'b0, first});
  endfunction

  // ===========================================================================
  // Addresses and commands
  // ===========================================================================

  unit_e             unit;
  logic              unit_done;
  logic              step_go;
  logic              chain_a;
  logic              chain_b;
  chain_tag_t        chain_tag;
  logic              token_take;
  opcode_e           opcode;
  word_count_t       words;
  size_bits_t        size_bits;
  size_bits_t        in0_bits;
  logic        [2:0] width;
  malu_cmd_t         malu_cmd_q;
  mont_cmd_t         mont_cmd_q;

  pri_mexp_addr u_addr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .track_job_i  (addr_idle_q),
      .job_i        (job_i),
      .load_svc_i   (svc_load),
      .svc_req_i    (svc_req_i),
      .phase_i      (phase_q),
      .prepare_i    (prepare_q),
      .wait_i       (wait_q),
      .step_done_i  (step_go),
      .count_i      (count_q),
      .first_i      (first_q),
      .acc_in_acc_i (acc_in_acc_q),
      .svc_i        (svc_q),
      .token_take_i (token_take),
      .token_digit_i(token_i.digit),
      .malu_done_i  (malu_done_i),
      .last_valid_i (last_valid_q),
      .last_dest_i  (last_dest_q),
      .chain_a_i    (chain_a),
      .chain_b_i    (chain_b),
      .chain_tag_i  (chain_tag),
      .unit_o       (unit),
      .malu_cmd_o   (malu_cmd_q),
      .mont_cmd_o   (mont_cmd_q),
      .scan_req_o   (scan_req_o),
      .opcode_o     (opcode),
      .words_o      (words),
      .size_bits_o  (size_bits),
      .in0_bits_o   (in0_bits),
      .width_o      (width)
  );

  // Command valids
  logic malu_valid_q;
  logic malu_valid_d;
  logic mont_valid_q;
  logic mont_valid_d;

  always_comb begin
    malu_valid_d = malu_valid_q && !malu_cmd_ready_i;
    mont_valid_d = mont_valid_q && !mont_cmd_ready_i;
    if (prepare_q) begin
      malu_valid_d = (unit == UNIT_ALU);
      mont_valid_d = (unit == UNIT_MONT);
    end
    if (halt_i) begin
      malu_valid_d = 1'b0;
      mont_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      malu_valid_q <= 1'b0;
      mont_valid_q <= 1'b0;
    end else begin
      malu_valid_q <= malu_valid_d;
      mont_valid_q <= mont_valid_d;
    end
  end

  logic pub_malu_valid;
  logic pub_mont_valid;

  assign pub_malu_valid   = malu_valid_q && !halt_i;
  assign pub_mont_valid   = mont_valid_q && !halt_i;
  assign malu_cmd_valid_o = pub_malu_valid;
  assign mont_cmd_valid_o = pub_mont_valid;
  assign malu_cmd_o       = malu_cmd_q;
  assign mont_cmd_o       = mont_cmd_q;

  // ===========================================================================
  // Chained products
  // ===========================================================================

  // A phase's array command is done when the last done pulse it owes
  // arrives. A product chained on the one before is offered as soon as
  // that one has launched and left the waiting place, and every earlier
  // product is written back, so a memory source written by the sequence is
  // always read after its write-back.
  logic [5:0] table_last;
  logic       mont_take;
  logic       product_take;
  logic       slot_done;
  logic       chain_go;
  logic       chain_next;

  assign table_last   = 6'((7'd1 << (width - 3'd1)) - 7'd1);
  assign mont_take    = pub_mont_valid && mont_cmd_ready_i;
  assign product_take = mont_take && (mont_cmd_q.op == MC_MUL);
  assign slot_done    = mont_done_i[MontSlot] && (owed_q != '0);
  assign unit_done    = (unit == UNIT_ALU) ? malu_done_i.valid : (slot_done && (owed_q == 2'd1));
  assign chain_go     = !taken_q && !mont_place_busy_i && (owed_q <= 2'd1);

  always_comb begin
    owed_d        = owed_q + 2'(mont_take) - 2'(slot_done);
    acc_chained_d = acc_chained_q;
    if (product_take) acc_chained_d = 1'b1;
    if (token_take && first_q) acc_chained_d = 1'b0;
    if (halt_i || (phase_q == PH_IDLE)) begin
      owed_d        = '0;
      acc_chained_d = 1'b0;
    end
  end

  // Phases whose next product names the one before
  always_comb begin
    unique case (phase_q)
      PH_TABLE_ENTER, PH_TABLE_SQUARE, PH_SQUARE, PH_MULTIPLY: chain_next = 1'b1;
      PH_TABLE_NEXT: chain_next = (count_q != size_bits_t'(table_last) - size_bits_t'(1));
      PH_SQUARE_R2: chain_next = (count_q != size_bits_t'(5));
      default: chain_next = 1'b0;
    endcase
  end

  assign step_go = chain_next ? chain_go : unit_done;

  // Chained sources of the phase's product. The first table entry and the
  // accumulator taken from the table come from operand memory.
  always_comb begin
    chain_a = 1'b0;
    chain_b = 1'b0;
    unique case (phase_q)
      PH_TABLE_SQUARE: begin
        chain_a = !svc_q;
        chain_b = !svc_q;
      end
      PH_TABLE_NEXT: begin
        chain_a = (count_q != '0);
        chain_b = (count_q == '0);
      end
      PH_SQUARE: begin
        chain_a = acc_chained_q;
        chain_b = acc_chained_q;
      end
      PH_MULTIPLY, PH_EXIT: chain_a = acc_chained_q;
      PH_SQUARE_R2: begin
        chain_a = (count_q != '0);
        chain_b = (count_q != '0);
      end
      default:              ;
    endcase
  end

  assign chain_tag = '{
          owner: OWN_MEXP,
          producer: chain_producer_e'({1'b0, MontSlot}),
          seq: last_seq_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q        <= '0;
      taken_q       <= 1'b0;
      acc_chained_q <= 1'b0;
    end else begin
      owed_q        <= owed_d;
      taken_q       <= mont_take && !halt_i;
      acc_chained_q <= acc_chained_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_take) last_seq_q <= mont_seq_i;
  end

  // Result forwarding
  // The array keeps the last product of the half, so an operand that is that
  // product is taken from there. Any ALU command may rewrite the region, so
  // it ends forwarding until the next product.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_dest_q  <= '0;
    end else if (halt_i || (phase_q == PH_IDLE)) begin
      last_valid_q <= 1'b0;
    end else if (pub_mont_valid && mont_cmd_ready_i) begin
      last_valid_q <= (mont_cmd_q.op == MC_MUL);
      last_dest_q  <= mont_cmd_q.dest_a;
    end else if (pub_malu_valid && malu_cmd_ready_i) begin
      last_valid_q <= 1'b0;
    end
  end

  // Exponent scan
  assign scan_valid_o  = scan_q && !halt_i;
  assign token_ready_o = (phase_q == PH_TOKEN) && !halt_i;
  assign token_take    = token_valid_i && token_ready_o;

  // ===========================================================================
  // Sequence
  // ===========================================================================

  logic   accepted;
  phase_e exit_next;

  assign exit_next = svc_q ? PH_DRAIN : PH_EXIT;

  assign accepted  = (pub_malu_valid && malu_cmd_ready_i) || (pub_mont_valid && mont_cmd_ready_i);

  always_comb begin
    phase_d      = phase_q;
    prepare_d    = prepare_q;
    wait_d       = wait_q;
    scan_d       = scan_q && !(scan_valid_o && scan_ready_i);
    count_d      = count_q;
    first_d      = first_q;
    last_d       = last_q;
    multiply_d   = multiply_q;
    acc_in_acc_d = acc_in_acc_q;
    status_d     = status_q;
    range_ok_d   = range_ok_q;

    if (prepare_q) begin
      prepare_d = 1'b0;
    end
    if (accepted) begin
      wait_d = 1'b1;
    end

    case (phase_q)
      PH_IDLE: begin
        if (start_i) begin
          status_d   = ST_OK;
          range_ok_d = 1'b0;
          first_d    = 1'b1;
          last_d     = 1'b0;
          prepare_d  = 1'b1;
          wait_d     = 1'b0;
          if (job_i.opcode inside {OP_RSA_PUB, OP_MOD_MUL, OP_MOD_EXP, OP_MOD_INV, OP_MOD_RED}) begin
            phase_d = PH_CHECK_MODULUS;
          end else begin
            status_d = ST_BAD_OPCODE;
            phase_d  = PH_DONE;
          end
        end
        // The service scans m - 2 from the start, so that the first token is
        // ready when the modulus load and the table are done
        if (svc_take) begin
          status_d  = ST_OK;
          first_d   = 1'b1;
          last_d    = 1'b0;
          prepare_d = 1'b1;
          wait_d    = 1'b0;
          scan_d    = 1'b1;
          phase_d   = PH_LOAD_MONT;
        end
      end

      PH_DONE: begin
        phase_d   = PH_IDLE;
        prepare_d = 1'b0;
        wait_d    = 1'b0;
        scan_d    = 1'b0;
      end

      // The service ends once its last product is written back
      PH_DRAIN: begin
        wait_d = 1'b0;
        if (owed_q == '0) phase_d = PH_DONE;
      end

      PH_TOKEN: begin
        if (token_take) begin
          last_d     = token_i.last;
          multiply_d = (token_i.digit != '0) && !first_q;
          count_d    = token_i.shift;
          prepare_d  = 1'b1;
          first_d    = 1'b0;
          if (first_q) begin
            // The first token starts the accumulator at its table entry
            acc_in_acc_d = 1'b0;
            phase_d      = token_i.last ? PH_EXIT : PH_TOKEN;
            prepare_d    = token_i.last;
          end else if (token_i.shift != '0) begin
            phase_d = PH_SQUARE;
          end else if (token_i.digit != '0) begin
            phase_d = PH_MULTIPLY;
          end else begin
            phase_d   = token_i.last ? PH_EXIT : PH_TOKEN;
            prepare_d = token_i.last;
          end
        end
      end

      default: begin
        if (wait_q && step_go) begin
          wait_d    = 1'b0;
          prepare_d = 1'b1;
          case (phase_q)
            PH_CHECK_MODULUS: begin
              if (malu_done_i.zero) begin
                status_d = ST_ZERO_MODULUS;
                phase_d  = PH_DONE;
              end else if (!malu_done_i.odd) begin
                status_d = ST_EVEN_MODULUS;
                phase_d  = PH_DONE;
              end else if (in0_bits != size_bits) begin
                status_d = ST_MODULUS_LENGTH;
                phase_d  = PH_DONE;
              end else if (opcode == OP_MOD_RED) begin
                phase_d = PH_LOAD_ALU;
              end else begin
                phase_d = PH_CHECK_RANGE_A;
              end
            end
            PH_CHECK_RANGE_A: begin
              if (!malu_done_i.less) begin
                status_d = ST_OPERAND_RANGE;
                phase_d  = PH_DONE;
              end else if (opcode == OP_MOD_MUL) begin
                phase_d = PH_CHECK_RANGE_B;
              end else if (opcode == OP_MOD_INV) begin
                phase_d = PH_CHECK_INVERSE;
              end else begin
                phase_d = PH_CHECK_EXPONENT;
              end
            end
            PH_CHECK_RANGE_B: begin
              if (!malu_done_i.less) begin
                status_d = ST_OPERAND_RANGE;
                phase_d  = PH_DONE;
              end else begin
                phase_d = PH_LOAD_ALU;
              end
            end
            PH_CHECK_EXPONENT: begin
              if (malu_done_i.zero) begin
                status_d = ST_ZERO_EXPONENT;
                phase_d  = PH_DONE;
              end else begin
                phase_d = PH_LOAD_ALU;
              end
            end
            PH_CHECK_INVERSE: begin
              if (malu_done_i.zero) begin
                status_d = ST_NOT_INVERTIBLE;
                phase_d  = PH_DONE;
              end else begin
                phase_d = PH_LOAD_ALU;
              end
            end
            PH_LOAD_ALU:     phase_d = PH_LOAD_MONT;
            PH_LOAD_MONT: begin
              if (svc_q) begin
                phase_d = PH_TABLE_SQUARE;
              end else begin
                phase_d = (opcode == OP_MOD_INV) ? PH_INV_TWO : PH_SEED;
              end
            end
            PH_INV_TWO:      phase_d = PH_INV_ZERO;
            PH_INV_ZERO:     phase_d = PH_INV_EXPONENT;
            PH_INV_EXPONENT: phase_d = PH_INV_TOP;
            PH_INV_TOP:      phase_d = PH_INV_LENGTH;
            PH_INV_LENGTH: begin
              phase_d = PH_SEED;
            end
            PH_SEED: begin
              // R mod N from 2^(bitlen - 1) takes 64s - bitlen + 1 doublings,
              // then s more give R * 2^s in the Montgomery domain. The count
              // runs down to zero, so it starts one below the total.
              count_d = size_bits_t'({words, 6'd0}) + size_bits_t'(words) - in0_bits;
              phase_d = PH_DOUBLE;
            end
            PH_DOUBLE: begin
              count_d = count_q - size_bits_t'(1);
              if (count_q == '0) begin
                count_d = '0;
                phase_d = PH_SQUARE_R2;
              end
            end
            PH_SQUARE_R2: begin
              count_d = count_q + size_bits_t'(1);
              if (count_q == size_bits_t'(5)) begin
                phase_d = PH_ONE;
              end
            end
            PH_ONE: begin
              case (opcode)
                OP_MOD_MUL: phase_d = PH_MUL_ENTER;
                OP_MOD_RED: phase_d = PH_RED_COPY;
                default: begin
                  phase_d = PH_TABLE_ENTER;
                  scan_d  = 1'b1;
                end
              endcase
            end
            PH_MUL_ENTER:    phase_d = PH_MUL_PRODUCT;
            PH_MUL_PRODUCT:  phase_d = PH_RANGE;
            PH_RED_COPY:     phase_d = PH_RED_HIGH;
            PH_RED_HIGH:     phase_d = PH_RED_LOW;
            PH_RED_LOW:      phase_d = PH_RED_EXIT;
            PH_RED_EXIT:     phase_d = PH_RED_ADD;
            PH_RED_ADD:      phase_d = PH_RANGE;
            PH_TABLE_ENTER:  phase_d = PH_TABLE_SQUARE;
            PH_TABLE_SQUARE: begin
              count_d = '0;
              phase_d = PH_TABLE_NEXT;
            end
            PH_TABLE_NEXT: begin
              count_d = count_q + size_bits_t'(1);
              if (count_q == size_bits_t'(table_last) - size_bits_t'(1)) begin
                prepare_d = 1'b0;
                phase_d   = PH_TOKEN;
              end
            end
            PH_SQUARE: begin
              acc_in_acc_d = !acc_in_acc_q;
              count_d      = count_q - size_bits_t'(1);
              if (count_q == size_bits_t'(1)) begin
                if (multiply_q) begin
                  phase_d = PH_MULTIPLY;
                end else if (last_q) begin
                  phase_d = exit_next;
                end else begin
                  prepare_d = 1'b0;
                  phase_d   = PH_TOKEN;
                end
              end
            end
            PH_MULTIPLY: begin
              acc_in_acc_d = !acc_in_acc_q;
              if (last_q) begin
                phase_d = exit_next;
              end else begin
                prepare_d = 1'b0;
                phase_d   = PH_TOKEN;
              end
            end
            PH_EXIT:         phase_d = svc_q ? PH_DONE : PH_RANGE;
            PH_RANGE: begin
              range_ok_d = malu_done_i.less;
              prepare_d  = 1'b0;
              phase_d    = PH_DONE;
            end
            default:         phase_d = PH_IDLE;
          endcase
          if (phase_d inside {PH_DONE, PH_DRAIN}) begin
            prepare_d = 1'b0;
          end
        end
      end
    endcase

    if (halt_i) begin
      phase_d      = PH_IDLE;
      prepare_d    = 1'b0;
      wait_d       = 1'b0;
      scan_d       = 1'b0;
      count_d      = '0;
      first_d      = 1'b0;
      last_d       = 1'b0;
      multiply_d   = 1'b0;
      acc_in_acc_d = 1'b0;
    end
  end

  assign svc_d = !halt_i && (phase_q != PH_DONE) && (svc_q || svc_take);

  // Service mode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      svc_q <= 1'b0;
    end else begin
      svc_q <= svc_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PH_IDLE;
      prepare_q    <= 1'b0;
      wait_q       <= 1'b0;
      scan_q       <= 1'b0;
      count_q      <= '0;
      first_q      <= 1'b0;
      last_q       <= 1'b0;
      multiply_q   <= 1'b0;
      acc_in_acc_q <= 1'b0;
      status_q     <= ST_OK;
      range_ok_q   <= 1'b0;
    end else begin
      phase_q      <= phase_d;
      prepare_q    <= prepare_d;
      wait_q       <= wait_d;
      scan_q       <= scan_d;
      count_q      <= count_d;
      first_q      <= first_d;
      last_q       <= last_d;
      multiply_q   <= multiply_d;
      acc_in_acc_q <= acc_in_acc_d;
      status_q     <= status_d;
      range_ok_q   <= range_ok_d;
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  logic idle;

  always_comb begin
    done_o               = '0;
    done_o.valid         = (phase_q == PH_DONE) && !svc_q && !halt_i;
    done_o.status        = status_q;
    done_o.range_checked = (status_q == ST_OK);
    done_o.range_ok      = (status_q == ST_OK) && range_ok_q;
  end


  assign idle              = (phase_q == PH_IDLE);
  assign idle_o            = idle;
  assign svc_ready_o       = idle && others_idle_i && !halt_i;
  assign svc_done_o.valid  = (phase_q == PH_DONE) && svc_q && !halt_i;
  assign svc_done_o.status = status_q;

  // Fields that the sequence does not need
  logic unused_inputs;
  assign unused_inputs = token_i.negative;

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  // The state is wider than the copy port, so its top bits are folded onto
  // the low ones, the complement side with the top bits inverted back,
  // which keeps the pair complementary
  localparam int unsigned SeqStateW = StateW + 5;

  logic [SeqStateW-1:0] state_full_q;
  logic [SeqStateW-1:0] state_full_d;
  (* keep *)logic [SeqStateW-1:0] state_copy_n_q;

  assign state_full_q = {
    !addr_idle_q,
    owed_q,
    taken_q,
    acc_chained_q,
    phase_q,
    prepare_q,
    malu_valid_q,
    mont_valid_q,
    wait_q,
    scan_q,
    count_q,
    first_q,
    last_q,
    multiply_q,
    acc_in_acc_q,
    status_q[3:1],
    status_q[0] ^ svc_q
  };
  assign state_full_d = {
    phase_d != PH_IDLE,
    owed_d,
    mont_take && !halt_i,
    acc_chained_d,
    phase_d,
    prepare_d,
    malu_valid_d,
    mont_valid_d,
    wait_d,
    scan_d,
    count_d,
    first_d,
    last_d,
    multiply_d,
    acc_in_acc_d,
    status_d[3:1],
    status_d[0] ^ svc_d
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_copy_n_q <= '1;
    end else begin
      state_copy_n_q <= ~state_full_d;
    end
  end

  logic [SeqStateW-StateW-1:0] state_top;
  logic [SeqStateW-StateW-1:0] state_top_n;

  assign state_top   = state_full_q[SeqStateW-1:StateW];
  assign state_top_n = ~state_copy_n_q[SeqStateW-1:StateW];
  assign state_o     = state_full_q[StateW-1:0] ^ StateW'(state_top);
  assign state_n_o   = state_copy_n_q[StateW-1:0] ^ StateW'(state_top_n);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(malu_handshake, pub_malu_valid, malu_cmd_ready_i, malu_cmd_q, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT_HANDSHAKE(mont_handshake, pub_mont_valid, mont_cmd_ready_i, mont_cmd_q, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT_HANDSHAKE(scan_handshake, scan_valid_o, scan_ready_i, scan_req_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT(one_unit_at_a_time, !(pub_malu_valid && pub_mont_valid))
  `PRI_ASSERT(start_when_idle_seq, start_i |-> idle)
  `PRI_ASSERT(addr_idle_matches, addr_idle_q == idle)
  `PRI_ASSERT(token_binary, token_take |-> !token_i.negative)
  `PRI_ASSERT(token_digit_odd, token_take && (token_i.digit != '0) |-> token_i.digit[0])
  `PRI_ASSERT(first_token_digit,
              token_take && first_q |-> (token_i.digit != '0) && (token_i.shift == '0))
  `PRI_ASSERT(state_copy_matches, state_copy_n_q == ~state_full_q)

  // Chained issue
  `PRI_ASSERT(owed_fits, mont_take |-> (owed_q != 2'd3))
  `PRI_ASSERT(
      chained_behind_one,
      pub_mont_valid && (mont_cmd_q.src_a.chain || mont_cmd_q.src_b.chain) |-> (owed_q <= 2'd1))
  `PRI_ASSERT(drain_no_command, (phase_q == PH_DRAIN) |-> !pub_mont_valid && !pub_malu_valid)

  // Service requests
  `PRI_ASSERT_HANDSHAKE(svc_handshake, svc_valid_i, svc_ready_o, svc_req_i, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT(svc_no_job, svc_valid_i |-> others_idle_i && (idle || svc_q))
  `PRI_ASSERT(svc_inversion, svc_valid_i |-> (svc_req_i.op == SV_INV))
  `PRI_ASSERT(
      svc_words_range,
      svc_valid_i |-> (svc_req_i.words >= word_count_t'(MinWords)) && (svc_req_i.words <= word_count_t'(MaxWords)))
  `PRI_ASSERT(svc_no_alu, svc_q |-> !pub_malu_valid)

  opmem_addr_t svc_stride;

  assign svc_stride = opmem_addr_t'(pad4(svc_req_i.words));

  `PRI_ASSERT(svc_no_overlap,
              svc_valid_i |-> apart(svc_req_i.src, svc_req_i.dest, svc_stride, svc_stride
              ) && apart(svc_req_i.src, svc_req_i.scratch, svc_stride, svc_stride << 2) && apart(
              svc_req_i.dest, svc_req_i.scratch, svc_stride, svc_stride << 2))
  `PRI_ASSERT(svc_slot_zero, svc_q && pub_mont_valid |-> (mont_cmd_q.slot == MontSlot))

endmodule
