// =============================================================================
// pri_malu_sum.sv : candidate sums of one word group
// =============================================================================

module pri_malu_sum
  import pri_pkg::*;
  import pri_malu_pkg::*;
(
    input  decode_t                                                    decode_i,
    input  group_t                                                     group_i,
    input  logic                                                       select_i,
    input  logic        [            5:0]                              imm_index_i,
    input  word_t                                                      imm_value_i,
    input  group_data_t [NumOperands-1:0]                              operand_i,
    input  group_data_t                                                modulus_i,
    input  logic                                                       modulus_top_i,
    input  logic        [   NumCands-1:0]                              spill1_i,
    input  logic        [   NumCands-1:0]                              spill2_i,
    output chunk_t      [   NumCands-1:0][NumBanks-1:0][NumChunks-1:0] sum0_o,
    output chunk_t      [   NumCands-1:0][NumBanks-1:0][NumChunks-1:0] sum1_o,
    output logic        [   NumCands-1:0][NumBanks-1:0][NumChunks-1:0] carry0_o,
    output logic        [   NumCands-1:0][NumBanks-1:0][NumChunks-1:0] carry1_o,
    output count_t      [   NumCands-1:0][NumBanks-1:0]                spill_count_o,
    output logic        [   NumCands-1:0]                              spill1_o,
    output logic        [   NumCands-1:0]                              spill2_o
);

  // Candidate c is a +/- b - c + kN with k = c - 1 or k = c. The smallest
  // candidate that is not negative is the result, so every candidate is
  // computed on every command and only the final select depends on data.
  addend_e addend[NumCands];
  word_t   x1    [NumBanks];
  word_t   x2    [NumBanks];
  word_t   x3    [NumBanks];
  word_t   x4    [NumCands] [NumBanks];

  // Addends
  always_comb begin
    for (int unsigned cand = 0; cand < NumCands; cand++) begin
      addend[cand] = cand_addend(decode_i.modular, decode_i.k_low, decode_i.halve, cand);
    end
  end

  // Adder inputs
  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      if (decode_i.imm) begin
        x1[lane] = (imm_index_i == {group_i, lane_t'(lane)}) ? imm_value_i : '0;
      end else if (decode_i.select && select_i) begin
        x1[lane] = operand_i[1][lane];
      end else begin
        x1[lane] = operand_i[0][lane];
      end
      x2[lane] = decode_i.use_b ? (operand_i[1][lane] ^ {WordW{decode_i.neg_b}}) : '0;
      x3[lane] = decode_i.use_c ? ~operand_i[2][lane] : '0;
      for (int unsigned cand = 0; cand < NumCands; cand++) begin
        case (addend[cand])
          ADD_MOD:     x4[cand][lane] = modulus_i[lane];
          ADD_NEG_MOD: x4[cand][lane] = ~modulus_i[lane];
          ADD_TWO_MOD: begin
            x4[cand][lane] = {
              modulus_i[lane][WordW-2:0],
              (lane == 0) ? modulus_top_i : modulus_i[(lane+NumBanks-1)%NumBanks][WordW-1]
            };
          end
          default:     x4[cand][lane] = '0;
        endcase
      end
    end
  end

  // Fields that only the other stages use
  logic unused_decode;
  assign unused_decode = ^{
    decode_i.operands,
    decode_i.writes,
    decode_i.load_mod,
    decode_i.stream,
    decode_i.modulus,
    decode_i.flag_cmp,
    decode_i.flag_zero
  };

  // Word adders
  // The spills of each word are nets of its own lane, so the chain from lane
  // to lane is no loop through one array signal.
  for (genvar cand = 0; cand < NumCands; cand++) begin : g_cand
    for (genvar lane = 0; lane < NumBanks; lane++) begin : g_lane
      logic spill1_in;
      logic spill2_in;
      logic spill1_out;
      logic spill2_out;

      // Each negated operand needs a +1 at bit 0 of word 0: b in the first
      // spill, c in the second, N in the carry-in of the carry stage.
      if (lane == 0) begin : g_first
        assign spill1_in = (group_i == '0) ? (decode_i.use_b && decode_i.neg_b) : spill1_i[cand];
        assign spill2_in = (group_i == '0) ? decode_i.use_c : spill2_i[cand];
      end else begin : g_next
        assign spill1_in = g_lane[lane-1].spill1_out;
        assign spill2_in = g_lane[lane-1].spill2_out;
      end

      pri_malu_word u_word (
          .x1_i    (x1[lane]),
          .x2_i    (x2[lane]),
          .x3_i    (x3[lane]),
          .x4_i    (x4[cand][lane]),
          .spill1_i(spill1_in),
          .spill2_i(spill2_in),
          .sum0_o  (sum0_o[cand][lane]),
          .sum1_o  (sum1_o[cand][lane]),
          .carry0_o(carry0_o[cand][lane]),
          .carry1_o(carry1_o[cand][lane]),
          .spill1_o(spill1_out),
          .spill2_o(spill2_out)
      );

      // Bits that leave the word, the dropped top bit of 2N included
      assign spill_count_o[cand][lane] = count_t'(spill1_out) + count_t'(spill2_out) +
          count_t'((addend[cand] == ADD_TWO_MOD) && modulus_i[lane][WordW-1]);
    end

    assign spill1_o[cand] = g_lane[NumBanks-1].spill1_out;
    assign spill2_o[cand] = g_lane[NumBanks-1].spill2_out;
  end

endmodule
