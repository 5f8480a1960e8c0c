// =============================================================================
// pri_malu.sv : group-serial modular ALU
// =============================================================================

module pri_malu
  import pri_pkg::*;
  import pri_malu_pkg::*;
(
    input  logic            clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic            cmd_valid_i,
    output logic            cmd_ready_o,
    input  malu_cmd_t       cmd_i,
    output malu_done_t      done_o,
    input  logic            halt_i,
    output logic            idle_o,
    output opmem_port_req_t opmem_req_o,
    input  opmem_port_gnt_t opmem_gnt_i,
    input  opmem_port_rsp_t opmem_rsp_i,
    output state_chk_t      state_chk_o
);

  `include "pri_assert.svh"

  // ===========================================================================
  // Local types
  // ===========================================================================

  localparam int unsigned NumEntries = 2;
  localparam int unsigned StateW = 27;

  // ===========================================================================
  // Command entries
  // ===========================================================================

  logic      [NumEntries-1:0] entry_valid_q;
  logic      [NumEntries-1:0] entry_valid_d;
  logic      [NumEntries-1:0] entry_computed_q;
  logic      [NumEntries-1:0] entry_computed_d;
  malu_cmd_t                  entry_cmd_q      [NumEntries];
  cand_t                      entry_cand_q     [NumEntries];
  logic                       entry_top_q      [NumEntries];
  flags_t                     entry_flags_q    [NumEntries];
  logic                       alloc_q;
  logic                       alloc_d;
  logic                       accept;
  logic                       r_valid_q;

  assign cmd_ready_o = !r_valid_q && !entry_valid_q[alloc_q] && !halt_i;
  assign accept      = cmd_valid_i && cmd_ready_o;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      entry_cmd_q[alloc_q] <= cmd_i;
    end
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================

  // A newly accepted command issues its first read in the cycle it is
  // accepted, which saves a cycle of L_a.
  logic        r_valid_d;
  logic        r_entry_q;
  logic        r_entry_d;
  group_t      r_group_q;
  group_t      r_group_d;
  operand_t    r_operand_q;
  operand_t    r_operand_d;
  lanes_t      r_lanes_q;
  lanes_t      r_lanes_d;

  logic        r_active;
  logic        r_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // Each stage uses only some fields of the command and its decode
  malu_cmd_t   r_cmd;
  decode_t     r_decode;
  /* verilator lint_on UNUSEDSIGNAL */
  group_t      r_group;
  operand_t    r_operand;
  lanes_t      r_lanes;
  lanes_t      r_needed;
  lanes_t      r_request;
  lanes_t      r_granted;
  lanes_t      r_lanes_now;
  logic        r_operand_done;
  logic        r_last_operand;
  logic        r_last_group;
  opmem_addr_t r_base;
  tag_t        r_tag;
  lanes_t      w_request;

  assign r_active  = r_valid_q || accept;
  assign r_entry   = r_valid_q ? r_entry_q : alloc_q;
  assign r_cmd     = r_valid_q ? entry_cmd_q[r_entry_q] : cmd_i;
  assign r_group   = r_valid_q ? r_group_q : '0;
  assign r_operand = r_valid_q ? r_operand_q : '0;
  assign r_lanes   = r_valid_q ? r_lanes_q : '0;
  assign r_decode  = decode(r_cmd.op);

  // Operands may start on any word, so lane j holds word (j - base) mod 4 of
  // the group and lanes below the base offset read the next row
  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      r_needed[lane] = word_count_t'({r_group, lane_t'(lane) - r_base[LaneW-1:0]}) < r_cmd.words;
    end
  end

  always_comb begin
    case (r_operand)
      2'd1:    r_base = r_cmd.src_b;
      2'd2:    r_base = r_cmd.src_c;
      default: r_base = r_cmd.src_a;
    endcase
  end

  // Writes of the older command own their lanes first
  assign r_request = (r_active && !halt_i && (r_decode.operands != 2'd0)) ?
      (r_needed & ~r_lanes & ~w_request) : '0;
  assign r_granted = r_request & opmem_gnt_i;
  assign r_lanes_now = r_lanes | r_granted | ~r_needed;
  assign r_operand_done = (&r_lanes_now) || (r_decode.operands == 2'd0);
  assign r_last_operand = (r_decode.operands == 2'd0) ||
      (r_operand == operand_t'(r_decode.operands - 2'd1));
  assign r_last_group = (r_group == last_group(r_cmd.words));

  always_comb begin
    r_tag          = '0;
    r_tag.valid    = r_active && !halt_i && ((|r_granted) || (r_decode.operands == 2'd0));
    r_tag.entry    = r_entry;
    r_tag.group    = r_group;
    r_tag.operand  = r_operand;
    r_tag.lanes    = r_granted;
    r_tag.complete = r_operand_done && r_last_operand;
    r_tag.last     = r_last_group;
  end

  always_comb begin
    r_valid_d   = r_valid_q;
    r_entry_d   = r_entry_q;
    r_group_d   = r_group_q;
    r_operand_d = r_operand_q;
    r_lanes_d   = r_lanes_q;
    if (halt_i) begin
      r_valid_d   = 1'b0;
      r_group_d   = '0;
      r_operand_d = '0;
      r_lanes_d   = '0;
    end else if (r_active) begin
      r_valid_d   = 1'b1;
      r_entry_d   = r_entry;
      r_group_d   = r_group;
      r_operand_d = r_operand;
      r_lanes_d   = r_lanes_now;
      if (r_operand_done) begin
        r_lanes_d = '0;
        if (r_last_operand) begin
          r_operand_d = '0;
          if (r_last_group) begin
            r_valid_d = 1'b0;
            r_group_d = '0;
          end else begin
            r_group_d = r_group + group_t'(1);
          end
        end else begin
          r_operand_d = r_operand + operand_t'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Read data return
  // ===========================================================================

  tag_t                                  tag_q   [OpmemReadLat];
  tag_t                                  arrival;
  word_t                                 stage_q [ NumOperands] [NumBanks];
  word_t                                 by_lane [ NumOperands] [NumBanks];
  lane_t                                 rotate  [ NumOperands];
  word_t [NumOperands-1:0][NumBanks-1:0] operand;

  assign arrival = tag_q[OpmemReadLat-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < OpmemReadLat; index++) begin
        tag_q[index] <= '0;
      end
    end else if (halt_i) begin
      for (int unsigned index = 0; index < OpmemReadLat; index++) begin
        tag_q[index] <= '0;
      end
    end else begin
      tag_q[0] <= r_tag;
      for (int unsigned index = 1; index < OpmemReadLat; index++) begin
        tag_q[index] <= tag_q[index-1];
      end
    end
  end

  // Lanes arriving now bypass the staging registers
  always_comb begin
    for (int unsigned slot = 0; slot < NumOperands; slot++) begin
      for (int unsigned lane = 0; lane < NumBanks; lane++) begin
        by_lane[slot][lane] = stage_q[slot][lane];
        if (arrival.valid && (arrival.operand == operand_t'(slot)) && arrival.lanes[lane]) begin
          by_lane[slot][lane] = opmem_rsp_i[lane].rdata;
        end
      end
    end
  end

  // Word p of the group came from lane (p + base) mod 4
  assign rotate[0] = entry_cmd_q[arrival.entry].src_a[LaneW-1:0];
  assign rotate[1] = entry_cmd_q[arrival.entry].src_b[LaneW-1:0];
  assign rotate[2] = entry_cmd_q[arrival.entry].src_c[LaneW-1:0];

  always_comb begin
    for (int unsigned slot = 0; slot < NumOperands; slot++) begin
      for (int unsigned position = 0; position < NumBanks; position++) begin
        operand[slot][position] = by_lane[slot][lane_t'(position)+rotate[slot]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NumOperands; slot++) begin
      for (int unsigned lane = 0; lane < NumBanks; lane++) begin
        if (halt_i) begin
          stage_q[slot][lane] <= '0;
        end else begin
          stage_q[slot][lane] <= by_lane[slot][lane];
        end
      end
    end
  end

  // ===========================================================================
  // Modulus store
  // ===========================================================================

  word_t                      modulus_q      [2][MaxWords];
  logic                       g1_fire;
  /* verilator lint_off UNUSEDSIGNAL */
  // Partly used, as in the read stage
  malu_cmd_t                  g1_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  decode_t                    g1_decode;
  word_t       [NumBanks-1:0] g1_modulus;
  logic                       g1_modulus_top;
  word_index_t                g1_top_index;

  assign g1_fire      = arrival.valid && arrival.complete;
  assign g1_cmd       = entry_cmd_q[arrival.entry];
  assign g1_decode    = decode(g1_cmd.op);
  assign g1_top_index = word_index_t'({arrival.group, lane_t'(0)}) - word_index_t'(1);

  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      g1_modulus[lane] = modulus_q[g1_cmd.mod_context][{arrival.group, lane_t'(lane)}];
    end
    g1_modulus_top = (arrival.group != '0) && modulus_q[g1_cmd.mod_context][g1_top_index][WordW-1];
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned ctx = 0; ctx < 2; ctx++) begin
      for (int unsigned index = 0; index < MaxWords; index++) begin
        if (halt_i) begin
          modulus_q[ctx][index] <= '0;
        end else if (g1_fire && g1_decode.load_mod && (g1_cmd.mod_context == 1'(ctx)) &&
                     (word_index_t'(index) >> LaneW) == word_index_t'(arrival.group)) begin
          modulus_q[ctx][index] <= operand[0][index%NumBanks];
        end
      end
    end
  end

  // ===========================================================================
  // Sum stage
  // ===========================================================================

  logic                                g1_odd;
  logic                                odd_q;
  logic   [NumCands-1:0]               g1_neg_mod;
  word_t  [NumCands-1:0][NumBanks-1:0] sum0;
  word_t  [NumCands-1:0][NumBanks-1:0] sum1;
  logic   [NumCands-1:0][NumBanks-1:0] carry0;
  logic   [NumCands-1:0][NumBanks-1:0] carry1;
  count_t [NumCands-1:0][NumBanks-1:0] spill_count;
  logic   [NumCands-1:0]               spill1_out;
  logic   [NumCands-1:0]               spill2_out;
  logic   [NumCands-1:0]               spill1_q;
  logic   [NumCands-1:0]               spill2_q;

  assign g1_odd = (arrival.group == '0) ? operand[0][0][0] : odd_q;

  pri_malu_sum u_sum (
      .decode_i     (g1_decode),
      .group_i      (arrival.group),
      .select_i     (g1_cmd.select),
      .imm_index_i  (g1_cmd.imm_index),
      .imm_value_i  (g1_cmd.imm_value),
      .odd_i        (g1_odd),
      .operand_i    (operand),
      .modulus_i    (g1_modulus),
      .modulus_top_i(g1_modulus_top),
      .spill1_i     (spill1_q),
      .spill2_i     (spill2_q),
      .neg_mod_o    (g1_neg_mod),
      .sum0_o       (sum0),
      .sum1_o       (sum1),
      .carry0_o     (carry0),
      .carry1_o     (carry1),
      .spill_count_o(spill_count),
      .spill1_o     (spill1_out),
      .spill2_o     (spill2_out)
  );

  // Sum stage registers
  logic    g2_valid_q;
  logic    g2_entry_q;
  group_t  g2_group_q;
  logic    g2_last_q;
  lanes_t  g2_needed_q;
  lane_t   g2_final_lane_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Partly used, as in the read stage
  decode_t g2_decode_q;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t   g2_sum0_q       [NumCands] [NumBanks];
  word_t   g2_sum1_q       [NumCands] [NumBanks];
  logic    g2_carry0_q     [NumCands] [NumBanks];
  logic    g2_carry1_q     [NumCands] [NumBanks];
  count_t  g2_spill_q      [NumCands] [NumBanks];
  logic    g2_neg_mod_q    [NumCands];
  logic    g2_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g2_valid_q <= 1'b0;
    end else begin
      g2_valid_q <= g1_fire && !halt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (halt_i) begin
      g2_entry_q      <= 1'b0;
      g2_group_q      <= '0;
      g2_last_q       <= 1'b0;
      g2_needed_q     <= '0;
      g2_final_lane_q <= '0;
      g2_decode_q     <= '0;
      g2_odd_q        <= 1'b0;
      odd_q           <= 1'b0;
      for (int unsigned cand = 0; cand < NumCands; cand++) begin
        spill1_q[cand]     <= 1'b0;
        spill2_q[cand]     <= 1'b0;
        g2_neg_mod_q[cand] <= 1'b0;
        for (int unsigned lane = 0; lane < NumBanks; lane++) begin
          g2_sum0_q[cand][lane]   <= '0;
          g2_sum1_q[cand][lane]   <= '0;
          g2_carry0_q[cand][lane] <= 1'b0;
          g2_carry1_q[cand][lane] <= 1'b0;
          g2_spill_q[cand][lane]  <= '0;
        end
      end
    end else if (g1_fire) begin
      g2_entry_q      <= arrival.entry;
      g2_group_q      <= arrival.group;
      g2_last_q       <= arrival.last;
      g2_needed_q     <= lanes_needed(arrival.group, g1_cmd.words);
      g2_final_lane_q <= lane_t'(g1_cmd.words - word_count_t'(1));
      g2_decode_q     <= g1_decode;
      g2_odd_q        <= g1_odd;
      odd_q           <= g1_odd;
      for (int unsigned cand = 0; cand < NumCands; cand++) begin
        spill1_q[cand]     <= spill1_out[cand];
        spill2_q[cand]     <= spill2_out[cand];
        g2_neg_mod_q[cand] <= g1_neg_mod[cand];
        for (int unsigned lane = 0; lane < NumBanks; lane++) begin
          g2_sum0_q[cand][lane]   <= sum0[cand][lane];
          g2_sum1_q[cand][lane]   <= sum1[cand][lane];
          g2_carry0_q[cand][lane] <= carry0[cand][lane];
          g2_carry1_q[cand][lane] <= carry1[cand][lane];
          g2_spill_q[cand][lane]  <= spill_count[cand][lane];
        end
      end
    end
  end

  // ===========================================================================
  // Carry stage
  // ===========================================================================

  logic   carry_q     [  NumCands];
  logic   chain       [  NumCands] [NumBanks+1];
  word_t  g2_sum      [  NumCands] [  NumBanks];
  logic   g2_nonneg   [  NumCands];
  count_t g2_negatives[  NumCands];
  count_t g2_exit     [  NumCands];
  logic   g2_zero;
  logic   zero_q;
  logic   g2_top;
  cand_t  g2_cand;
  word_t  buffer_q    [NumEntries] [  NumCands] [MaxWords];

  always_comb begin
    for (int unsigned cand = 0; cand < NumCands; cand++) begin
      chain[cand][0] = (g2_group_q == '0) ? g2_neg_mod_q[cand] : carry_q[cand];
      for (int unsigned lane = 0; lane < NumBanks; lane++) begin
        g2_sum[cand][lane] = chain[cand][lane] ? g2_sum1_q[cand][lane] : g2_sum0_q[cand][lane];
        chain[cand][lane+1] = chain[cand][lane] ? g2_carry1_q[cand][lane] : g2_carry0_q[cand][lane];
      end
      g2_negatives[cand] = count_t'(g2_decode_q.use_b && g2_decode_q.neg_b) +
          count_t'(g2_decode_q.use_c) + count_t'(g2_neg_mod_q[cand]);
      // The candidate is not negative when what left the top word covers the
      // borrows of the negated operands.
      g2_exit[cand] = g2_spill_q[cand][g2_final_lane_q] +
          count_t'(chain[cand][count_t'(g2_final_lane_q)+count_t'(1)]);
      g2_nonneg[cand] = (g2_exit[cand] >= g2_negatives[cand]);
    end
  end

  always_comb begin
    g2_zero = (g2_group_q == '0) || zero_q;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      if (g2_needed_q[lane] && (g2_sum[0][lane] != '0)) begin
        g2_zero = 1'b0;
      end
    end
    g2_top = g2_exit[0][0];
    if (!g2_decode_q.modular || g2_nonneg[0]) begin
      g2_cand = 2'd0;
    end else if (g2_nonneg[1]) begin
      g2_cand = 2'd1;
    end else begin
      g2_cand = 2'd2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (halt_i) begin
      zero_q <= 1'b0;
      for (int unsigned cand = 0; cand < NumCands; cand++) begin
        carry_q[cand] <= 1'b0;
      end
    end else if (g2_valid_q) begin
      zero_q <= g2_zero;
      for (int unsigned cand = 0; cand < NumCands; cand++) begin
        carry_q[cand] <= chain[cand][NumBanks];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      for (int unsigned cand = 0; cand < NumCands; cand++) begin
        for (int unsigned index = 0; index < MaxWords; index++) begin
          if (halt_i) begin
            buffer_q[entry][cand][index] <= '0;
          end else if (g2_valid_q && (g2_entry_q == 1'(entry)) &&
                       ((word_index_t'(index) >> LaneW) == word_index_t'(g2_group_q))) begin
            buffer_q[entry][cand][index] <= g2_sum[cand][index%NumBanks];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      if (halt_i) begin
        entry_cand_q[entry]  <= '0;
        entry_top_q[entry]   <= 1'b0;
        entry_flags_q[entry] <= '0;
      end else if (g2_valid_q && g2_last_q && (g2_entry_q == 1'(entry))) begin
        entry_cand_q[entry]        <= g2_cand;
        entry_top_q[entry]         <= g2_top;
        entry_flags_q[entry]       <= '0;
        entry_flags_q[entry].zero  <= g2_zero;
        entry_flags_q[entry].odd   <= g2_odd_q;
        entry_flags_q[entry].less  <= !g2_nonneg[0];
        entry_flags_q[entry].equal <= g2_zero;
      end
    end
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================

  logic       w_entry_q;
  logic       w_entry_d;
  group_t     w_group_q;
  group_t     w_group_d;
  lanes_t     w_lanes_q;
  lanes_t     w_lanes_d;
  logic       w_active;
  /* verilator lint_off UNUSEDSIGNAL */
  // Partly used, as in the read stage
  malu_cmd_t  w_cmd;
  decode_t    w_decode;
  /* verilator lint_on UNUSEDSIGNAL */
  lanes_t     w_needed;
  lanes_t     w_granted;
  lanes_t     w_lanes_now;
  logic       w_group_done;
  logic       w_finish;
  word_t      w_data       [NumBanks];
  cand_t      w_cand;
  malu_done_t done_q;
  malu_done_t done_d;

  assign w_active = entry_valid_q[w_entry_q] && entry_computed_q[w_entry_q] && !halt_i;
  assign w_cmd = entry_cmd_q[w_entry_q];
  assign w_decode = decode(w_cmd.op);
  assign w_needed = lanes_needed(w_group_q, w_cmd.words);
  assign w_cand = entry_cand_q[w_entry_q];
  assign w_request = (w_active && w_decode.writes) ? (w_needed & ~w_lanes_q) : '0;
  assign w_granted = w_request & opmem_gnt_i;
  assign w_lanes_now = w_lanes_q | w_granted | ~w_needed;
  assign w_group_done = (&w_lanes_now) || !w_decode.writes;
  assign w_finish = w_active && w_group_done && (!w_decode.writes || (w_group_q == last_group(
      w_cmd.words
  )));

  // Halving shifts the sum right by one across words
  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      word_index_t index;
      word_index_t next;
      logic        high;
      index = {w_group_q, lane_t'(lane)};
      next = index + word_index_t'(1);
      high  = (word_count_t'(index) == w_cmd.words - word_count_t'(1)) ? entry_top_q[w_entry_q] :
          buffer_q[w_entry_q][0][next][0];
      if (w_decode.halve) begin
        w_data[lane] = {high, buffer_q[w_entry_q][0][index][WordW-1:1]};
      end else if (w_cand == 2'd2) begin
        w_data[lane] = buffer_q[w_entry_q][2][index];
      end else if (w_cand == 2'd1) begin
        w_data[lane] = buffer_q[w_entry_q][1][index];
      end else begin
        w_data[lane] = buffer_q[w_entry_q][0][index];
      end
    end
  end

  always_comb begin
    w_entry_d = w_entry_q;
    w_group_d = w_group_q;
    w_lanes_d = w_lanes_q;
    done_d    = '0;
    if (halt_i) begin
      w_entry_d = 1'b0;
      w_group_d = '0;
      w_lanes_d = '0;
    end else if (w_active) begin
      w_lanes_d = w_lanes_now;
      if (w_group_done) begin
        w_lanes_d = '0;
        w_group_d = w_group_q + group_t'(1);
      end
      if (w_finish) begin
        w_entry_d    = !w_entry_q;
        w_group_d    = '0;
        done_d.valid = 1'b1;
        case (w_cmd.op)
          MA_CMP: begin
            done_d.less  = entry_flags_q[w_entry_q].less;
            done_d.equal = entry_flags_q[w_entry_q].equal;
          end
          MA_ZERO: begin
            done_d.zero = entry_flags_q[w_entry_q].zero;
            done_d.odd  = entry_flags_q[w_entry_q].odd;
          end
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Operand-memory port
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      opmem_req_o[lane] = '0;
      if (w_request[lane]) begin
        opmem_req_o[lane].valid = 1'b1;
        opmem_req_o[lane].write = 1'b1;
        opmem_req_o[lane].addr = {
          w_cmd.dest[OpmemAddrW-1:LaneW] + (OpmemAddrW - LaneW)'(w_group_q), lane_t'(lane)
        };
        opmem_req_o[lane].wdata = w_data[lane];
      end else if (r_request[lane]) begin
        opmem_req_o[lane].valid = 1'b1;
        opmem_req_o[lane].addr = {
          r_base[OpmemAddrW-1:LaneW] + (OpmemAddrW - LaneW)'(r_group) +
              (OpmemAddrW - LaneW)'(lane_t'(lane) < r_base[LaneW-1:0]),
          lane_t'(lane)
        };
      end
    end
  end

  // ===========================================================================
  // Control registers
  // ===========================================================================

  always_comb begin
    entry_valid_d    = entry_valid_q;
    entry_computed_d = entry_computed_q;
    alloc_d          = alloc_q;
    if (halt_i) begin
      entry_valid_d    = '0;
      entry_computed_d = '0;
      alloc_d          = 1'b0;
    end else begin
      if (accept) begin
        entry_valid_d[alloc_q] = 1'b1;
        alloc_d                = !alloc_q;
      end
      if (g2_valid_q && g2_last_q) begin
        entry_computed_d[g2_entry_q] = 1'b1;
      end
      if (w_finish) begin
        entry_valid_d[w_entry_q]    = 1'b0;
        entry_computed_d[w_entry_q] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q    <= '0;
      entry_computed_q <= '0;
      alloc_q          <= 1'b0;
      r_valid_q        <= 1'b0;
      r_entry_q        <= 1'b0;
      r_group_q        <= '0;
      r_operand_q      <= '0;
      r_lanes_q        <= '0;
      w_entry_q        <= 1'b0;
      w_group_q        <= '0;
      w_lanes_q        <= '0;
      done_q           <= '0;
    end else begin
      entry_valid_q    <= entry_valid_d;
      entry_computed_q <= entry_computed_d;
      alloc_q          <= alloc_d;
      r_valid_q        <= r_valid_d;
      r_entry_q        <= r_entry_d;
      r_group_q        <= r_group_d;
      r_operand_q      <= r_operand_d;
      r_lanes_q        <= r_lanes_d;
      w_entry_q        <= w_entry_d;
      w_group_q        <= w_group_d;
      w_lanes_q        <= w_lanes_d;
      done_q           <= done_d;
    end
  end

  assign done_o = done_q;
  assign idle_o = !(|entry_valid_q) && !g2_valid_q;

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  logic [StateW-1:0] state_q;
  logic [StateW-1:0] state_d;
  (* keep *)logic [StateW-1:0] state_copy_n_q;

  assign state_q = {
    entry_valid_q,
    entry_computed_q,
    alloc_q,
    r_valid_q,
    r_entry_q,
    r_group_q,
    r_operand_q,
    r_lanes_q,
    w_entry_q,
    w_group_q,
    w_lanes_q,
    done_q.valid
  };
  assign state_d = {
    entry_valid_d,
    entry_computed_d,
    alloc_d,
    r_valid_d,
    r_entry_d,
    r_group_d,
    r_operand_d,
    r_lanes_d,
    w_entry_d,
    w_group_d,
    w_lanes_d,
    done_d.valid
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_copy_n_q <= '1;
    end else begin
      state_copy_n_q <= ~state_d;
    end
  end

  assign state_chk_o.value   = {(StateChkW - StateW)'(0), state_q};
  assign state_chk_o.value_n = {{(StateChkW - StateW) {1'b1}}, state_copy_n_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A halt lets the issuer drop its command
  `PRI_ASSERT_HANDSHAKE(cmd_handshake, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, (rst_ni && !halt_i))
  `PRI_ASSERT_KNOWN(done_known, done_o.valid)

  `PRI_ASSERT(
      cmd_words_range,
      cmd_valid_i |-> (cmd_i.words >= word_count_t'(MinWords)) && (cmd_i.words <= word_count_t'(MaxWords)))
  `PRI_ASSERT(cmd_dest_aligned, cmd_valid_i |-> (cmd_i.dest[LaneW-1:0] == '0))
  `PRI_ASSERT(cmd_known_op, cmd_valid_i |-> (cmd_i.op inside {[MA_LOAD_MOD : MA_COPY]}))

  for (genvar lane = 0; lane < NumBanks; lane++) begin : g_lane_checks
    `PRI_ASSERT(read_data_returned,
                (arrival.valid && arrival.lanes[lane]) |-> opmem_rsp_i[lane].rvalid)
  end

  `PRI_ASSERT(state_copy_matches, state_copy_n_q == ~state_q)

endmodule
