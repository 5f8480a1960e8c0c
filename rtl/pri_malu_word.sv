// =============================================================================
// pri_malu_word.sv : four-input word adder with carry-select chunks
// =============================================================================

module pri_malu_word
  import pri_pkg::*;
  import pri_malu_pkg::*;
(
    input  word_t                  x1_i,
    input  word_t                  x2_i,
    input  word_t                  x3_i,
    input  word_t                  x4_i,
    input  logic                   spill1_i,
    input  logic                   spill2_i,
    output chunk_t [NumChunks-1:0] sum0_o,
    output chunk_t [NumChunks-1:0] sum1_o,
    output logic   [NumChunks-1:0] carry0_o,
    output logic   [NumChunks-1:0] carry1_o,
    output logic                   spill1_o,
    output logic                   spill2_o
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
  assign partial1  = x1_i ^ x2_i ^ x3_i;
  assign majority1 = (x1_i & x2_i) | (x1_i & x3_i) | (x2_i & x3_i);
  assign shifted1  = {majority1[WordW-2:0], spill1_i};

  assign partial2  = partial1 ^ shifted1 ^ x4_i;
  assign majority2 = (partial1 & shifted1) | (partial1 & x4_i) | (shifted1 & x4_i);
  assign shifted2  = {majority2[WordW-2:0], spill2_i};

  assign spill1_o  = majority1[WordW-1];
  assign spill2_o  = majority2[WordW-1];

  // Carry-select chunks
  // Each chunk is summed for both carry-ins here, and the carry stage picks
  // one per chunk. A full 64-bit add after the read data does not fit.
  for (genvar chunk = 0; chunk < NumChunks; chunk++) begin : g_chunk
    chunk_t low;
    chunk_t high;

    assign low                              = partial2[chunk*ChunkW+:ChunkW];
    assign high                             = shifted2[chunk*ChunkW+:ChunkW];

    assign {carry0_o[chunk], sum0_o[chunk]} = {1'b0, low} + {1'b0, high};
    assign {carry1_o[chunk], sum1_o[chunk]} = {1'b0, low} + {1'b0, high} + (ChunkW + 1)'(1'b1);
  end

endmodule
