// =============================================================================
// pri_ecc_copy.sv : complement copy of the sequencer control state
// =============================================================================

module pri_ecc_copy
  import pri_pkg::*;
#(
    parameter int unsigned Bits       = 32,
    parameter bit          FoldStaged = 1'b0
) (
    input  logic                  clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic       [Bits-1:0] value_i,
    input  logic       [Bits-1:0] next_i,
    output state_chk_t            chk_o
);

  `include "pri_assert.svh"

  // The value is folded to the 32 bits of the guard's compare. A flipped bit
  // still changes exactly one folded bit, and the full copy is compared here
  // by an assertion.
  localparam int unsigned FoldWords = (Bits + StateChkW - 1) / StateChkW;
  localparam int unsigned FoldBits = FoldWords * StateChkW;

  (* keep *) logic [Bits-1:0] copy_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_n_q <= '1;
    end else begin
      copy_n_q <= ~next_i;
    end
  end

  function automatic logic [StateChkW-1:0] fold(logic [FoldBits-1:0] bits);
    logic [StateChkW-1:0] folded;
    folded = '0;
    for (int unsigned chunk = 0; chunk < FoldWords; chunk++) begin
      folded = folded ^ bits[chunk*StateChkW+:StateChkW];
    end
    return folded;
  endfunction

  // The copy is padded with ones so that each of its chunks is the
  // complement of the value's, and an even chunk count needs one inversion.
  state_chk_t folded;

  assign folded.value = fold({{(FoldBits - Bits) {1'b0}}, value_i});
  assign folded.value_n = fold(
      {{(FoldBits - Bits) {1'b1}}, copy_n_q}
  ) ^ {StateChkW{FoldWords % 2 == 0}};

  // A wide state is folded over a register stage, so its tree does not meet
  // the guard's compare in one cycle. The guard then sees a flip one cycle
  // later.
  if (FoldStaged) begin : g_staged
    state_chk_t folded_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        folded_q.value   <= '0;
        folded_q.value_n <= '1;
      end else begin
        folded_q <= folded;
      end
    end

    assign chk_o = folded_q;
  end else begin : g_direct
    assign chk_o = folded;
  end

  `PRI_ASSERT(copy_matches, copy_n_q == ~value_i)

endmodule
