// =============================================================================
// pri_malu_word.sv : four-input word adder with carry-select sums
// =============================================================================

module pri_malu_word
  import pri_pkg::*;
(
    input  word_t x1_i,
    input  word_t x2_i,
    input  word_t x3_i,
    input  word_t x4_i,
    input  logic  spill1_i,
    input  logic  spill2_i,
    output word_t sum0_o,
    output word_t sum1_o,
    output logic  carry0_o,
    output logic  carry1_o,
    output logic  spill1_o,
    output logic  spill2_o
);

  word_t partial1;
  word_t majority1;
  word_t partial2;
  word_t majority2;
  word_t shifted1;
  word_t shifted2;

  // Two carry-save levels
  // The top bit of each carry vector leaves the word and enters bit 0 of the
  // next word as a spill, so no carry ripples between words before the adder.
  assign partial1           = x1_i ^ x2_i ^ x3_i;
  assign majority1          = (x1_i & x2_i) | (x1_i & x3_i) | (x2_i & x3_i);
  assign shifted1           = {majority1[WordW-2:0], spill1_i};

  assign partial2           = partial1 ^ shifted1 ^ x4_i;
  assign majority2          = (partial1 & shifted1) | (partial1 & x4_i) | (shifted1 & x4_i);
  assign shifted2           = {majority2[WordW-2:0], spill2_i};

  assign spill1_o           = majority1[WordW-1];
  assign spill2_o           = majority2[WordW-1];

  // Carry-select sums
  assign {carry0_o, sum0_o} = {1'b0, partial2} + {1'b0, shifted2};
  assign {carry1_o, sum1_o} = {1'b0, partial2} + {1'b0, shifted2} + (WordW + 1)'(1'b1);

endmodule
