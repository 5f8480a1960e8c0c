// =============================================================================
// pri_recode_blind.sv : exponent blinding and exponent word reads
// =============================================================================

`include "pri_assert.svh"

module pri_recode_blind
  import pri_pkg::*;
  import pri_recode_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        blind_valid_i,
    output logic        blind_ready_o,
    input  blind_req_t  blind_req_i,
    output blind_done_t blind_done_o,

    output opmem_port_req_t opmem_req_o,
    input  opmem_port_gnt_t opmem_gnt_i,
    input  opmem_port_rsp_t opmem_rsp_i,

    input  logic halt_i,
    output logic idle_o,

    // Control state for the complement copy
    output logic [BlindStateW-1:0] state_q_o,
    output logic [BlindStateW-1:0] state_d_o
);

  // The multiplier inputs are held for the whole wait, so the product is
  // read once this many cycles have passed. The operand register and the
  // five multiplier stages fit within it.
  localparam int unsigned MulWait = 6;
  localparam int unsigned WaitW = 3;

  // Scalar accumulator: the high part collects up to three product halves
  // and carries, so it needs two bits above a word
  localparam int unsigned AccHighW = WordW + 2;
  localparam int unsigned SplitW = AccHighW / 2;
  localparam logic [1:0] LastTerm = 2'd2;

  typedef enum logic [3:0] {
    BD_IDLE         = 4'd0,
    BD_READ         = 4'd1,
    BD_READ_WAIT    = 4'd2,
    BD_RANDOM       = 4'd3,
    BD_RANDOM_RSP   = 4'd4,
    BD_MODULUS      = 4'd5,
    BD_MODULUS_RSP  = 4'd6,
    BD_DIGIT        = 4'd7,
    BD_DIGIT_RSP    = 4'd8,
    BD_MULTIPLY     = 4'd9,
    BD_ADD_LOW      = 4'd10,
    BD_ADD_HIGH     = 4'd11,
    BD_WRITE        = 4'd12,
    BD_CONSTANT     = 4'd13,
    BD_CONSTANT_RSP = 4'd14,
    BD_ADD_CARRY    = 4'd15
  } blind_state_e;

  // ===========================================================================
  // Registers
  // ===========================================================================

  blind_state_e                    state_q;
  blind_state_e                    state_d;
  blind_req_t                      req_q;
  word_count_t                     index_q;
  word_count_t                     index_d;
  logic         [       WaitW-1:0] wait_q;
  logic         [       WaitW-1:0] wait_d;
  word_t                           random_q;
  word_t                           modulus_q;
  word_t                           digit_q;
  word_t                           high_q;
  logic         [             1:0] carry_q;
  logic         [         WordW:0] low_sum_q;
  word_t                           out_q;
  blind_done_t                     done_q;
  blind_done_t                     done_d;

  // Scalar blinding: the multiplier t = random + c in three words, the two
  // modulus words below the current one, the column accumulator and the
  // term of the column in progress
  word_t                           term0_q;
  word_t                           term1_q;
  logic                            term2_q;
  word_t                           modulus_prev_q;
  word_t                           modulus_prev2_q;
  word_t                           acc_low_q;
  logic         [    AccHighW-1:0] acc_high_q;
  logic         [             1:0] low_carry_q;
  logic                            mid_carry_q;
  logic         [WordW-SplitW-1:0] product_top_q;
  logic         [             1:0] term_q;
  logic         [             1:0] term_d;

  // ===========================================================================
  // Operand memory
  // ===========================================================================

  opmem_addr_t                     addr;
  logic                            reading;
  logic                            writing;
  logic                            granted;
  logic                            returned;
  logic                            in_range;

  assign in_range = (index_q < req_q.words);

  always_comb begin
    addr = req_q.exponent;
    unique case (state_q)
      BD_RANDOM:   addr = req_q.random;
      BD_CONSTANT: addr = req_q.constant + opmem_addr_t'(term_q);
      BD_MODULUS:  addr = req_q.modulus + opmem_addr_t'(index_q);
      BD_DIGIT:    addr = req_q.exponent + opmem_addr_t'(index_q);
      BD_WRITE:    addr = req_q.dest + opmem_addr_t'(index_q);
      default:     addr = req_q.exponent;
    endcase
  end

  // Words above the exponent are zero and are not read
  assign reading = (state_q inside {BD_READ, BD_RANDOM, BD_CONSTANT}) ||
                   ((state_q inside {BD_MODULUS, BD_DIGIT}) && in_range);
  assign writing = (state_q == BD_WRITE);
  assign granted = (reading || writing) && opmem_gnt_i[addr[1:0]];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign opmem_req_o[bank].valid = (reading || writing) && (addr[1:0] == 2'(bank));
    assign opmem_req_o[bank].write = writing;
    assign opmem_req_o[bank].addr  = addr;
    assign opmem_req_o[bank].wdata = out_q;
  end

  // Response of the one read in flight, on the bank of its address
  logic  [1:0] rsp_bank_q;
  word_t       rsp_data;

  assign rsp_data = opmem_rsp_i[rsp_bank_q].rdata;
  assign returned = opmem_rsp_i[rsp_bank_q].rvalid;

  // ===========================================================================
  // Multiply and add
  // ===========================================================================

  word_t mul_a;
  word_t mul_b;
  word_t random_odd;

  // Bit 0 of r is replaced by the inverse of bit 0 of c, so that r + c is
  // odd and the co-Z ladder never meets the point at infinity
  assign random_odd = {random_q[WordW-1:1], !rsp_data[0]};

  logic [2*WordW-1:0] product;

  // p - 1 differs from p only in bit 0 because p is odd. A scalar column k
  // takes t0 n[k], t1 n[k-1] and t2 n[k-2] in turn.
  always_comb begin
    mul_a = random_q;
    mul_b = (index_q == '0) ? {modulus_q[WordW-1:1], 1'b0} : modulus_q;
    if (req_q.scalar) begin
      unique case (term_q)
        2'd1: begin
          mul_a = term1_q;
          mul_b = modulus_prev_q;
        end
        2'd2: begin
          mul_a = word_t'(term2_q);
          mul_b = modulus_prev2_q;
        end
        default: begin
          mul_a = term0_q;
          mul_b = modulus_q;
        end
      endcase
    end
  end

  // Operand register, so the tiles start at flops
  word_t mul_a_q;
  word_t mul_b_q;

  always_ff @(posedge clk_i) begin
    mul_a_q <= mul_a;
    mul_b_q <= mul_b;
  end

  pri_mul64 u_mul (
      .clk_i(clk_i),
      .a_i  (mul_a_q),
      .b_i  (mul_b_q),
      .p_o  (product)
  );

  logic [WordW:0] high_sum;

  assign high_sum = {1'b0, low_sum_q[WordW-1:0]} + {1'b0, high_q};

  always_ff @(posedge clk_i) begin
    if (state_q == BD_IDLE && blind_valid_i) begin
      req_q <= blind_req_i;
    end
    if (granted && reading) begin
      rsp_bank_q <= addr[1:0];
    end
    if (state_q == BD_RANDOM_RSP && returned) begin
      random_q <= rsp_data;
    end
    if (state_q == BD_MODULUS) begin
      modulus_q <= '0;
    end else if (state_q == BD_MODULUS_RSP && returned) begin
      modulus_q <= rsp_data;
    end
    if (state_q == BD_DIGIT) begin
      digit_q <= '0;
    end else if (state_q == BD_DIGIT_RSP && returned) begin
      digit_q <= rsp_data;
    end
    if (state_q == BD_RANDOM_RSP) begin
      high_q  <= '0;
      carry_q <= '0;
    end
    if (state_q == BD_ADD_LOW) begin
      low_sum_q <= {1'b0, digit_q} + {1'b0, product[WordW-1:0]} + (WordW + 1)'(carry_q);
    end
    if ((state_q == BD_ADD_HIGH) && !req_q.scalar) begin
      out_q   <= high_sum[WordW-1:0];
      carry_q <= 2'(low_sum_q[WordW]) + 2'(high_sum[WordW]);
      high_q  <= product[2*WordW-1:WordW];
    end

    // Scalar: t = random + c, then one column of t * n + exponent per word
    if (state_q == BD_RANDOM_RSP) begin
      modulus_prev_q  <= '0;
      modulus_prev2_q <= '0;
      acc_low_q       <= '0;
      acc_high_q      <= '0;
    end
    if ((state_q == BD_CONSTANT_RSP) && returned) begin
      if (term_q == '0) begin
        {term2_q, term0_q} <= {1'b0, random_odd} + {1'b0, rsp_data};
      end else begin
        {term2_q, term1_q} <= {1'b0, rsp_data} + (WordW + 1)'(term2_q);
      end
    end
    if ((state_q == BD_ADD_LOW) && req_q.scalar) begin
      {low_carry_q, acc_low_q} <= {2'b0, acc_low_q} + {2'b0, product[WordW-1:0]} +
          {2'b0, (term_q == '0) ? digit_q : word_t'(0)};
    end
    // The high accumulate is split over two cycles, so that no carry chain
    // runs past SplitW bits
    if ((state_q == BD_ADD_HIGH) && req_q.scalar) begin
      {mid_carry_q, acc_high_q[SplitW-1:0]} <= {1'b0, acc_high_q[SplitW-1:0]} +
          (SplitW + 1)'(product[WordW+SplitW-1:WordW]) + (SplitW + 1)'(low_carry_q);
      product_top_q <= product[2*WordW-1:WordW+SplitW];
      if (term_q == LastTerm) begin
        out_q <= acc_low_q;
      end
    end
    if (state_q == BD_ADD_CARRY) begin
      acc_high_q[AccHighW-1:SplitW] <= acc_high_q[AccHighW-1:SplitW] +
          (AccHighW - SplitW)'(product_top_q) + (AccHighW - SplitW)'(mid_carry_q);
    end
    if ((state_q == BD_WRITE) && granted && req_q.scalar) begin
      acc_low_q       <= acc_high_q[WordW-1:0];
      acc_high_q      <= AccHighW'(acc_high_q[AccHighW-1:WordW]);
      modulus_prev_q  <= modulus_q;
      modulus_prev2_q <= modulus_prev_q;
    end
    if (state_q == BD_READ_WAIT && returned) begin
      out_q <= rsp_data;
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  assign blind_ready_o = (state_q == BD_IDLE) && !halt_i;

  // Exponent blinding writes words + 2 words, scalar blinding words + 3
  word_count_t last_index;

  assign last_index = req_q.words + (req_q.scalar ? word_count_t'(2) : word_count_t'(1));

  always_comb begin
    state_d = state_q;
    index_d = index_q;
    wait_d  = wait_q;
    term_d  = term_q;
    done_d  = '0;

    unique case (state_q)
      BD_IDLE: begin
        if (blind_valid_i) begin
          index_d = '0;
          state_d = (blind_req_i.op == BL_READ) ? BD_READ : BD_RANDOM;
        end
      end
      BD_READ:        if (granted) state_d = BD_READ_WAIT;
      BD_READ_WAIT: begin
        if (returned) begin
          done_d.valid = 1'b1;
          done_d.data  = rsp_data;
          state_d      = BD_IDLE;
        end
      end
      BD_RANDOM:      if (granted) state_d = BD_RANDOM_RSP;
      BD_RANDOM_RSP: begin
        term_d = '0;
        if (returned) state_d = req_q.scalar ? BD_CONSTANT : BD_MODULUS;
      end
      BD_CONSTANT:    if (granted) state_d = BD_CONSTANT_RSP;
      BD_CONSTANT_RSP: begin
        if (returned) begin
          term_d  = (term_q == '0) ? 2'd1 : 2'd0;
          state_d = (term_q == '0) ? BD_CONSTANT : BD_MODULUS;
        end
      end
      BD_MODULUS: begin
        if (!in_range) state_d = BD_DIGIT;
        else if (granted) state_d = BD_MODULUS_RSP;
      end
      BD_MODULUS_RSP: if (returned) state_d = BD_DIGIT;
      BD_DIGIT: begin
        wait_d = '0;
        if (!in_range) state_d = BD_MULTIPLY;
        else if (granted) state_d = BD_DIGIT_RSP;
      end
      BD_DIGIT_RSP: begin
        wait_d = '0;
        if (returned) state_d = BD_MULTIPLY;
      end
      BD_MULTIPLY: begin
        wait_d = wait_q + WaitW'(1);
        if (wait_q == WaitW'(MulWait)) state_d = BD_ADD_LOW;
      end
      BD_ADD_LOW:     state_d = BD_ADD_HIGH;
      BD_ADD_HIGH:    state_d = req_q.scalar ? BD_ADD_CARRY : BD_WRITE;
      BD_ADD_CARRY: begin
        state_d = BD_WRITE;
        term_d  = '0;
        if (term_q != LastTerm) begin
          term_d  = term_q + 2'd1;
          wait_d  = '0;
          state_d = BD_MULTIPLY;
        end
      end
      BD_WRITE: begin
        if (granted) begin
          index_d = index_q + word_count_t'(1);
          state_d = BD_MODULUS;
          if (index_q == last_index) begin
            done_d.valid = 1'b1;
            state_d      = BD_IDLE;
          end
        end
      end
      default:        state_d = BD_IDLE;
    endcase

    if (halt_i) begin
      state_d = BD_IDLE;
      term_d  = '0;
      done_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BD_IDLE;
      index_q <= '0;
      wait_q  <= '0;
      term_q  <= '0;
      done_q  <= '0;
    end else begin
      state_q <= state_d;
      index_q <= index_d;
      wait_q  <= wait_d;
      term_q  <= term_d;
      done_q  <= done_d;
    end
  end

  assign blind_done_o = done_q;
  assign idle_o       = (state_q == BD_IDLE);

  // The operation is decoded when the request is taken
  logic unused_op;
  assign unused_op = req_q.op;
  assign state_q_o = state_q;
  assign state_d_o = state_d;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(blind_request, blind_valid_i, blind_ready_o, blind_req_i, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT(blind_words_fit, (state_q != BD_IDLE) |-> (req_q.words <= word_count_t'(MaxWords)))
  `PRI_ASSERT(
      blind_top_word_zero,
      (state_q == BD_WRITE) && !req_q.scalar && (index_q == req_q.words + word_count_t'(1)) |-> (out_q == '0))
  `PRI_ASSERT_KNOWN(blind_done_known, blind_done_o.valid)
  `PRI_ASSERT(scalar_term_range, term_q <= LastTerm)
  `PRI_ASSERT(
      scalar_accumulator_empty,
      (state_q == BD_WRITE) && req_q.scalar && (index_q == last_index) |-> (acc_high_q == '0))

endmodule
