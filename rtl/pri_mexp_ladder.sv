// =============================================================================
// pri_mexp_ladder.sv : paired Montgomery ladder over one or two exponents
// =============================================================================

`include "pri_assert.svh"

module pri_mexp_ladder
  import pri_pkg::*;
  import pri_mexp_pkg::*;
(
    input logic clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic              start_i,
    input  logic        [1:0] enable_i,
    input  ladder_cfg_t [1:0] cfg_i,
    output logic              done_o,
    input  logic              halt_i,
    output logic              idle_o,

    output logic             mont_cmd_valid_o,
    output logic             mont_cmd_claim_o,
    input  logic             mont_cmd_ready_i,
    output mont_cmd_t        mont_cmd_o,
    input  logic       [3:0] mont_done_i,
    input  logic       [3:0] mont_place_busy_i,
    input  chain_seq_t       mont_seq_i,

    output logic        read_valid_o,
    output logic        read_claim_o,
    input  logic        read_ready_i,
    output blind_req_t  read_req_o,
    input  blind_done_t read_done_i,

    output logic [StateChkW-1:0] state_o,
    output logic [StateChkW-1:0] state_n_o
);

  localparam int unsigned NumLadders = 2;
  localparam int unsigned BitPosW = 6;
  localparam int unsigned LagW = 8;

  // ===========================================================================
  // Registers
  // ===========================================================================

  ladder_cfg_t [NumLadders-1:0]                   cfg_q;
  logic        [NumLadders-1:0]                   run_q;
  logic        [NumLadders-1:0]                   run_d;
  // Done pulses still owed by each half, the bit and sequence number of
  // the last step issued, and whether a step was issued at all
  logic        [NumLadders-1:0][        1:0][1:0] owed_q;
  logic        [NumLadders-1:0][        1:0][1:0] owed_d;
  logic        [NumLadders-1:0]                   chained_q;
  logic        [NumLadders-1:0]                   chained_d;
  logic        [NumLadders-1:0]                   last_bit_q;
  logic        [NumLadders-1:0]                   last_bit_d;
  chain_seq_t  [NumLadders-1:0]                   last_seq_q;
  chain_seq_t  [NumLadders-1:0]                   last_seq_d;
  logic                                           accepted_q;
  logic        [NumLadders-1:0]                   set_q;
  logic        [NumLadders-1:0]                   set_d;
  size_bits_t  [NumLadders-1:0]                   steps_q;
  size_bits_t  [NumLadders-1:0]                   steps_d;
  logic        [NumLadders-1:0][BitPosW-1:0]      position_q;
  logic        [NumLadders-1:0][BitPosW-1:0]      position_d;
  word_t       [NumLadders-1:0]                   current_q;
  word_t       [NumLadders-1:0]                   current_d;
  logic        [NumLadders-1:0]                   current_valid_q;
  logic        [NumLadders-1:0]                   current_valid_d;
  word_t       [NumLadders-1:0]                   next_q;
  word_t       [NumLadders-1:0]                   next_d;
  logic        [NumLadders-1:0]                   next_valid_q;
  logic        [NumLadders-1:0]                   next_valid_d;
  word_count_t [NumLadders-1:0]                   fetch_index_q;
  word_count_t [NumLadders-1:0]                   fetch_index_d;
  logic        [NumLadders-1:0]                   fetch_more_q;
  logic        [NumLadders-1:0]                   fetch_more_d;

  // Exponent word read in flight and the ladder it belongs to
  logic                                           read_valid_q;
  logic                                           read_valid_d;
  logic                                           read_wait_q;
  logic                                           read_wait_d;
  logic                                           read_owner_q;
  logic                                           read_owner_d;

  // Second ladder held back from the first one's first step
  logic                                           lag_wait_q;
  logic                                           lag_wait_d;
  logic        [      LagW-1:0]                   lag_q;
  logic        [      LagW-1:0]                   lag_d;

  // Array command register and the ladder whose step it carries
  logic                                           cmd_valid_q;
  logic                                           cmd_valid_d;
  logic                                           cmd_owner_q;
  logic                                           cmd_owner_d;
  mont_cmd_t                                      cmd_q;
  mont_cmd_t                                      cmd_d;
  logic                                           active_q;
  logic                                           active_d;
  logic                                           done_q;
  logic                                           done_d;

  // ===========================================================================
  // Step commands
  // ===========================================================================

  // Bit b of the step selects the operand addresses only: A = R_b, B =
  // R_(1-b), C = R_b. Half 0 writes A*B to the new R_(1-b) and half 1 writes
  // A*C to the new R_b, in the other register set.
  function automatic chain_tag_t half_tag(logic half, logic context1, chain_seq_t seq);
    chain_tag_t tag;
    tag.owner    = OWN_MEXP;
    tag.producer = chain_producer_e'({1'b0, half, context1});
    tag.seq      = seq;
    return tag;
  endfunction

  // After the first step every source is the previous step's result, which
  // half 0 holds for R_(1-b) and half 1 for R_b of the previous bit b. The
  // step's own bit picks between them, so only the pick depends on it.
  function automatic mont_cmd_t step_cmd(
      opmem_addr_t [3:0] regs, word_count_t words, logic context1, logic [1:0] mod_id, logic set,
      logic bit_value, logic chained, logic last_bit, chain_seq_t last_seq);
    mont_cmd_t   cmd;
    opmem_addr_t r_bit;
    opmem_addr_t r_other;
    opmem_addr_t n_bit;
    opmem_addr_t n_other;
    r_bit          = bit_value ? regs[{set, 1'b1}] : regs[{set, 1'b0}];
    r_other        = bit_value ? regs[{set, 1'b0}] : regs[{set, 1'b1}];
    n_bit          = bit_value ? regs[{!set, 1'b1}] : regs[{!set, 1'b0}];
    n_other        = bit_value ? regs[{!set, 1'b0}] : regs[{!set, 1'b1}];
    cmd            = '0;
    cmd.op         = MC_PAIR;
    cmd.owner      = OWN_MEXP;
    cmd.slot       = {1'b0, context1};
    cmd.mod_id     = mod_id;
    cmd.words      = words;
    cmd.src_a.addr = r_bit;
    cmd.src_b.addr = r_other;
    cmd.src_c.addr = r_bit;
    cmd.dest_a     = n_other;
    cmd.dest_b     = n_bit;
    if (chained) begin
      cmd.src_a.chain        = 1'b1;
      cmd.src_a.candidate[0] = half_tag(1'b0, context1, last_seq);
      cmd.src_a.candidate[1] = half_tag(1'b1, context1, last_seq);
      cmd.src_a.pick         = (bit_value == last_bit);
      cmd.src_b              = cmd.src_a;
      cmd.src_b.pick         = (bit_value != last_bit);
      cmd.src_b.addr         = r_other;
      cmd.src_c              = cmd.src_a;
    end
    return cmd;
  endfunction

  logic [NumLadders-1:0] bit_value;
  logic [NumLadders-1:0] can_issue;
  logic [NumLadders-1:0] needs_word;
  logic                  issue_any;
  logic                  issue_owner;
  logic                  cmd_accept;
  logic                  read_accept;

  for (genvar k = 0; k < NumLadders; k++) begin : g_ladder
    assign bit_value[k] = current_q[k][position_q[k]];
    // A step is offered once the places of both its slots are empty, one
    // cycle after the step before was taken, so the place shows it
    assign can_issue[k] = run_q[k] && current_valid_q[k] && (steps_q[k] != '0) && !accepted_q &&
        !mont_place_busy_i[{1'b0, cfg_q[k].context1}] &&
        !mont_place_busy_i[{1'b1, cfg_q[k].context1}] && (owed_q[k][0] != 2'd3) &&
        (owed_q[k][1] != 2'd3) && ((k == 0) || (!lag_wait_q && (lag_q == '0)));
    assign needs_word[k] = run_q[k] && fetch_more_q[k] && !next_valid_q[k];
  end

  assign issue_any   = !cmd_valid_q && (|can_issue);
  assign issue_owner = !can_issue[0];
  assign cmd_accept  = mont_cmd_valid_o && mont_cmd_ready_i;
  assign read_accept = read_valid_o && read_ready_i;

  // ===========================================================================
  // Control
  // ===========================================================================

  always_comb begin
    run_d           = run_q;
    owed_d          = owed_q;
    chained_d       = chained_q;
    last_bit_d      = last_bit_q;
    last_seq_d      = last_seq_q;
    set_d           = set_q;
    steps_d         = steps_q;
    position_d      = position_q;
    current_valid_d = current_valid_q;
    next_valid_d    = next_valid_q;
    fetch_index_d   = fetch_index_q;
    fetch_more_d    = fetch_more_q;
    read_valid_d    = read_valid_q && !read_accept;
    read_wait_d     = read_wait_q;
    read_owner_d    = read_owner_q;
    cmd_valid_d     = cmd_valid_q && !cmd_accept;
    cmd_owner_d     = cmd_owner_q;
    cmd_d           = cmd_q;
    active_d        = active_q;
    done_d          = 1'b0;
    lag_wait_d      = lag_wait_q;
    lag_d           = (!lag_wait_q && (lag_q != '0)) ? lag_q - LagW'(1) : lag_q;

    // Start at bit top_bit of word top_word
    // Side by side, the second ladder starts half a step behind the first
    if (start_i && !active_q) begin
      active_d   = 1'b1;
      lag_wait_d = (enable_i == 2'b11);
      lag_d      = '0;
      if ((enable_i == 2'b11) && (cfg_i[1].words > word_count_t'(LagFreeWords))) begin
        lag_d = LagW'({cfg_i[1].words - word_count_t'(LagFreeWords), 3'b000});
      end
      for (int unsigned k = 0; k < NumLadders; k++) begin
        run_d[k]           = enable_i[k];
        owed_d[k]          = '0;
        chained_d[k]       = 1'b0;
        set_d[k]           = 1'b0;
        steps_d[k]         = cfg_i[k].steps;
        position_d[k]      = cfg_i[k].top_bit;
        current_valid_d[k] = 1'b0;
        next_valid_d[k]    = 1'b0;
        fetch_index_d[k]   = cfg_i[k].top_word;
        fetch_more_d[k]    = 1'b1;
      end
    end

    // Word reads, one at a time, ladder 0 first
    if (active_q && !read_valid_q && !read_wait_q && (|needs_word)) begin
      read_valid_d = 1'b1;
      read_owner_d = !needs_word[0];
    end
    if (read_accept) begin
      read_wait_d = 1'b1;
    end
    if (read_wait_q && read_done_i.valid) begin
      read_wait_d = 1'b0;
      if (!current_valid_q[read_owner_q]) begin
        current_valid_d[read_owner_q] = 1'b1;
      end else begin
        next_valid_d[read_owner_q] = 1'b1;
      end
      fetch_index_d[read_owner_q] = fetch_index_q[read_owner_q] - word_count_t'(1);
      fetch_more_d[read_owner_q]  = (fetch_index_q[read_owner_q] != '0);
    end

    // Steps: ladder 0 first when both are ready
    if (issue_any) begin
      cmd_valid_d = 1'b1;
      cmd_owner_d = issue_owner;
      cmd_d = step_cmd(
        cfg_q[issue_owner].regs,
        cfg_q[issue_owner].words,
        cfg_q[issue_owner].context1,
        cfg_q[issue_owner].mod_id,
        set_q[issue_owner],
        bit_value[issue_owner],
        chained_q[issue_owner],
        last_bit_q[issue_owner],
        last_seq_q[issue_owner]
      );
    end
    if (cmd_accept && !cmd_owner_q) lag_wait_d = 1'b0;
    if (cmd_accept) begin
      chained_d[cmd_owner_q]  = 1'b1;
      last_bit_d[cmd_owner_q] = bit_value[cmd_owner_q];
      last_seq_d[cmd_owner_q] = mont_seq_i;
      set_d[cmd_owner_q]      = !set_q[cmd_owner_q];
      steps_d[cmd_owner_q]    = steps_q[cmd_owner_q] - size_bits_t'(1);
      // A word returning in this cycle has already gone to next_valid_d
      if (position_q[cmd_owner_q] == '0) begin
        position_d[cmd_owner_q]      = BitPosW'(WordW - 1);
        current_valid_d[cmd_owner_q] = next_valid_d[cmd_owner_q];
        next_valid_d[cmd_owner_q]    = 1'b0;
      end else begin
        position_d[cmd_owner_q] = position_q[cmd_owner_q] - BitPosW'(1);
      end
    end

    // Both halves of a pair report on their own slot
    for (int unsigned k = 0; k < NumLadders; k++) begin
      for (int unsigned h = 0; h < 2; h++) begin
        owed_d[k][h] = owed_q[k][h] + 2'((cmd_accept && (cmd_owner_q == 1'(k)))) -
            2'(mont_done_i[{1'(h), cfg_q[k].context1}] && (owed_q[k][h] != '0));
      end
    end

    if (active_q && !(|run_q) && !read_valid_q && !read_wait_q) begin
      active_d = 1'b0;
      done_d   = 1'b1;
    end
    for (int unsigned k = 0; k < NumLadders; k++) begin
      if (run_q[k] && (steps_q[k] == '0) && (owed_q[k] == '0)) run_d[k] = 1'b0;
    end

    if (halt_i) begin
      run_d        = '0;
      owed_d       = '0;
      chained_d    = '0;
      read_valid_d = 1'b0;
      read_wait_d  = 1'b0;
      cmd_valid_d  = 1'b0;
      active_d     = 1'b0;
      done_d       = 1'b0;
      lag_wait_d   = 1'b0;
      lag_d        = '0;
    end
  end

  // Word registers
  // A returned word goes to the current word when that is empty and to the
  // next word otherwise, and a step at bit 0 moves the next word up, the
  // word returned in its cycle included. The selects are formed flat from
  // the returning read and the step, so each reaches its 64 bits through
  // one select. The step is taken before halt, because a halt stops the
  // ladders and no word is read again before a start clears the valid flags.
  logic [NumLadders-1:0] word_returned;
  logic [NumLadders-1:0] word_shift;
  logic [NumLadders-1:0] current_from_data;
  logic [NumLadders-1:0] current_from_next;
  logic [NumLadders-1:0] next_from_data;

  always_comb begin
    for (int unsigned k = 0; k < NumLadders; k++) begin
      word_returned[k] = read_wait_q && read_done_i.valid && (read_owner_q == 1'(k));
      word_shift[k] = cmd_valid_q && mont_cmd_ready_i && (cmd_owner_q == 1'(k)) &&
          (position_q[k] == '0);
      next_from_data[k] = word_returned[k] && current_valid_q[k];
      current_from_data[k] = word_returned[k] && (word_shift[k] == current_valid_q[k]);
      current_from_next[k] = word_shift[k] && !next_from_data[k];

      current_d[k] = current_from_data[k] ? read_done_i.data :
                     current_from_next[k] ? next_q[k] : current_q[k];
      next_d[k] = next_from_data[k] ? read_done_i.data : next_q[k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i && !active_q) cfg_q <= cfg_i;
    current_q     <= current_d;
    next_q        <= next_d;
    cmd_q         <= cmd_d;
    last_seq_q    <= last_seq_d;
    steps_q       <= steps_d;
    fetch_index_q <= fetch_index_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q           <= '0;
      owed_q          <= '0;
      chained_q       <= '0;
      last_bit_q      <= '0;
      accepted_q      <= 1'b0;
      set_q           <= '0;
      position_q      <= '0;
      current_valid_q <= '0;
      next_valid_q    <= '0;
      fetch_more_q    <= '0;
      read_valid_q    <= 1'b0;
      read_wait_q     <= 1'b0;
      read_owner_q    <= 1'b0;
      cmd_valid_q     <= 1'b0;
      cmd_owner_q     <= 1'b0;
      active_q        <= 1'b0;
      done_q          <= 1'b0;
      lag_wait_q      <= 1'b0;
      lag_q           <= '0;
    end else begin
      run_q           <= run_d;
      owed_q          <= owed_d;
      chained_q       <= chained_d;
      last_bit_q      <= last_bit_d;
      accepted_q      <= cmd_accept;
      set_q           <= set_d;
      position_q      <= position_d;
      current_valid_q <= current_valid_d;
      next_valid_q    <= next_valid_d;
      fetch_more_q    <= fetch_more_d;
      read_valid_q    <= read_valid_d;
      read_wait_q     <= read_wait_d;
      read_owner_q    <= read_owner_d;
      cmd_valid_q     <= cmd_valid_d;
      cmd_owner_q     <= cmd_owner_d;
      active_q        <= active_d;
      done_q          <= done_d;
      lag_wait_q      <= lag_wait_d;
      lag_q           <= lag_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign mont_cmd_valid_o = cmd_valid_q && !halt_i;
  assign mont_cmd_claim_o = cmd_valid_q;
  assign mont_cmd_o = cmd_q;
  assign read_valid_o = read_valid_q && !halt_i;
  assign read_claim_o = read_valid_q;
  assign read_req_o = '{
          op: BL_READ,
          scalar: 1'b0,
          words: '0,
          exponent: cfg_q[read_owner_q].exponent + opmem_addr_t'(fetch_index_q[read_owner_q]),
          modulus: '0,
          random: '0,
          constant: '0,
          dest: '0
      };
  assign done_o = done_q;
  assign idle_o = !active_q;

  // Control state and its complement copy. The state is wider than the
  // copy port, so its top bits are folded onto the low ones, the complement
  // side with the top bits inverted back, which keeps the pair complementary.
  localparam int unsigned LadderStateW = 40;

  logic [LadderStateW-1:0] state_full_q;
  logic [LadderStateW-1:0] state_full_d;
  (* keep *)logic [LadderStateW-1:0] state_copy_n_q;
  logic [   StateChkW-1:0] state_q;
  logic [   StateChkW-1:0] state_n;

  assign state_full_q = LadderStateW'({
    run_q,
    owed_q,
    chained_q,
    last_bit_q,
    accepted_q,
    set_q,
    current_valid_q,
    next_valid_q,
    fetch_more_q,
    read_valid_q,
    read_wait_q,
    read_owner_q,
    cmd_valid_q,
    cmd_owner_q,
    active_q,
    done_q,
    lag_wait_q,
    lag_q
  });
  assign state_full_d = LadderStateW'({
    run_d,
    owed_d,
    chained_d,
    last_bit_d,
    cmd_accept,
    set_d,
    current_valid_d,
    next_valid_d,
    fetch_more_d,
    read_valid_d,
    read_wait_d,
    read_owner_d,
    cmd_valid_d,
    cmd_owner_d,
    active_d,
    done_d,
    lag_wait_d,
    lag_d
  });

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_copy_n_q <= '1;
    end else begin
      state_copy_n_q <= ~state_full_d;
    end
  end

  logic [LadderStateW-StateChkW-1:0] state_top;
  logic [LadderStateW-StateChkW-1:0] state_top_n;

  assign state_top   = state_full_q[LadderStateW-1:StateChkW];
  assign state_top_n = ~state_copy_n_q[LadderStateW-1:StateChkW];
  assign state_q     = state_full_q[StateChkW-1:0] ^ StateChkW'(state_top);
  assign state_n     = state_copy_n_q[StateChkW-1:0] ^ StateChkW'(state_top_n);

  assign state_o     = state_q;
  assign state_n_o   = state_n;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(ladder_cmd, mont_cmd_valid_o, mont_cmd_ready_i, mont_cmd_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT_HANDSHAKE(ladder_read, read_valid_o, read_ready_i, read_req_o, clk_i,
                        (rst_ni && !halt_i))
  `PRI_ASSERT(ladder_start_idle, start_i |-> idle_o)
  `PRI_ASSERT(
      ladder_pair_size,
      cmd_valid_q |-> (cmd_q.words <= word_count_t'(MaxWords)) && (!cmd_q.slot[0] || cmd_q.words <= word_count_t'(DualMaxWords)))
  `PRI_ASSERT(ladder_word_ready, cmd_accept |-> current_valid_q[cmd_owner_q])
  `PRI_ASSERT(ladder_state_copy, state_copy_n_q == ~state_full_q)

endmodule
