// =============================================================================
// tb_ecc_table.sv : curve table whose contents come from the testbench
// =============================================================================

module tb_ecc_table
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  logic        [        31:0] epoch_i,
    input  curve_e                     info_curve_i,
    output curve_info_t                info_o,
    input  curve_e                     row_curve_i,
    output curve_info_t                row_info_o,
    input  const_e                     row_const_i,
    input  logic        [    RowW-1:0] row_index_i,
    output word_t       [NumBanks-1:0] row_o
);

  // The epoch argument changes whenever the testbench loads new contents, so
  // the combinational calls are evaluated again.
  import "DPI-C" pure function int tb_table_info(
    input int curve,
    input int field,
    input int epoch
  );
  import "DPI-C" pure function longint unsigned tb_table_word(
    input int curve,
    input int index,
    input int word,
    input int epoch
  );

  function automatic curve_info_t read_info(curve_e curve, logic [31:0] epoch);
    curve_info_t info;
    info.known       = tb_table_info(int'(curve), 0, epoch) != 0;
    info.weierstrass = tb_table_info(int'(curve), 1, epoch) != 0;
    info.a_minus3    = tb_table_info(int'(curve), 2, epoch) != 0;
    info.words       = word_count_t'(tb_table_info(int'(curve), 3, epoch));
    info.ladder_top  = bit_index_t'(tb_table_info(int'(curve), 4, epoch));
    return info;
  endfunction

  always_comb begin
    info_o     = read_info(info_curve_i, epoch_i);
    row_info_o = read_info(row_curve_i, epoch_i);
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      row_o[lane] = tb_table_word(int'(row_curve_i), int'(row_const_i),
                                  int'(row_index_i) * NumBanks + lane, epoch_i);
    end
  end

endmodule
