// =============================================================================
// pri_mexp.sv : exponentiation and raw modular operation sequencer
// =============================================================================

module pri_mexp
  import pri_pkg::*;
  import pri_mexp_pkg::*;
(
    input  logic                clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                start_i,
    input  job_t                job_i,
    output compute_done_t       done_o,
    input  logic                halt_i,
    output logic                idle_o,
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
    input  logic                svc_valid_i,
    output logic                svc_ready_o,
    input  svc_req_t            svc_req_i,
    output svc_done_t           svc_done_o,
    output state_chk_t          state_chk_o
);

  `include "pri_assert.svh"

  // ===========================================================================
  // Local types
  // ===========================================================================

  localparam int unsigned StateW = StateChkW;

  // Service windows of three bits whatever the WIDTH register holds, so
  // x^2, x^3, x^5 and x^7 fill the four scratch registers
  localparam logic [2:0] SvcWidth = 3'd3;

  // RSA_CRT and DH run in pri_mexp_priv, which calls this sequencer back
  // for the verify-after-sign exponentiation
  logic         private_job;
  logic         public_start;
  logic         verify_start;
  verify_cfg_t  verify_cfg;
  verify_done_t verify_done;
  logic         verify_q;
  logic         equal_q;

  assign private_job  = job_i.opcode inside {OP_RSA_CRT, OP_DH};
  assign public_start = start_i && !private_job;

  // Inversion service for the point sequencer. It reuses the MOD_EXP table
  // and token phases on slot 0 and never touches the ALU.
  logic              svc_take;
  logic              svc_q;
  logic              svc_d;
  logic        [1:0] svc_mod_id_q;
  opmem_addr_t       svc_stride;
  opmem_addr_t       svc_next_q;

  assign svc_take   = svc_valid_i && svc_ready_o;
  assign svc_stride = opmem_addr_t'(pad4(svc_req_i.words));

  // Two operand-memory ranges that do not overlap
  function automatic logic apart(opmem_addr_t first, opmem_addr_t second, opmem_addr_t first_words,
                                 opmem_addr_t second_words);
    return ({1'b0, first} + {1'b0, first_words} <= {1'b0, second}) ||
        ({1'b0, second} + {1'b0, second_words} <= {1'b0, first});
  endfunction

  // ===========================================================================
  // Job registers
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

  opcode_e           opcode_q;
  word_count_t       words_q;
  size_bits_t        size_bits_q;
  size_bits_t        in0_bits_q;
  size_bits_t        in2_bits_q;
  logic        [2:0] width_q;
  size_bits_t        exp_bits_q;
  opmem_addr_t       table_addr_q;
  opmem_addr_t       digit_addr_q;
  opmem_addr_t       acc_addr_q;
  opmem_addr_t       stride_q;
  logic              last_valid_q;
  opmem_addr_t       last_dest_q;

  always_ff @(posedge clk_i) begin
    if (public_start && (phase_q == PH_IDLE)) begin
      opcode_q    <= job_i.opcode;
      words_q     <= job_i.words;
      size_bits_q <= job_i.size_bits;
      in0_bits_q  <= size_bits_t'(job_i.in0_bits);
      in2_bits_q  <= size_bits_t'(job_i.in2_bits);
      width_q     <= job_i.width;
      stride_q    <= opmem_addr_t'(pad4(job_i.words));
    end else if (verify_start && (phase_q == PH_IDLE)) begin
      opcode_q <= OP_RSA_CRT;
      words_q  <= verify_cfg.words;
      width_q  <= VerifyWidth;
      stride_q <= opmem_addr_t'(pad4(verify_cfg.words));
    end else if (svc_take) begin
      opcode_q     <= OP_MOD_EXP;
      words_q      <= svc_req_i.words;
      width_q      <= SvcWidth;
      stride_q     <= svc_stride;
      svc_mod_id_q <= svc_req_i.mod_id;
    end
  end

  // ===========================================================================
  // Regions
  // ===========================================================================

  opmem_addr_t addr_n;
  opmem_addr_t addr_a;
  opmem_addr_t addr_b;
  opmem_addr_t addr_r2;
  opmem_addr_t addr_acc;
  opmem_addr_t addr_tmp;
  opmem_addr_t addr_res;
  opmem_addr_t addr_one;
  opmem_addr_t addr_table;
  opmem_addr_t addr_high;
  opmem_addr_t addr_dummy;
  opmem_addr_t addr_message;
  opmem_addr_t acc_other;

  // Region bases are fixed for the job, so they are computed once at start
  always_ff @(posedge clk_i) begin
    if (verify_start && (phase_q == PH_IDLE)) begin
      addr_n       <= verify_cfg.n;
      addr_a       <= verify_cfg.a;
      addr_b       <= verify_cfg.b;
      addr_r2      <= verify_cfg.r2;
      addr_acc     <= verify_cfg.acc;
      addr_tmp     <= verify_cfg.tmp;
      addr_res     <= verify_cfg.res;
      addr_one     <= verify_cfg.one;
      addr_table   <= verify_cfg.table_base;
      addr_dummy   <= verify_cfg.dummy;
      addr_message <= verify_cfg.message;
    end
    if (public_start && (phase_q == PH_IDLE)) begin
      addr_n     <= region_base(job_i.window, int'(RG_N), job_i.words);
      addr_a     <= region_base(job_i.window, int'(RG_A), job_i.words);
      addr_b     <= region_base(job_i.window, int'(RG_B), job_i.words);
      addr_r2    <= region_base(job_i.window, int'(RG_R2), job_i.words);
      addr_acc   <= region_base(job_i.window, int'(RG_ACC), job_i.words);
      addr_tmp   <= region_base(job_i.window, int'(RG_TMP), job_i.words);
      addr_res   <= region_base(job_i.window, int'(RG_RES), job_i.words);
      addr_one   <= region_base(job_i.window, int'(RG_ONE), job_i.words);
      addr_table <= region_base(job_i.window, int'(RG_TABLE), job_i.words);

      // High half of the MOD_RED input, which starts on a four-word boundary
      // only when s is a multiple of four
      addr_high  <= region_base(job_i.window, int'(RG_A), job_i.words) + opmem_addr_t'(job_i.words);
    end

    // Service: src is table entry x and is only read, x^2 goes to the first
    // scratch register and x^3, x^5 and x^7 to the next three
    if (svc_take) begin
      addr_n     <= svc_req_i.modulus;
      addr_a     <= svc_req_i.src;
      addr_b     <= svc_req_i.exponent;
      addr_r2    <= svc_req_i.one;
      addr_one   <= svc_req_i.one;
      addr_res   <= svc_req_i.dest;
      addr_table <= svc_req_i.src;
      addr_acc   <= svc_req_i.dest;
      addr_tmp   <= svc_req_i.scratch;
    end
  end

  // Squarings and products alternate between RG_ACC and RG_TMP so that no
  // product writes a region it reads. The service accumulates in dest, which
  // the array allows because every result word waits for all operand words.
  assign acc_other = svc_q ? addr_res : (acc_in_acc_q ? addr_tmp : addr_acc);

  // ===========================================================================
  // Commands
  // ===========================================================================

  unit_e      unit;
  malu_cmd_t  alu_cmd;
  mont_cmd_t  mul_cmd;
  size_bits_t top_bit;
  logic       unit_done;

  assign top_bit = in0_bits_q - size_bits_t'(1);

  pri_mexp_cmd u_cmd (
      .phase_i     (phase_q),
      .count_even_i(count_q[0] == 1'b0),
      .words_i     (words_q),
      .top_bit_i   (top_bit),
      .addr_n_i    (addr_n),
      .addr_a_i    (addr_a),
      .addr_b_i    (addr_b),
      .addr_r2_i   (addr_r2),
      .addr_acc_i  (addr_acc),
      .addr_tmp_i  (addr_tmp),
      .addr_res_i  (addr_res),
      .addr_one_i  (addr_one),
      .addr_table_i(addr_table),
      .addr_high_i (addr_high),
      .table_addr_i(table_addr_q),
      .stride_i    (stride_q),
      .acc_addr_i  (acc_addr_q),
      .acc_other_i (acc_other),
      .digit_addr_i(digit_addr_q),
      .last_valid_i(last_valid_q),
      .last_dest_i (last_dest_q),
      .addr_dummy_i(addr_dummy),
      .addr_range_i(verify_q ? addr_message : addr_n),
      .unit_o      (unit),
      .alu_cmd_o   (alu_cmd),
      .mul_cmd_o   (mul_cmd)
  );

  // Command registers
  // The command of a phase is built in the cycle after the phase is entered
  // and offered from registers, so the array and ALU inputs start at flops.
  malu_cmd_t malu_cmd_q;
  mont_cmd_t mont_cmd_q;
  logic      malu_valid_q;
  logic      malu_valid_d;
  logic      mont_valid_q;
  logic      mont_valid_d;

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

  always_ff @(posedge clk_i) begin
    if (prepare_q) begin
      malu_cmd_q <= alu_cmd;
      mont_cmd_q <= mul_cmd;
      if (svc_q) begin
        mont_cmd_q.mod_id <= svc_mod_id_q;
      end
      if (svc_q && (phase_q == PH_TABLE_NEXT)) begin
        mont_cmd_q.dest_a <= svc_next_q;
      end
    end
  end

  logic pub_malu_valid;
  logic pub_mont_valid;

  assign pub_malu_valid = malu_valid_q && !halt_i;
  assign pub_mont_valid = mont_valid_q && !halt_i;
  assign unit_done      = (unit == UNIT_ALU) ? malu_done_i.valid : mont_done_i[MontSlot];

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

  // ===========================================================================
  // Exponent scan
  // ===========================================================================

  logic         token_take;
  table_index_t token_index;
  opmem_addr_t  token_addr;

  assign scan_valid_o    = scan_q && !halt_i;
  assign scan_req_o.addr = addr_b;
  // The service scans every word of m - 2. The scanner gives the first
  // window a shift of zero, so leading zero bits cost no squaring.
  always_comb begin
    scan_req_o.bits = in2_bits_q;
    if (svc_q) begin
      scan_req_o.bits = size_bits_t'({words_q, 6'd0});
    end else if (opcode_q inside {OP_MOD_INV, OP_RSA_CRT}) begin
      scan_req_o.bits = exp_bits_q;
    end
  end

  assign scan_req_o.width         = width_q;
  assign scan_req_o.signed_digits = 1'b0;

  assign token_ready_o            = (phase_q == PH_TOKEN) && !halt_i;
  assign token_take               = token_valid_i && token_ready_o;
  assign token_index              = table_index_t'(token_i.digit >> 1);

  // Table entry x^d sits at RG_TABLE + (d - 1) / 2 strides. The entry
  // addresses are kept as the table is built so a token needs no multiply.
  opmem_addr_t entry_addr_q[1 << TableW];

  assign token_addr = entry_addr_q[token_index];

  // ===========================================================================
  // Sequence
  // ===========================================================================

  logic                   accepted;
  logic   [          5:0] table_last;
  logic   [PadCountW-1:0] pad_count_q;
  logic   [PadCountW-1:0] pad_count_d;
  phase_e                 exit_now;
  phase_e                 exit_next;

  // The verify pads the exponent loop with dummy squarings to a fixed
  // product count, so its length does not depend on e
  assign exit_now = (verify_q && (pad_count_q != PadCountW'(PadProducts))) ? PH_PAD : PH_EXIT;
  assign exit_next = svc_q ? PH_DONE :
      (verify_q && (pad_count_q + PadCountW'(1) != PadCountW'(PadProducts))) ? PH_PAD : PH_EXIT;

  assign accepted = (pub_malu_valid && malu_cmd_ready_i) || (pub_mont_valid && mont_cmd_ready_i);
  assign table_last = 6'((7'd1 << (width_q - 3'd1)) - 7'd1);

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
    pad_count_d  = pad_count_q;

    if (prepare_q) begin
      prepare_d = 1'b0;
    end
    if (accepted) begin
      wait_d = 1'b1;
    end

    case (phase_q)
      PH_IDLE: begin
        if (verify_start) begin
          status_d    = ST_OK;
          first_d     = 1'b1;
          last_d      = 1'b0;
          prepare_d   = 1'b1;
          wait_d      = 1'b0;
          pad_count_d = '0;
          phase_d     = PH_ONE;
        end
        if (public_start) begin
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
        if (svc_take) begin
          status_d  = ST_OK;
          first_d   = 1'b1;
          last_d    = 1'b0;
          prepare_d = 1'b1;
          wait_d    = 1'b0;
          phase_d   = PH_LOAD_MONT;
        end
      end

      PH_DONE: begin
        phase_d   = PH_IDLE;
        prepare_d = 1'b0;
        wait_d    = 1'b0;
        scan_d    = 1'b0;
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
            phase_d      = token_i.last ? exit_now : PH_TOKEN;
            prepare_d    = token_i.last;
          end else if (token_i.shift != '0) begin
            phase_d = PH_SQUARE;
          end else if (token_i.digit != '0) begin
            phase_d = PH_MULTIPLY;
          end else begin
            phase_d   = token_i.last ? exit_now : PH_TOKEN;
            prepare_d = token_i.last;
          end
        end
      end

      default: begin
        if (wait_q && unit_done) begin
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
              end else if (in0_bits_q != size_bits_q) begin
                status_d = ST_MODULUS_LENGTH;
                phase_d  = PH_DONE;
              end else if (opcode_q == OP_MOD_RED) begin
                phase_d = PH_LOAD_ALU;
              end else begin
                phase_d = PH_CHECK_RANGE_A;
              end
            end
            PH_CHECK_RANGE_A: begin
              if (!malu_done_i.less) begin
                status_d = ST_OPERAND_RANGE;
                phase_d  = PH_DONE;
              end else if (opcode_q == OP_MOD_MUL) begin
                phase_d = PH_CHECK_RANGE_B;
              end else if (opcode_q == OP_MOD_INV) begin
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
              // The service starts its scan with the table, as MOD_EXP does
              // after PH_ONE
              scan_d = svc_q;
              if (svc_q) begin
                phase_d = PH_TABLE_SQUARE;
              end else begin
                phase_d = (opcode_q == OP_MOD_INV) ? PH_INV_TWO : PH_SEED;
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
              count_d = size_bits_t'({words_q, 6'd0}) + size_bits_t'(words_q) - in0_bits_q;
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
              case (opcode_q)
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
              pad_count_d  = pad_count_q + PadCountW'(1);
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
              pad_count_d  = pad_count_q + PadCountW'(1);
              if (last_q) begin
                phase_d = exit_next;
              end else begin
                prepare_d = 1'b0;
                phase_d   = PH_TOKEN;
              end
            end
            PH_PAD: begin
              pad_count_d = pad_count_q + PadCountW'(1);
              phase_d     = exit_next;
            end
            PH_EXIT:         phase_d = svc_q ? PH_DONE : PH_RANGE;
            PH_RANGE: begin
              range_ok_d = malu_done_i.less;
              prepare_d  = 1'b0;
              phase_d    = PH_DONE;
            end
            default:         phase_d = PH_IDLE;
          endcase
          if (phase_d == PH_DONE) begin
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

  // Exponent length of MOD_INV: N - 2 is one bit shorter than N only when
  // N = 2^(bitlen - 1) + 1
  always_ff @(posedge clk_i) begin
    if ((phase_q == PH_INV_LENGTH) && wait_q && malu_done_i.valid) begin
      exp_bits_q <= malu_done_i.less ? top_bit : in0_bits_q;
    end else if (verify_start && (phase_q == PH_IDLE)) begin
      exp_bits_q <= verify_cfg.exp_bits;
    end
  end

  assign svc_d = !halt_i && (phase_q != PH_DONE) && (svc_q || svc_take);

  // Verify mode and its compare, and service mode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_q    <= 1'b0;
      equal_q     <= 1'b0;
      svc_q       <= 1'b0;
      pad_count_q <= '0;
    end else begin
      pad_count_q <= halt_i ? '0 : pad_count_d;
      svc_q       <= svc_d;
      if (halt_i || (phase_q == PH_DONE)) begin
        verify_q <= 1'b0;
      end else if (verify_start && (phase_q == PH_IDLE)) begin
        verify_q <= 1'b1;
        equal_q  <= 1'b0;
      end else if ((phase_q == PH_RANGE) && wait_q && malu_done_i.valid) begin
        equal_q <= malu_done_i.equal;
      end
    end
  end

  // Table and accumulator addresses
  opmem_addr_t next_entry;

  assign next_entry = svc_q ? svc_next_q : table_addr_q + stride_q;

  always_ff @(posedge clk_i) begin
    if ((phase_q == PH_TABLE_SQUARE) && wait_q && unit_done) begin
      table_addr_q    <= addr_table;
      entry_addr_q[0] <= addr_table;
    end else if ((phase_q == PH_TABLE_NEXT) && wait_q && unit_done) begin
      table_addr_q                                            <= next_entry;
      entry_addr_q[table_index_t'(count_q)+table_index_t'(1)] <= next_entry;
    end
    if (svc_take) begin
      svc_next_q <= svc_req_i.scratch + svc_stride;
    end else if ((phase_q == PH_TABLE_NEXT) && wait_q && unit_done) begin
      svc_next_q <= svc_next_q + stride_q;
    end
    if (token_take) begin
      digit_addr_q <= token_addr;
      if (first_q) begin
        acc_addr_q <= token_addr;
      end
    end else if (((phase_q == PH_SQUARE) || (phase_q == PH_MULTIPLY)) && wait_q && unit_done) begin
      acc_addr_q <= acc_other;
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

  compute_done_t public_done;
  compute_done_t private_done;
  logic          public_idle;
  logic          private_idle;
  logic          ladder_idle;

  always_comb begin
    public_done               = '0;
    public_done.valid         = (phase_q == PH_DONE) && !verify_q && !svc_q && !halt_i;
    public_done.status        = status_q;
    public_done.range_checked = (status_q == ST_OK);
    public_done.range_ok      = (status_q == ST_OK) && range_ok_q;
  end

  assign verify_done.valid = (phase_q == PH_DONE) && verify_q && !halt_i;
  assign verify_done.equal = equal_q;

  assign svc_ready_o       = public_idle && private_idle && ladder_idle && !halt_i;
  assign svc_done_o.valid  = (phase_q == PH_DONE) && svc_q && !halt_i;
  assign svc_done_o.status = status_q;

  assign done_o            = private_done.valid ? private_done : public_done;
  assign public_idle       = (phase_q == PH_IDLE);
  assign idle_o            = public_idle && private_idle && ladder_idle;

  // Fields that this sequencer does not need
  logic unused_inputs;
  assign unused_inputs = ^{job_i.ring, job_i.index, job_i.tag, job_i.curve, job_i.slot,
                           job_i.in1_bits, job_i.in0_bits[SizeBitsW], job_i.in2_bits[SizeBitsW],
                           token_i.negative, svc_req_i.op};


  // ===========================================================================
  // Private-key programs and the ladder
  // ===========================================================================

  logic                     private_mont_valid;
  mont_cmd_t                private_mont_cmd;
  logic                     private_malu_valid;
  malu_cmd_t                private_malu_cmd;
  logic                     private_blind_valid;
  blind_req_t               private_blind_req;
  logic                     ladder_start;
  logic        [       1:0] ladder_enable;
  ladder_cfg_t [       1:0] ladder_cfg;
  logic                     ladder_done;
  logic                     ladder_mont_valid;
  mont_cmd_t                ladder_mont_cmd;
  logic                     ladder_read_valid;
  blind_req_t               ladder_read_req;
  logic        [StateW-1:0] private_state;
  logic        [StateW-1:0] private_state_n;
  logic        [StateW-1:0] ladder_state;
  logic        [StateW-1:0] ladder_state_n;

  pri_mexp_priv u_priv (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (start_i && private_job),
      .job_i           (job_i),
      .done_o          (private_done),
      .halt_i          (halt_i),
      .idle_o          (private_idle),
      .mont_cmd_valid_o(private_mont_valid),
      .mont_cmd_ready_i(mont_cmd_ready_i),
      .mont_cmd_o      (private_mont_cmd),
      .mont_done_i     (mont_done_i),
      .malu_cmd_valid_o(private_malu_valid),
      .malu_cmd_ready_i(malu_cmd_ready_i),
      .malu_cmd_o      (private_malu_cmd),
      .malu_done_i     (malu_done_i),
      .blind_valid_o   (private_blind_valid),
      .blind_ready_i   (blind_ready_i),
      .blind_req_o     (private_blind_req),
      .blind_done_i    (blind_done_i),
      .ladder_start_o  (ladder_start),
      .ladder_enable_o (ladder_enable),
      .ladder_cfg_o    (ladder_cfg),
      .ladder_done_i   (ladder_done),
      .verify_start_o  (verify_start),
      .verify_cfg_o    (verify_cfg),
      .verify_done_i   (verify_done),
      .state_o         (private_state),
      .state_n_o       (private_state_n)
  );

  pri_mexp_ladder u_ladder (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (ladder_start),
      .enable_i        (ladder_enable),
      .cfg_i           (ladder_cfg),
      .done_o          (ladder_done),
      .halt_i          (halt_i),
      .idle_o          (ladder_idle),
      .mont_cmd_valid_o(ladder_mont_valid),
      .mont_cmd_ready_i(mont_cmd_ready_i),
      .mont_cmd_o      (ladder_mont_cmd),
      .mont_done_i     (mont_done_i),
      .read_valid_o    (ladder_read_valid),
      .read_ready_i    (blind_ready_i),
      .read_req_o      (ladder_read_req),
      .read_done_i     (blind_done_i),
      .state_o         (ladder_state),
      .state_n_o       (ladder_state_n)
  );

  // Issuers take turns, so their commands merge by valid
  always_comb begin
    mont_cmd_valid_o = pub_mont_valid || private_mont_valid || ladder_mont_valid;
    mont_cmd_o       = mont_cmd_q;
    if (private_mont_valid) mont_cmd_o = private_mont_cmd;
    if (ladder_mont_valid) mont_cmd_o = ladder_mont_cmd;

    malu_cmd_valid_o = pub_malu_valid || private_malu_valid;
    malu_cmd_o       = private_malu_valid ? private_malu_cmd : malu_cmd_q;

    blind_valid_o    = private_blind_valid || ladder_read_valid;
    blind_req_o      = ladder_read_valid ? ladder_read_req : private_blind_req;
  end

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  logic [StateW-1:0] state_q;
  logic [StateW-1:0] state_d;
  (* keep *)logic [StateW-1:0] state_copy_n_q;

  assign state_q = {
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
  assign state_d = {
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
      state_copy_n_q <= ~state_d;
    end
  end

  // The three sequencers' copies are folded into one pair. An odd number of
  // complemented terms keeps the pair complementary, and a flip in any one
  // of them still shows.
  assign state_chk_o.value   = state_q ^ private_state ^ ladder_state;
  assign state_chk_o.value_n = state_copy_n_q ^ private_state_n ^ ladder_state_n;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(malu_handshake, pub_malu_valid, malu_cmd_ready_i, malu_cmd_q, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT_HANDSHAKE(mont_handshake, pub_mont_valid, mont_cmd_ready_i, mont_cmd_q, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT_HANDSHAKE(scan_handshake, scan_valid_o, scan_ready_i, scan_req_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT(start_when_idle, start_i |-> idle_o)
  `PRI_ASSERT(job_width_range,
              start_i |-> (job_i.width >= 3'(WidthMin)) && (job_i.width <= 3'(WidthMax)))
  `PRI_ASSERT(one_unit_at_a_time, !(pub_malu_valid && pub_mont_valid))
  `PRI_ASSERT(one_mont_issuer, $onehot0({pub_mont_valid, private_mont_valid, ladder_mont_valid}))
  `PRI_ASSERT(one_malu_issuer, $onehot0({pub_malu_valid, private_malu_valid}))
  `PRI_ASSERT(one_reader, $onehot0({private_blind_valid, ladder_read_valid}))
  `PRI_ASSERT(verify_start_idle, verify_start |-> public_idle)
  `PRI_ASSERT(token_binary, token_take |-> !token_i.negative)
  `PRI_ASSERT(token_digit_odd, token_take && (token_i.digit != '0) |-> token_i.digit[0])
  `PRI_ASSERT(first_token_digit,
              token_take && first_q |-> (token_i.digit != '0) && (token_i.shift == '0))
  `PRI_ASSERT(state_copy_matches, state_copy_n_q == ~state_q)

  // Service requests
  `PRI_ASSERT_HANDSHAKE(svc_handshake, svc_valid_i, svc_ready_o, svc_req_i, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT(svc_no_job, svc_valid_i |-> private_idle && ladder_idle && (public_idle || svc_q))
  `PRI_ASSERT(svc_inversion, svc_valid_i |-> (svc_req_i.op == SV_INV))
  `PRI_ASSERT(
      svc_words_range,
      svc_valid_i |-> (svc_req_i.words >= word_count_t'(MinWords)) && (svc_req_i.words <= word_count_t'(MaxWords)))
  `PRI_ASSERT(svc_no_alu, svc_q |-> !pub_malu_valid)
  `PRI_ASSERT(svc_no_overlap,
              svc_valid_i |-> apart(svc_req_i.src, svc_req_i.dest, svc_stride, svc_stride
              ) && apart(svc_req_i.src, svc_req_i.scratch, svc_stride, svc_stride << 2) && apart(
              svc_req_i.dest, svc_req_i.scratch, svc_stride, svc_stride << 2))
  `PRI_ASSERT(
      svc_writes_own,
      svc_q && pub_mont_valid && (mont_cmd_q.op == MC_MUL) |-> (mont_cmd_q.dest_a == addr_res) || ((mont_cmd_q.dest_a >= addr_tmp) && (mont_cmd_q.dest_a < addr_tmp + (stride_q << 2))))
  `PRI_ASSERT(svc_slot_zero, svc_q && pub_mont_valid |-> (mont_cmd_q.slot == MontSlot))

endmodule
