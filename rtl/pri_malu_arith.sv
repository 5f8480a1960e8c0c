// =============================================================================
// pri_malu_arith.sv : sum and carry stages of the modular ALU
// =============================================================================

module pri_malu_arith
  import pri_pkg::*;
  import pri_malu_pkg::*;
(
    input  logic                          clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          halt_i,
    input  logic                          fire_i,
    input  tag_t                          tag_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Each stage uses only some fields of the command and its decode
    input  malu_cmd_t                     sum_cmd_i,
    input  decode_t                       sum_decode_i,
    input  malu_cmd_t                     carry_cmd_i,
    input  decode_t                       carry_decode_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  group_data_t [NumOperands-1:0] operand_i,
    input  group_data_t                   modulus_i,
    output logic                          entry_o,
    output logic                          push_o,
    output group_t                        group_o,
    output write_t                        write_o
);

  `include "pri_assert.svh"

  // ===========================================================================
  // Sum stage
  // ===========================================================================

  logic                                               g1_odd;
  chunk_t [NumCands-1:0][NumBanks-1:0][NumChunks-1:0] sum0;
  chunk_t [NumCands-1:0][NumBanks-1:0][NumChunks-1:0] sum1;
  logic   [NumCands-1:0][NumBanks-1:0][NumChunks-1:0] carry0;
  logic   [NumCands-1:0][NumBanks-1:0][NumChunks-1:0] carry1;
  count_t [NumCands-1:0][NumBanks-1:0]                spill_count;
  logic   [NumCands-1:0]                              spill1_out;
  logic   [NumCands-1:0]                              spill2_out;
  logic   [NumCands-1:0]                              spill1_q;
  logic   [NumCands-1:0]                              spill2_q;
  logic                                               g2_odd_q;
  logic                                               mod_top_q;

  assign g1_odd = ((tag_i.group == '0) && !tag_i.flush) ? operand_i[0][0][0] : g2_odd_q;

  pri_malu_sum u_sum (
      .decode_i     (sum_decode_i),
      .group_i      (tag_i.group),
      .select_i     (sum_cmd_i.select),
      .imm_index_i  (sum_cmd_i.imm_index),
      .imm_value_i  (sum_cmd_i.imm_value),
      .operand_i    (operand_i),
      .modulus_i    (modulus_i),
      .modulus_top_i(mod_top_q && (tag_i.group != '0)),
      .spill1_i     (spill1_q),
      .spill2_i     (spill2_q),
      .sum0_o       (sum0),
      .sum1_o       (sum1),
      .carry0_o     (carry0),
      .carry1_o     (carry1),
      .spill_count_o(spill_count),
      .spill1_o     (spill1_out),
      .spill2_o     (spill2_out)
  );

  // Sum stage registers
  logic                                               g2_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The read fields of the tag end here
  tag_t                                               g2_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  chunk_t [NumCands-1:0][NumBanks-1:0][NumChunks-1:0] g2_sum0_q;
  chunk_t [NumCands-1:0][NumBanks-1:0][NumChunks-1:0] g2_sum1_q;
  logic   [NumCands-1:0][NumBanks-1:0][NumChunks-1:0] g2_carry0_q;
  logic   [NumCands-1:0][NumBanks-1:0][NumChunks-1:0] g2_carry1_q;
  count_t [NumCands-1:0][NumBanks-1:0]                g2_spill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      g2_valid_q <= 1'b0;
    end else begin
      g2_valid_q <= fire_i && !halt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (halt_i) begin
      g2_tag_q  <= '0;
      g2_odd_q  <= 1'b0;
      mod_top_q <= 1'b0;
      spill1_q  <= '0;
      spill2_q  <= '0;
    end else if (fire_i) begin
      g2_tag_q  <= tag_i;
      g2_odd_q  <= g1_odd;
      mod_top_q <= modulus_i[NumBanks-1][WordW-1];
      spill1_q  <= spill1_out;
      spill2_q  <= spill2_out;
    end
  end

  // The sums load every cycle and are used only after a complete group, so
  // no enable or clear sits on the adder outputs
  always_ff @(posedge clk_i) begin
    g2_sum0_q   <= sum0;
    g2_sum1_q   <= sum1;
    g2_carry0_q <= carry0;
    g2_carry1_q <= carry1;
    g2_spill_q  <= spill_count;
  end

  // ===========================================================================
  // Carry stage
  // ===========================================================================

  lane_t                      g2_final_lane;
  logic                       group_in      [NumCands];
  logic                       chunk_in      [NumCands] [ GroupChunks+1];
  chunk_bits_t                block_carry   [NumCands] [PrefixLevels+1];
  chunk_bits_t                block_pass    [NumCands] [PrefixLevels+1];
  group_data_t [NumCands-1:0] g2_sum;
  count_t                     g2_exit       [NumSigns];
  logic        [NumSigns-1:0] g2_nonneg;
  count_t                     g2_negatives  [NumSigns];
  logic        [NumCands-1:0] g2_neg_mod;
  logic        [NumCands-1:0] carry_q;
  logic                       g2_zero;
  logic                       zero_q;
  cand_t                      g2_cand;
  cand_t                      cand_q;
  group_data_t                g2_chosen;
  group_data_t                g2_half;
  group_data_t                prev_q;
  logic                       top_q;

  assign entry_o       = g2_tag_q.entry;
  assign group_o       = g2_tag_q.write_group;
  assign push_o        = g2_valid_q && g2_tag_q.push && !halt_i;
  assign g2_final_lane = lane_t'(carry_cmd_i.words - word_count_t'(1));

  // Chunk carries
  // A block of chunks carries out when its sum with carry-in 0 overflows
  // (block_carry), or when its sum with carry-in 1 does (block_pass) and a
  // carry comes in. A prefix tree over the 64 chunks of the group gives every
  // chunk its carry-in from the group carry-in, which is the carry of the
  // group below or, in group 0, the +1 of a negated modulus.
  always_comb begin
    for (int unsigned cand = 0; cand < NumCands; cand++) begin
      g2_neg_mod[cand] = (cand_addend(carry_decode_i.modular, carry_decode_i.k_low,
                                      carry_decode_i.halve, cand) == ADD_NEG_MOD);
      group_in[cand] = (g2_tag_q.group == '0) ? g2_neg_mod[cand] : carry_q[cand];

      block_carry[cand][0] = g2_carry0_q[cand];
      block_pass[cand][0] = g2_carry1_q[cand];
      for (int unsigned level = 0; level < PrefixLevels; level++) begin
        block_carry[cand][level+1] = block_carry[cand][level] | (block_pass[cand][level] &
            (block_carry[cand][level] << (1 << level)));
        block_pass[cand][level+1] = block_pass[cand][level] &
            ((block_pass[cand][level] << (1 << level)) | ~(chunk_bits_t'('1) << (1 << level)));
      end

      chunk_in[cand][0] = group_in[cand];
      for (int unsigned index = 0; index < GroupChunks; index++) begin
        chunk_in[cand][index+1] = block_carry[cand][PrefixLevels][index] ||
            (block_pass[cand][PrefixLevels][index] && group_in[cand]);
      end

      for (int unsigned lane = 0; lane < NumBanks; lane++) begin
        for (int unsigned chunk = 0; chunk < NumChunks; chunk++) begin
          g2_sum[cand][lane][chunk*ChunkW+:ChunkW] = chunk_in[cand][lane*NumChunks+chunk] ?
              g2_sum1_q[cand][lane][chunk] : g2_sum0_q[cand][lane][chunk];
        end
      end
    end
  end

  // A candidate is not negative when what left its top word covers the
  // borrows of its negated operands. The last candidate is taken when
  // neither of the others is, so its sign is never formed.
  always_comb begin
    for (int unsigned cand = 0; cand < NumSigns; cand++) begin
      g2_negatives[cand] = count_t'(carry_decode_i.use_b && carry_decode_i.neg_b) +
          count_t'(carry_decode_i.use_c) + count_t'(g2_neg_mod[cand]);
      g2_exit[cand] = g2_spill_q[cand][g2_final_lane] +
          count_t'(chunk_in[cand][(32'(g2_final_lane)+1)*NumChunks]);
      g2_nonneg[cand] = (g2_exit[cand] >= g2_negatives[cand]);
    end
  end

  // Candidate select
  always_comb begin
    g2_cand = 2'd0;
    if (carry_decode_i.halve) begin
      g2_cand = {1'b0, g2_odd_q};
    end else if (carry_decode_i.modular) begin
      if (g2_tag_q.redo) begin
        g2_cand = cand_q;
      end else if (g2_nonneg[0]) begin
        g2_cand = 2'd0;
      end else if (g2_nonneg[1]) begin
        g2_cand = 2'd1;
      end else begin
        g2_cand = 2'd2;
      end
    end
  end

  always_comb begin
    case (g2_cand)
      2'd1:    g2_chosen = g2_sum[1];
      2'd2:    g2_chosen = g2_sum[2];
      default: g2_chosen = g2_sum[0];
    endcase
  end

  always_comb begin
    g2_zero = (g2_tag_q.group == '0) || zero_q;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      if (g2_tag_q.needed[lane] && (g2_sum[0][lane] != '0)) begin
        g2_zero = 1'b0;
      end
    end
  end

  // Halving writes the group below, shifted right by one. The top word takes
  // the bit that left the last group.
  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      logic high;
      if (g2_tag_q.flush && (lane_t'(lane) == g2_final_lane)) begin
        high = top_q;
      end else if (lane == NumBanks - 1) begin
        high = g2_chosen[0][0];
      end else begin
        high = prev_q[lane+1][0];
      end
      g2_half[lane] = {high, prev_q[lane][WordW-1:1]};
    end
  end

  always_comb begin
    write_o       = '0;
    write_o.owner = carry_cmd_i.owner;
    write_o.row   = row_t'(carry_cmd_i.dest >> LaneW) + row_t'(g2_tag_q.write_group);
    write_o.lanes = g2_tag_q.write_lanes;
    write_o.done  = g2_tag_q.done;
    write_o.data  = carry_decode_i.halve ? g2_half : g2_chosen;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      write_o.parity[lane] = ^write_o.data[lane];
    end
    if (carry_decode_i.flag_cmp) begin
      write_o.flags.less  = !g2_nonneg[0];
      write_o.flags.equal = g2_zero;
    end
    if (carry_decode_i.flag_zero) begin
      write_o.flags.zero = g2_zero;
      write_o.flags.odd  = g2_odd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (halt_i) begin
      carry_q <= '0;
      zero_q  <= 1'b0;
      cand_q  <= '0;
      prev_q  <= '0;
      top_q   <= 1'b0;
    end else if (g2_valid_q && !g2_tag_q.flush) begin
      zero_q <= g2_zero;
      prev_q <= g2_chosen;
      for (int unsigned cand = 0; cand < NumCands; cand++) begin
        carry_q[cand] <= chunk_in[cand][GroupChunks];
      end
      if (g2_tag_q.last) begin
        cand_q <= g2_cand;
        top_q  <= g2_odd_q ? g2_exit[1][0] : g2_exit[0][0];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_KNOWN(push_known, push_o)
  `PRI_ASSERT(redo_modular, (g2_valid_q && g2_tag_q.redo) |-> carry_decode_i.modular)

endmodule
