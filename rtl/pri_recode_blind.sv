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

  // The multiplier inputs are held for the whole wait and through the add.
  // The operand register and the five multiplier stages take this many
  // cycles, so the product is valid in the last cycle of the wait.
  localparam int unsigned MulWait = 6;
  localparam int unsigned WaitW = 3;

  // Column accumulator: three products, a digit and the carry of the column
  // below fit in two words and two bits. Its adds are split into chunks
  // whose sums with and without a carry in are registered. The carry into
  // each chunk is registered in the next cycle and selects the sum in the
  // cycle after. The chunks are short, because the addend select in front
  // of them has a wide fan-out.
  localparam int unsigned AccW = 2 * WordW + 2;
  localparam int unsigned ChunkW = 5;
  localparam int unsigned Chunks = AccW / ChunkW;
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
    BD_CONSTANT_SUM = 4'd15
  } blind_state_e;

  typedef struct packed {
    blind_state_e     state;
    word_count_t      index;
    logic [WaitW-1:0] wait_count;
    logic [1:0]       term;
    blind_done_t      done;
  } step_t;

  // ===========================================================================
  // Registers
  // ===========================================================================

  blind_state_e             state_q;
  blind_state_e             state_d;
  logic                     scalar_q;
  word_count_t              words_q;
  opmem_addr_t              random_addr_q;
  word_count_t              index_q;
  word_count_t              index_d;
  logic         [WaitW-1:0] wait_q;
  logic         [WaitW-1:0] wait_d;
  word_t                    random_q;
  word_t                    modulus_q;
  word_t                    digit_q;
  logic         [ AccW-1:0] acc_q;
  blind_done_t              done_q;
  blind_done_t              done_d;
  step_t                    step_granted;
  step_t                    step_refused;
  step_t                    step;

  // Scalar blinding: the constant c, the multiplier t = random + c in three
  // words, and the two modulus words below the current one
  word_t                    constant_low_q;
  word_t                    constant_high_q;
  word_t                    term0_q;
  word_t                    term1_q;
  logic                     term2_q;
  word_t                    modulus_prev_q;
  word_t                    modulus_prev2_q;
  logic         [      1:0] term_q;
  logic         [      1:0] term_d;

  // ===========================================================================
  // Operand memory
  // ===========================================================================

  opmem_addr_t              addr_q;
  opmem_addr_t              addr_d;
  logic                     in_range_q;
  logic                     reading;
  logic                     writing;
  logic                     granted;
  logic                     returned;

  // The address and range of the next state's access are registered, so the
  // requests leave from flops. Each operand stream keeps its own address
  // counter, so no add follows the next-state select. A new request is read
  // in the cycle it is taken.
  opmem_addr_t              random_addr_next;
  word_count_t              words_next;
  opmem_addr_t              modulus_addr_q;
  opmem_addr_t              modulus_addr_d;
  opmem_addr_t              exponent_addr_q;
  opmem_addr_t              exponent_addr_d;
  opmem_addr_t              dest_addr_q;
  opmem_addr_t              dest_addr_d;
  opmem_addr_t              constant_addr_q;
  opmem_addr_t              constant_addr_d;

  assign random_addr_next = (state_q == BD_IDLE) ? blind_req_i.random : random_addr_q;
  assign words_next       = (state_q == BD_IDLE) ? blind_req_i.words : words_q;

  // Streams advance after a granted write. Each stream's next address is
  // formed for a refused and a granted request, and the access address of
  // the next state is picked from each set, so the grant selects last.
  opmem_addr_t modulus_addr_hold;
  opmem_addr_t exponent_addr_hold;
  opmem_addr_t dest_addr_hold;
  opmem_addr_t modulus_addr_step;
  opmem_addr_t exponent_addr_step;
  opmem_addr_t dest_addr_step;
  logic        write_state;
  opmem_addr_t addr_granted;
  opmem_addr_t addr_refused;

  function automatic opmem_addr_t access_addr(blind_state_e next_state, opmem_addr_t random,
                                              opmem_addr_t constant, opmem_addr_t modulus,
                                              opmem_addr_t dest, opmem_addr_t exponent);
    unique case (next_state)
      BD_RANDOM:   return random;
      BD_CONSTANT: return constant;
      BD_MODULUS:  return modulus;
      BD_WRITE:    return dest;
      default:     return exponent;
    endcase
  endfunction

  assign write_state = (state_q == BD_WRITE);

  always_comb begin
    modulus_addr_hold  = modulus_addr_q;
    exponent_addr_hold = exponent_addr_q;
    dest_addr_hold     = dest_addr_q;
    constant_addr_d    = constant_addr_q;
    if (state_q == BD_IDLE) begin
      modulus_addr_hold  = blind_req_i.modulus;
      exponent_addr_hold = blind_req_i.exponent;
      dest_addr_hold     = blind_req_i.dest;
      constant_addr_d    = blind_req_i.constant;
    end else if ((state_q == BD_CONSTANT_RSP) && returned && (term_q == '0)) begin
      constant_addr_d = constant_addr_q + opmem_addr_t'(1);
    end
  end

  assign modulus_addr_step = write_state ? modulus_addr_q + opmem_addr_t'(1) : modulus_addr_hold;
  assign exponent_addr_step = write_state ? exponent_addr_q + opmem_addr_t'(1) : exponent_addr_hold;
  assign dest_addr_step = write_state ? dest_addr_q + opmem_addr_t'(1) : dest_addr_hold;

  assign modulus_addr_d = granted ? modulus_addr_step : modulus_addr_hold;
  assign exponent_addr_d = granted ? exponent_addr_step : exponent_addr_hold;
  assign dest_addr_d = granted ? dest_addr_step : dest_addr_hold;

  assign addr_granted = access_addr(
      step_granted.state,
      random_addr_next,
      constant_addr_d,
      modulus_addr_step,
      dest_addr_step,
      exponent_addr_step
  );
  assign addr_refused = access_addr(
      step_refused.state,
      random_addr_next,
      constant_addr_d,
      modulus_addr_hold,
      dest_addr_hold,
      exponent_addr_hold
  );
  assign addr_d = granted ? addr_granted : addr_refused;

  always_ff @(posedge clk_i) begin
    modulus_addr_q  <= modulus_addr_d;
    exponent_addr_q <= exponent_addr_d;
    dest_addr_q     <= dest_addr_d;
    constant_addr_q <= constant_addr_d;
  end

  // Range of the next index
  // The index is compared in each of the values it can take next, and the
  // grant only selects among the results.
  word_count_t index_next;
  logic        range_hold;
  logic        range_next;
  logic        range_start;
  logic        in_range_d;

  assign index_next  = index_q + word_count_t'(1);
  assign range_hold  = (index_q < words_next);
  assign range_next  = (index_next < words_next);
  assign range_start = (words_next != '0);

  always_comb begin
    if ((state_q == BD_IDLE) && blind_valid_i) in_range_d = range_start;
    else if ((state_q == BD_WRITE) && granted) in_range_d = range_next;
    else in_range_d = range_hold;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q     <= '0;
      in_range_q <= 1'b0;
    end else begin
      addr_q     <= addr_d;
      in_range_q <= in_range_d;
    end
  end

  // Words above the exponent are zero and are not read
  assign reading = (state_q inside {BD_READ, BD_RANDOM, BD_CONSTANT}) ||
                   ((state_q inside {BD_MODULUS, BD_DIGIT}) && in_range_q);
  assign writing = (state_q == BD_WRITE);
  assign granted = (reading || writing) && opmem_gnt_i[addr_q[1:0]];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign opmem_req_o[bank].valid   = (reading || writing) && (addr_q[1:0] == 2'(bank));
    assign opmem_req_o[bank].write   = writing;
    assign opmem_req_o[bank].addr    = addr_q;
    assign opmem_req_o[bank].wdata   = acc_q[WordW-1:0];
    assign opmem_req_o[bank].wparity = 1'b0;
  end

  // A granted write shifts the accumulator and the modulus words in the
  // cycle after, which keeps the grant off their enables. The cycle after a
  // write reads neither, and the modulus word is cleared only at its end.
  logic written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) written_q <= 1'b0;
    else written_q <= writing && granted;
  end

  // Response of the one read in flight, on the bank of its address
  logic  [1:0] rsp_bank_q;
  word_t       rsp_data;

  assign rsp_data = opmem_rsp_i[rsp_bank_q].rdata;
  assign returned = opmem_rsp_i[rsp_bank_q].rvalid;

  // ===========================================================================
  // Multiply
  // ===========================================================================

  word_t mul_a;
  word_t mul_b;

  // p - 1 differs from p only in bit 0 because p is odd. A scalar column k
  // takes t0 n[k], t1 n[k-1] and t2 n[k-2] in turn.
  always_comb begin
    mul_a = random_q;
    mul_b = (index_q == '0) ? {modulus_q[WordW-1:1], 1'b0} : modulus_q;
    if (scalar_q) begin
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

  logic [2*WordW-1:0] product;

  pri_mul64 u_mul (
      .clk_i(clk_i),
      .a_i  (mul_a_q),
      .b_i  (mul_b_q),
      .p_o  (product)
  );

  // ===========================================================================
  // Chunked add
  // ===========================================================================

  // Bit 0 of r is replaced by the inverse of bit 0 of c, so that r + c is
  // odd and the co-Z ladder never meets the point at infinity
  word_t random_odd;

  assign random_odd = {random_q[WordW-1:1], !constant_low_q[0]};

  // Addends: the accumulator, the product and the digit of the column, or
  // c and r for the scalar multiplier
  logic [AccW-1:0] add_x;
  logic [AccW-1:0] add_y;
  logic [AccW-1:0] add_z;
  logic [AccW-1:0] save_sum;
  logic [AccW-1:0] save_carry;
  logic            sum_load;

  always_comb begin
    add_x = acc_q;
    add_y = AccW'(product);
    add_z = (!scalar_q || term_q == '0) ? AccW'(digit_q) : '0;
    if (state_q == BD_CONSTANT_SUM) begin
      add_x = AccW'({constant_high_q, constant_low_q});
      add_y = AccW'(random_odd);
      add_z = '0;
    end
  end

  // Three addends reduce to two. Every sum fits in AccW bits, so the carry
  // out of the top bit is always zero.
  logic [AccW-1:0] majority;

  assign majority = (add_x & add_y) | (add_x & add_z) | (add_y & add_z);
  assign save_sum = add_x ^ add_y ^ add_z;
  assign save_carry = {majority[AccW-2:0], 1'b0};

  // A column loads in the last cycle of the multiply wait, its carries in
  // the add cycle after
  assign sum_load   = ((state_q == BD_MULTIPLY) && (wait_q == WaitW'(MulWait)))
                      || ((state_q == BD_CONSTANT_SUM) && (wait_q == '0));

  logic [Chunks-1:0][ChunkW:0] sum0_q;
  logic [Chunks-1:0][ChunkW:0] sum1_q;

  for (genvar chunk = 0; chunk < Chunks; chunk++) begin : g_chunk
    logic [ChunkW:0] part_a;
    logic [ChunkW:0] part_b;

    assign part_a = {1'b0, save_sum[chunk*ChunkW+:ChunkW]};
    assign part_b = {1'b0, save_carry[chunk*ChunkW+:ChunkW]};

    always_ff @(posedge clk_i) begin
      if (sum_load) begin
        sum0_q[chunk] <= part_a + part_b;
        sum1_q[chunk] <= part_a + part_b + (ChunkW + 1)'(1);
      end
    end
  end

  // Carry into each chunk by a Kogge-Stone prefix over the chunk carries.
  // The carry out with a carry in covers the one without, so the OR form is
  // exact.
  logic [Chunks-1:0] group_gen;
  logic [Chunks-1:0] group_prop;
  logic [Chunks-1:0] column_carry;

  always_comb begin
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      group_gen[chunk]  = sum0_q[chunk][ChunkW];
      group_prop[chunk] = sum1_q[chunk][ChunkW];
    end
    for (int unsigned span = 1; span < Chunks; span = span * 2) begin
      for (int unsigned chunk = Chunks - 1; chunk >= span; chunk--) begin
        group_gen[chunk]  = group_gen[chunk] | (group_prop[chunk] & group_gen[chunk-span]);
        group_prop[chunk] = group_prop[chunk] & group_prop[chunk-span];
      end
    end
    column_carry = {group_gen[Chunks-2:0], 1'b0};
  end

  // The sum c + r has no cycle between its chunk sums and their select, so
  // its chunk carries are formed from c and r in the cycle the sums load.
  // The carry into a bit of the chunk add is its sum bit against both of
  // its reduced addend bits. The low word of c and r are held from the read
  // of the high word on, which takes at least three cycles, so their sum is
  // formed ahead in two registered steps of short adds, and the high word
  // adds only its carry.
  localparam int unsigned PartW = 16;
  localparam int unsigned Parts = WordW / PartW;

  logic [Parts-1:0][PartW:0] constant_part_q;
  logic [  WordW:0]          constant_low_sum;
  logic [  WordW:0]          constant_low_sum_q;

  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int unsigned part = 0; part < Parts; part++) begin
      constant_low_sum[part*PartW+:PartW] = constant_part_q[part][PartW-1:0] + PartW'(carry);
      carry = constant_part_q[part][PartW] || (carry && (&constant_part_q[part][PartW-1:0]));
    end
    constant_low_sum[WordW] = carry;
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < Parts; part++) begin
      constant_part_q[part] <= {1'b0, constant_low_q[part*PartW+:PartW]}
                               + {1'b0, random_odd[part*PartW+:PartW]};
    end
    constant_low_sum_q <= constant_low_sum;
  end

  logic [   WordW:0] constant_high_sum;
  logic [  AccW-1:0] constant_x;
  logic [  AccW-1:0] constant_y;
  logic [  AccW-1:0] constant_sum;
  logic [  AccW-1:0] constant_half;
  logic [  AccW-1:0] constant_shift;
  logic [Chunks-1:0] constant_carry;

  assign constant_high_sum = {1'b0, constant_high_q} + (WordW + 1)'(constant_low_sum_q[WordW]);
  assign constant_sum      = AccW'({constant_high_sum, constant_low_sum_q[WordW-1:0]});
  assign constant_x        = AccW'({constant_high_q, constant_low_q});
  assign constant_y        = AccW'(random_odd);
  assign constant_half     = constant_x ^ constant_y;
  assign constant_shift    = {constant_x[AccW-2:0] & constant_y[AccW-2:0], 1'b0};

  always_comb begin
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      constant_carry[chunk] = constant_sum[chunk*ChunkW] ^ constant_half[chunk*ChunkW]
                              ^ constant_shift[chunk*ChunkW];
    end
  end

  logic [Chunks-1:0] carry_q;

  always_ff @(posedge clk_i) begin
    if (state_q == BD_ADD_LOW) carry_q <= column_carry;
    else if ((state_q == BD_CONSTANT_SUM) && (wait_q == '0)) carry_q <= constant_carry;
  end

  logic [AccW-1:0] sum_total;
  logic            top_carry;

  always_comb begin
    for (int unsigned chunk = 0; chunk < Chunks; chunk++) begin
      sum_total[chunk*ChunkW+:ChunkW] = carry_q[chunk] ? sum1_q[chunk][ChunkW-1:0]
                                                       : sum0_q[chunk][ChunkW-1:0];
    end
    top_carry = carry_q[Chunks-1] ? sum1_q[Chunks-1][ChunkW] : sum0_q[Chunks-1][ChunkW];
  end

  // ===========================================================================
  // Datapath registers
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (state_q == BD_IDLE && blind_valid_i) begin
      scalar_q      <= blind_req_i.scalar;
      words_q       <= blind_req_i.words;
      random_addr_q <= blind_req_i.random;
    end
    if (granted && reading) begin
      rsp_bank_q <= addr_q[1:0];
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

    // Scalar multiplier t = random + c
    if ((state_q == BD_CONSTANT_RSP) && returned) begin
      if (term_q == '0) constant_low_q <= rsp_data;
      else constant_high_q <= rsp_data;
    end
    if ((state_q == BD_CONSTANT_SUM) && (wait_q != '0)) begin
      {term2_q, term1_q, term0_q} <= sum_total[2*WordW:0];
    end

    // Column accumulate, then one word out per write
    if (state_q == BD_RANDOM_RSP) begin
      acc_q           <= '0;
      modulus_prev_q  <= '0;
      modulus_prev2_q <= '0;
    end
    if (state_q == BD_ADD_HIGH) begin
      acc_q <= sum_total;
    end
    if (written_q) begin
      acc_q <= AccW'(acc_q[AccW-1:WordW]);
      if (scalar_q) begin
        modulus_prev_q  <= modulus_q;
        modulus_prev2_q <= modulus_prev_q;
      end
    end
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  assign blind_ready_o = (state_q == BD_IDLE) && !halt_i;

  // Exponent blinding writes words + 2 words, scalar blinding words + 3
  word_count_t last_index;

  assign last_index = words_q + (scalar_q ? word_count_t'(2) : word_count_t'(1));

  // One step of the control for a given grant. It is taken for a granted
  // and a refused request, and the grant selects between the two, so the
  // grant is the last select in front of the state and the address.
  function automatic step_t blind_step(logic grant);
    step_t next;
    next.state      = state_q;
    next.index      = index_q;
    next.wait_count = wait_q;
    next.term       = term_q;
    next.done       = '0;

    unique case (state_q)
      BD_IDLE: begin
        if (blind_valid_i) begin
          next.index = '0;
          next.state = (blind_req_i.op == BL_READ) ? BD_READ : BD_RANDOM;
        end
      end
      BD_READ:        if (grant) next.state = BD_READ_WAIT;
      BD_READ_WAIT: begin
        if (returned) begin
          next.done.valid = 1'b1;
          next.done.data  = rsp_data;
          next.state      = BD_IDLE;
        end
      end
      BD_RANDOM:      if (grant) next.state = BD_RANDOM_RSP;
      BD_RANDOM_RSP: begin
        next.term = '0;
        if (returned) next.state = scalar_q ? BD_CONSTANT : BD_MODULUS;
      end
      BD_CONSTANT:    if (grant) next.state = BD_CONSTANT_RSP;
      BD_CONSTANT_RSP: begin
        next.wait_count = '0;
        if (returned) begin
          next.term  = (term_q == '0) ? 2'd1 : 2'd0;
          next.state = (term_q == '0) ? BD_CONSTANT : BD_CONSTANT_SUM;
        end
      end
      BD_CONSTANT_SUM: begin
        next.wait_count = wait_q + WaitW'(1);
        if (wait_q != '0) next.state = BD_MODULUS;
      end
      BD_MODULUS: begin
        if (!in_range_q) next.state = BD_DIGIT;
        else if (grant) next.state = BD_MODULUS_RSP;
      end
      BD_MODULUS_RSP: if (returned) next.state = BD_DIGIT;
      BD_DIGIT: begin
        next.wait_count = '0;
        if (!in_range_q) next.state = BD_MULTIPLY;
        else if (grant) next.state = BD_DIGIT_RSP;
      end
      BD_DIGIT_RSP: begin
        next.wait_count = '0;
        if (returned) next.state = BD_MULTIPLY;
      end
      BD_MULTIPLY: begin
        next.wait_count = wait_q + WaitW'(1);
        if (wait_q == WaitW'(MulWait)) next.state = BD_ADD_LOW;
      end
      BD_ADD_LOW:     next.state = BD_ADD_HIGH;
      BD_ADD_HIGH: begin
        next.state = BD_WRITE;
        next.term  = '0;
        if (scalar_q && (term_q != LastTerm)) begin
          next.term       = term_q + 2'd1;
          next.wait_count = '0;
          next.state      = BD_MULTIPLY;
        end
      end
      BD_WRITE: begin
        if (grant) begin
          next.index = index_next;
          next.state = BD_MODULUS;
          if (index_q == last_index) begin
            next.done.valid = 1'b1;
            next.state      = BD_IDLE;
          end
        end
      end
      default:        next.state = BD_IDLE;
    endcase

    if (halt_i) begin
      next.state = BD_IDLE;
      next.term  = '0;
      next.done  = '0;
    end
    return next;
  endfunction

  // The function reads the control registers, so it runs in a process
  always_comb begin
    step_granted = blind_step(1'b1);
    step_refused = blind_step(1'b0);
  end

  assign step    = granted ? step_granted : step_refused;
  assign state_d = step.state;
  assign index_d = step.index;
  assign wait_d  = step.wait_count;
  assign term_d  = step.term;
  assign done_d  = step.done;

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

  assign state_q_o    = state_q;
  assign state_d_o    = state_d;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(blind_request, blind_valid_i, blind_ready_o, blind_req_i, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT(
      blind_address_current,
      (state_q inside {BD_MODULUS, BD_DIGIT, BD_WRITE}) |-> (in_range_q == (index_q < words_q)))
  `PRI_ASSERT(next_range_selected, in_range_d == (index_d < words_next))
  `PRI_ASSERT(blind_words_fit, (state_q != BD_IDLE) |-> (words_q <= word_count_t'(MaxWords)))
  `PRI_ASSERT(
      blind_top_word_zero,
      (state_q == BD_WRITE) && !scalar_q && (index_q == words_q + word_count_t'(1)) |-> (acc_q[WordW-1:0] == '0))
  `PRI_ASSERT_KNOWN(blind_done_known, blind_done_o.valid)
  `PRI_ASSERT(scalar_term_range, term_q <= LastTerm)
  `PRI_ASSERT(addend_top_carry_zero, !majority[AccW-1])
  `PRI_ASSERT(
      constant_low_sum_ready,
      (state_q == BD_CONSTANT_SUM) |-> (constant_low_sum_q == {1'b0, constant_low_q} + {1'b0, random_odd}))
  `PRI_ASSERT(
      accumulator_no_overflow,
      ((state_q == BD_ADD_HIGH) || ((state_q == BD_CONSTANT_SUM) && (wait_q != '0))) |-> !top_carry)
  `PRI_ASSERT(accumulator_empty,
              (state_q == BD_WRITE) && (index_q == last_index) |-> (acc_q[AccW-1:WordW] == '0))

endmodule
