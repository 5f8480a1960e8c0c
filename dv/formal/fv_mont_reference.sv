// =============================================================================
// fv_mont_reference.sv : block-serial Montgomery reference for the proofs
// =============================================================================

module fv_mont_reference #(
    parameter  int unsigned DigitW        = 4,
    parameter  int unsigned BlockDigits   = 2,
    parameter  int unsigned Words         = 3,
    // Digit products are read from the table when set
    parameter  bit          TableProducts = 1'b0,
    localparam int unsigned ValueW        = DigitW * Words,
    localparam int unsigned TableW        = (2 * DigitW) << (2 * DigitW),
    localparam int unsigned BlockW        = DigitW * BlockDigits,
    localparam int unsigned Blocks        = (Words + BlockDigits - 1) / BlockDigits,
    // A running sum below 2N plus A times a block of B plus M times N
    localparam int unsigned RefW          = ValueW + BlockW + 3,
    localparam int unsigned IdentityW     = 2 * ValueW + 2
) (
    input  logic [   ValueW-1:0] n_i,
    input  logic [   ValueW-1:0] a_i,
    input  logic [   ValueW-1:0] b_i,
    input  logic [   BlockW-1:0] nprime_i,
    input  logic [   TableW-1:0] table_i,
    // low digits of the running sum and quotient digits of each block, T
    // and the selected result
    output logic [   BlockW-1:0] low_o        [Blocks],
    output logic [   BlockW-1:0] m_o          [Blocks],
    output logic [     RefW-1:0] t_o,
    output logic [   ValueW-1:0] result_o,
    // A*B and M*N summed block by block of B and M
    output logic [IdentityW-1:0] ab_o,
    output logic [IdentityW-1:0] mn_o,
    // every dropped block of the running sum is zero
    output logic                 exact_o
);

  // Block b holds digits BlockDigits*b and up, the last block only Words mod
  // BlockDigits of them when that is not zero
  function automatic int unsigned digits_of(int unsigned block);
    return (Words - BlockDigits * block < BlockDigits) ? Words - BlockDigits * block : BlockDigits;
  endfunction

  // Table entries as an array, so that a lookup is one multiplexer of
  // entries rather than a shift of the whole table
  logic [2*DigitW-1:0] entries[1<<(2*DigitW)];

  always_comb begin
    for (int unsigned i = 0; i < (1 << (2 * DigitW)); i++) begin
      entries[i] = table_i[2*DigitW*i+:2*DigitW];
    end
  end

  // Schoolbook product of the low digits of two numbers, one digit product
  // at a time, as the lanes form them. The lanes take A, the low sum and N as
  // their first factor, and so does each product here, so that a table of
  // products need not be symmetric.
  function automatic logic [RefW-1:0] digit_product(logic [RefW-1:0] x, int unsigned x_digits,
                                                    logic [RefW-1:0] y, int unsigned y_digits);
    logic [RefW-1:0] sum;
    logic [2*DigitW-1:0] product;
    sum = '0;
    for (int unsigned i = 0; i < x_digits; i++) begin
      for (int unsigned j = 0; j < y_digits; j++) begin
        if (TableProducts) begin
          product = entries[{x[DigitW*i+:DigitW], y[DigitW*j+:DigitW]}];
        end else begin
          product = (2 * DigitW)'(x[DigitW*i+:DigitW]) * (2 * DigitW)'(y[DigitW*j+:DigitW]);
        end
        sum = sum + (RefW'(product) << (DigitW * (i + j)));
      end
    end
    return sum;
  endfunction

  logic [RefW-1:0] ab_block[Blocks];
  logic [RefW-1:0] mn_block[Blocks];
  logic [RefW-1:0] running [Blocks+1];
  logic [RefW-1:0] partial [Blocks];
  logic [RefW-1:0] low     [Blocks];

  // Each block product is formed once, and the identity below sums the same
  // terms, so the solver sees one multiplier for each
  always_comb begin
    running[0] = '0;
    exact_o    = 1'b1;
    ab_o       = '0;
    mn_o       = '0;
    for (int unsigned block = 0; block < Blocks; block++) begin
      logic [RefW-1:0] mask;
      logic [RefW-1:0] b_digits;
      mask = (RefW'(1) << (DigitW * digits_of(block))) - 1'b1;
      b_digits = RefW'(b_i >> (BlockW * block)) & mask;
      ab_block[block] = digit_product(RefW'(a_i), Words, b_digits, digits_of(block));
      low[block] = (running[block] + ab_block[block]) & mask;
      low_o[block] = BlockW'(low[block]);
      m_o[block] = BlockW'(digit_product(low[block], digits_of(block), RefW'(nprime_i),
                                         digits_of(block)) & mask);
      mn_block[block] = digit_product(RefW'(n_i), Words, RefW'(m_o[block]), digits_of(block));
      partial[block] = running[block] + ab_block[block] + mn_block[block];
      exact_o = exact_o && (partial[block] & mask) == '0;
      running[block+1] = partial[block] >> (DigitW * digits_of(block));
      ab_o = ab_o + (IdentityW'(ab_block[block]) << (BlockW * block));
      mn_o = mn_o + (IdentityW'(mn_block[block]) << (BlockW * block));
    end
    t_o      = running[Blocks];
    result_o = ValueW'((t_o >= RefW'(n_i)) ? t_o - RefW'(n_i) : t_o);
  end

endmodule
