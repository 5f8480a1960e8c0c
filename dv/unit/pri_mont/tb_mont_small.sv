// =============================================================================
// tb_mont_small.sv : narrow-digit core wrapper for exhaustive runs
// =============================================================================

`include "pri_assert.svh"

module tb_mont_small
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW      = 4,
    parameter  int unsigned BlockDigits = 2,
    parameter  int unsigned Lanes       = 4,
    parameter  int unsigned MaxDigits   = 4,
    localparam int unsigned WordsW      = $clog2(MaxDigits + 1),
    localparam int unsigned IndexW      = $clog2(MaxDigits)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        clear_i,
    input  logic                        start_i,
    input  logic                        op_i,
    input  logic [          WordsW-1:0] words_i,
    input  logic                        write_valid_i,
    input  logic [                 1:0] write_sel_i,
    input  logic [          IndexW-1:0] write_index_i,
    input  logic [          DigitW-1:0] write_data_i,
    output logic                        busy_o,
    output logic                        done_o,
    output logic [MaxDigits*DigitW-1:0] result_o
);

  logic                      write_valid[        1];
  operand_sel_e              write_sel  [        1];
  logic         [IndexW-1:0] write_index[        1];
  logic         [DigitW-1:0] write_data [        1];
  logic         [DigitW-1:0] result     [MaxDigits];
  logic         [       4:0] state;
  logic         [       4:0] state_n;

  assign write_valid[0] = write_valid_i;
  assign write_sel[0]   = operand_sel_e'(write_sel_i);
  assign write_index[0] = write_index_i;
  assign write_data[0]  = write_data_i;

  pri_mont_core #(
      .DigitW     (DigitW),
      .BlockDigits(BlockDigits),
      .Lanes      (Lanes),
      .MaxDigits  (MaxDigits),
      .Slots      (2),
      .WritePorts (1)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .start_i      (start_i),
      .op_i         (core_op_e'(op_i)),
      .words_i      (words_i),
      .slot_i       (1'b0),
      .dual_i       (1'b0),
      .slot_dual_i  (1'b0),
      .base_i       ('0),
      .pair_i       (1'b0),
      .write_valid_i(write_valid),
      .write_sel_i  (write_sel),
      .write_index_i(write_index),
      .write_data_i (write_data),
      .write_dual_i (1'b0),
      .busy_o       (busy_o),
      .done_o       (done_o),
      .done_second_o(),
      .result_o     (result),
      .state_o      (state),
      .state_n_o    (state_n)
  );

  always_comb begin
    for (int unsigned k = 0; k < MaxDigits; k++) result_o[k*DigitW+:DigitW] = result[k];
  end

  `PRI_ASSERT(TbStateCopy, state == ~state_n)

endmodule
