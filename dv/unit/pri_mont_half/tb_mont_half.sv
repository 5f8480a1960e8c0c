// =============================================================================
// tb_mont_half.sv : flat-port wrapper of the half engine
// =============================================================================

`include "pri_assert.svh"

module tb_mont_half
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW      = 64,
    parameter  int unsigned BlockDigits = 4,
    parameter  int unsigned Lanes       = 8,
    parameter  int unsigned MaxDigits   = 64,
    localparam int unsigned IndexW      = $clog2(MaxDigits),
    localparam int unsigned WordsW      = $clog2(MaxDigits + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                wipe_i,
    input  logic [         3:0] load_valid_i,
    input  logic                load_context_i,
    input  logic [         1:0] load_operand_i,
    input  logic [4*IndexW-1:0] load_index_i,
    input  logic [4*DigitW-1:0] load_data_i,
    input  logic                start_i,
    input  logic                start_context_i,
    input  logic                start_op_i,
    input  logic [  WordsW-1:0] start_words_i,
    output logic                result_valid_o,
    output logic                result_context_o,
    output logic [  IndexW-1:0] result_index_o,
    output logic                result_last_o,
    output logic [         1:0] last_context_o,
    output logic [4*DigitW-1:0] result_data_o,
    input  logic                result_ready_i,
    output logic [         1:0] done_o,
    output logic [         1:0] busy_o,
    output logic                idle_o,
    output logic [        15:0] state_o,
    output logic [        15:0] state_n_o
);

  logic [IndexW-1:0] load_index [4];
  logic [DigitW-1:0] load_data  [4];
  logic [DigitW-1:0] result_data[4];

  always_comb begin
    for (int unsigned p = 0; p < 4; p++) begin
      load_index[p]                   = load_index_i[p*IndexW+:IndexW];
      load_data[p]                    = load_data_i[p*DigitW+:DigitW];
      result_data_o[p*DigitW+:DigitW] = result_data[p];
    end
  end

  pri_mont_half #(
      .DigitW     (DigitW),
      .BlockDigits(BlockDigits),
      .Lanes      (Lanes),
      .MaxDigits  (MaxDigits)
  ) u_half (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .wipe_i          (wipe_i),
      .load_valid_i    (load_valid_i),
      .load_context_i  (load_context_i),
      .load_operand_i  (operand_sel_e'(load_operand_i)),
      .load_index_i    (load_index),
      .load_data_i     (load_data),
      .start_i         (start_i),
      .start_context_i (start_context_i),
      .start_op_i      (core_op_e'(start_op_i)),
      .start_words_i   (start_words_i),
      .result_valid_o  (result_valid_o),
      .result_context_o(result_context_o),
      .result_index_o  (result_index_o),
      .result_last_o   (result_last_o),
      .last_context_o  (last_context_o),
      .result_data_o   (result_data),
      .result_ready_i  (result_ready_i),
      .done_o          (done_o),
      .busy_o          (busy_o),
      .idle_o          (idle_o),
      .state_o         (state_o),
      .state_n_o       (state_n_o)
  );

  `PRI_ASSERT(TbStateCopy, state_o == ~state_n_o)

endmodule
