// =============================================================================
// tb_copy.sv : two folded state copies for the fold test
// =============================================================================

module tb_copy
  import pri_pkg::*;
#(
    parameter int unsigned NarrowBits = 200,
    parameter int unsigned WideBits   = 512
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [NarrowBits-1:0] narrow_value_i,
    input  logic [NarrowBits-1:0] narrow_next_i,
    output state_chk_t            narrow_chk_o,
    input  logic [  WideBits-1:0] wide_value_i,
    input  logic [  WideBits-1:0] wide_next_i,
    output state_chk_t            wide_chk_o
);

  // Direct fold
  pri_ecc_copy #(
      .Bits(NarrowBits)
  ) u_narrow (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(narrow_value_i),
      .next_i (narrow_next_i),
      .chk_o  (narrow_chk_o)
  );

  // Registered fold at the widest state the fold keeps apart
  pri_ecc_copy #(
      .Bits      (WideBits),
      .FoldStaged(1'b1)
  ) u_wide (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i(wide_value_i),
      .next_i (wide_next_i),
      .chk_o  (wide_chk_o)
  );

endmodule
