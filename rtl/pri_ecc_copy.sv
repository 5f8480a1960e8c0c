// =============================================================================
// pri_ecc_copy.sv : complement copy of the sequencer control state
// =============================================================================

module pri_ecc_copy
  import pri_pkg::*;
#(
    parameter int unsigned            Bits       = 32,
    parameter bit                     FoldStaged = 1'b0,
    parameter logic        [Bits-1:0] ResetValue = '0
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

  // The value is folded to the 32 bits of the guard's compare. Chunk k above
  // the first enters twice, at its own position and rotated left by k, so
  // every bit of the state has a pattern of its own in the folded word. A
  // flip changes one or two folded bits and no two flips cancel, as long as
  // the state has at most 16 chunks. The full copy is compared here by an
  // assertion.
  localparam int unsigned FoldWords = (Bits + StateChkW - 1) / StateChkW;
  localparam int unsigned FoldBits = FoldWords * StateChkW;

  (* keep *) logic [Bits-1:0] copy_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_n_q <= ~ResetValue;
    end else begin
      copy_n_q <= ~next_i;
    end
  end

  function automatic logic [StateChkW-1:0] fold(logic [FoldBits-1:0] bits);
    logic [StateChkW-1:0] folded;
    logic [StateChkW-1:0] chunk_bits;
    logic [StateChkW-1:0] rotated;
    folded = bits[StateChkW-1:0];
    for (int unsigned chunk = 1; chunk < FoldWords; chunk++) begin
      chunk_bits = bits[chunk*StateChkW+:StateChkW];
      rotated    = (chunk_bits << chunk) | (chunk_bits >> (StateChkW - chunk));
      folded     = folded ^ chunk_bits ^ rotated;
    end
    return folded;
  endfunction

  // Both sides are padded with zeros, and the copy is inverted before its
  // fold, so a consistent pair folds to a value and its complement
  state_chk_t folded;

  assign folded.value   = fold({{(FoldBits - Bits) {1'b0}}, value_i});
  assign folded.value_n = ~fold({{(FoldBits - Bits) {1'b0}}, ~copy_n_q});

  // A wide state is folded over a register stage, so its tree does not meet
  // the guard's compare in one cycle. The guard then sees a flip one cycle
  // later.
  if (FoldStaged) begin : g_staged
    state_chk_t folded_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        folded_q.value   <= fold({{(FoldBits - Bits) {1'b0}}, ResetValue});
        folded_q.value_n <= ~fold({{(FoldBits - Bits) {1'b0}}, ResetValue});
      end else begin
        folded_q <= folded;
      end
    end

    assign chk_o = folded_q;
  end else begin : g_direct
    assign chk_o = folded;
  end

  `PRI_ASSERT(copy_matches, copy_n_q == ~value_i)

  // Immediate form for the equivalence proof, checked once a reset has been
  // seen. The proof starts from an arbitrary register state, and the flag's
  // initial value keeps the proof's optimization from taking it as constant.
`ifdef FORMAL
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end else begin
      reset_seen_q <= reset_seen_q;
    end
  end

  always_comb begin
    if (rst_ni && reset_seen_q) begin
      copy_consistent : assert (copy_n_q == ~value_i);
    end
  end
`endif

`ifndef PRI_NO_ASSERT
  initial begin
    if (FoldWords > StateChkW / 2) $fatal(1, "%m: %0d bits are too many to fold", Bits);
  end
`endif

endmodule
