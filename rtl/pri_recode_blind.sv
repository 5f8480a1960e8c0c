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
  // read once this many cycles have passed, whatever the exact pipe depth
  localparam int unsigned MulWait = 6;
  localparam int unsigned WaitW = 3;

  typedef enum logic [3:0] {
    BD_IDLE        = 4'd0,
    BD_READ        = 4'd1,
    BD_READ_WAIT   = 4'd2,
    BD_RANDOM      = 4'd3,
    BD_RANDOM_RSP  = 4'd4,
    BD_MODULUS     = 4'd5,
    BD_MODULUS_RSP = 4'd6,
    BD_DIGIT       = 4'd7,
    BD_DIGIT_RSP   = 4'd8,
    BD_MULTIPLY    = 4'd9,
    BD_ADD_LOW     = 4'd10,
    BD_ADD_HIGH    = 4'd11,
    BD_WRITE       = 4'd12
  } blind_state_e;

  // ===========================================================================
  // Registers
  // ===========================================================================

  blind_state_e             state_q;
  blind_state_e             state_d;
  // Scalar requests are not taken yet, so their fields are unread
  /* verilator lint_off UNUSEDSIGNAL */
  blind_req_t               req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  word_count_t              index_q;
  word_count_t              index_d;
  logic         [WaitW-1:0] wait_q;
  logic         [WaitW-1:0] wait_d;
  word_t                    random_q;
  word_t                    modulus_q;
  word_t                    digit_q;
  word_t                    high_q;
  logic         [      1:0] carry_q;
  logic         [  WordW:0] low_sum_q;
  word_t                    out_q;
  blind_done_t              done_q;
  blind_done_t              done_d;

  // ===========================================================================
  // Operand memory
  // ===========================================================================

  opmem_addr_t              addr;
  logic                     reading;
  logic                     writing;
  logic                     granted;
  logic                     returned;
  logic                     in_range;

  assign in_range = (index_q < req_q.words);

  always_comb begin
    addr = req_q.exponent;
    unique case (state_q)
      BD_RANDOM:  addr = req_q.random;
      BD_MODULUS: addr = req_q.modulus + opmem_addr_t'(index_q);
      BD_DIGIT:   addr = req_q.exponent + opmem_addr_t'(index_q);
      BD_WRITE:   addr = req_q.dest + opmem_addr_t'(index_q);
      default:    addr = req_q.exponent;
    endcase
  end

  // Words above the exponent are zero and are not read
  assign reading = (state_q inside {BD_READ, BD_RANDOM}) ||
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

  word_t               mul_b;
  logic  [2*WordW-1:0] product;

  // p - 1 differs from p only in bit 0 because p is odd
  assign mul_b = (index_q == '0) ? {modulus_q[WordW-1:1], 1'b0} : modulus_q;

  pri_mul64 u_mul (
      .clk_i(clk_i),
      .a_i  (random_q),
      .b_i  (mul_b),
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
    if (state_q == BD_ADD_HIGH) begin
      out_q   <= high_sum[WordW-1:0];
      carry_q <= 2'(low_sum_q[WordW]) + 2'(high_sum[WordW]);
      high_q  <= product[2*WordW-1:WordW];
    end
    if (state_q == BD_READ_WAIT && returned) begin
      out_q <= rsp_data;
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  assign blind_ready_o = (state_q == BD_IDLE) && !halt_i;

  always_comb begin
    state_d = state_q;
    index_d = index_q;
    wait_d  = wait_q;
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
      BD_RANDOM_RSP:  if (returned) state_d = BD_MODULUS;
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
      BD_ADD_HIGH:    state_d = BD_WRITE;
      BD_WRITE: begin
        if (granted) begin
          index_d = index_q + word_count_t'(1);
          state_d = BD_MODULUS;
          if (index_q == req_q.words + word_count_t'(1)) begin
            done_d.valid = 1'b1;
            state_d      = BD_IDLE;
          end
        end
      end
      default:        state_d = BD_IDLE;
    endcase

    if (halt_i) begin
      state_d = BD_IDLE;
      done_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= BD_IDLE;
      index_q <= '0;
      wait_q  <= '0;
      done_q  <= '0;
    end else begin
      state_q <= state_d;
      index_q <= index_d;
      wait_q  <= wait_d;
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
      (state_q == BD_WRITE) && (index_q == req_q.words + word_count_t'(1)) |-> (out_q == '0))
  `PRI_ASSERT_KNOWN(blind_done_known, blind_done_o.valid)

endmodule
