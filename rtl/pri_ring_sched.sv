// =============================================================================
// pri_ring_sched.sv : weighted round-robin job start with pool reservation
// =============================================================================

`include "pri_assert.svh"

module pri_ring_sched
  import pri_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic [  NumRings-1:0]      ready_i,
    input logic [  NumRings-1:0]      halted_i,
    input logic [  NumRings-1:0][5:0] need_i,
    input logic [  NumRings-1:0][7:0] weight_i,
    input logic [PoolLevelW-1:0]      pool_level_i,
    input logic                       allow_i,

    output logic                    start_o,
    output ring_id_t                start_ring_o,
    output logic     [NumRings-1:0] pick_o,
    output logic     [         6:0] chk_o,
    output logic     [         6:0] chk_d_o
);

  ring_id_t ptr_d, ptr_q;
  logic [7:0] credit_d, credit_q;
  logic reserve_valid_d, reserve_valid_q;
  ring_id_t reserve_ring_d, reserve_ring_q;

  logic     [NumRings-1:0] pool_ok;
  logic     [NumRings-1:0] eligible;
  logic     [NumRings-1:0] lacks_words;
  logic     [NumRings-1:0] at_or_after;
  logic     [NumRings-1:0] candidates;
  logic     [NumRings-1:0] pick;
  logic                    below;
  logic                    any_eligible;
  ring_id_t                next_ring;
  logic     [         7:0] next_weight;
  ring_id_t                hold_base;
  logic     [NumRings-1:0] lacking_rotated;
  ring_id_t                lacking_offset;

  // ===========================================================================
  // Eligibility
  // ===========================================================================

  // Once the pool is reserved, only the reserving ring may take random words.
  // Rings whose next job needs none are not affected.
  // Halted rings are left out of lacks_words because the abort pulse reaches
  // halted_i a cycle before ready_i falls. A ring aborted as the pool is freed
  // would otherwise hold it for a cycle and move the hold search past itself.
  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      pool_ok[r] = (need_i[r] == '0) ||
                   ((need_i[r] <= pool_level_i) &&
                    (!reserve_valid_q || (reserve_ring_q == ring_id_t'(r))));
      eligible[r] = ready_i[r] && pool_ok[r];
      lacks_words[r] = ready_i[r] && !halted_i[r] && (need_i[r] != '0) &&
                       (need_i[r] > pool_level_i);
    end
  end

  // First eligible ring at or after the pointer, one-hot
  // The pick is formed without the encoded ring or an add, so the pops and
  // the head select follow the eligible rings by a few gates.
  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      at_or_after[r] = (ring_id_t'(r) >= ptr_q);
    end
    any_eligible = |eligible;
    candidates   = (|(eligible & at_or_after)) ? (eligible & at_or_after) : eligible;
    below        = 1'b0;
    for (int unsigned r = 0; r < NumRings; r++) begin
      pick[r] = candidates[r] && !below;
      below   = below || candidates[r];
    end
    next_ring   = '0;
    next_weight = '0;
    for (int unsigned r = 0; r < NumRings; r++) begin
      if (pick[r]) begin
        next_ring   = ring_id_t'(r);
        next_weight = weight_i[r];
      end
    end
  end

  assign pick_o = pick;

  // First lacking ring after the last holder
  // reserve_ring_q keeps the last holder after a release, so the search
  // starts one ring past it and reaches it last. The pointer and the weights
  // take no part, which bounds the wait of a lacking ring to seven holds.
  always_comb begin
    hold_base       = reserve_ring_q + 1'b1;
    lacking_rotated = (lacks_words >> hold_base) | (lacks_words << (NumRings - 32'(hold_base)));
    lacking_offset  = '0;
    for (int r = NumRings - 1; r >= 0; r--) begin
      if (lacking_rotated[r]) lacking_offset = ring_id_t'(r);
    end
  end

  // ===========================================================================
  // Pointer, credit and reservation
  // ===========================================================================

  always_comb begin
    ptr_d           = ptr_q;
    credit_d        = credit_q;
    reserve_valid_d = reserve_valid_q;
    reserve_ring_d  = reserve_ring_q;
    start_o         = 1'b0;
    start_ring_o    = ptr_q;

    if (allow_i && any_eligible) begin
      start_o      = 1'b1;
      start_ring_o = next_ring;
      if (eligible[ptr_q]) begin
        if ((credit_q + 1'b1) >= ((weight_i[ptr_q] == '0) ? 8'd1 : weight_i[ptr_q])) begin
          ptr_d    = ptr_q + 1'b1;
          credit_d = '0;
        end else begin
          credit_d = credit_q + 1'b1;
        end
      end else if (next_weight <= 8'd1) begin
        ptr_d    = next_ring + 1'b1;
        credit_d = '0;
      end else begin
        ptr_d    = next_ring;
        credit_d = 8'd1;
      end
    end

    if (!reserve_valid_q && |lacks_words) begin
      reserve_valid_d = 1'b1;
      reserve_ring_d  = hold_base + lacking_offset;
    end

    if (reserve_valid_q && ((start_o && (start_ring_o == reserve_ring_q)) ||
                            halted_i[reserve_ring_q])) begin
      reserve_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q           <= '0;
      credit_q        <= '0;
      reserve_valid_q <= 1'b0;
      reserve_ring_q  <= '0;
    end else begin
      ptr_q           <= ptr_d;
      credit_q        <= credit_d;
      reserve_valid_q <= reserve_valid_d;
      reserve_ring_q  <= reserve_ring_d;
    end
  end

  assign chk_o   = {ptr_q, reserve_valid_q, reserve_ring_q};
  assign chk_d_o = {ptr_d, reserve_valid_d, reserve_ring_d};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(start_is_eligible, start_o |-> eligible[start_ring_o])
  `PRI_ASSERT(start_only_when_allowed, start_o |-> allow_i)
  `PRI_ASSERT(
      reserved_pool_kept,
      (start_o && reserve_valid_q && (need_i[start_ring_o] != '0)) |-> (start_ring_o == reserve_ring_q))

  // Hold order
`ifndef PRI_NO_ASSERT
  logic [NumRings-1:0] lacking_before_holder;
  logic                holder_starts;

  assign holder_starts = start_o && (start_ring_o == reserve_ring_q);

  for (genvar r = 0; r < NumRings; r++) begin : g_before
    assign lacking_before_holder[r] =
        lacks_words[r] &&
        ((ring_id_t'(r) - reserve_ring_q - 1'b1) < (reserve_ring_d - reserve_ring_q - 1'b1));
  end

  `PRI_ASSERT(lacking_ring_holds_pool, (!reserve_valid_q && |lacks_words) |=> reserve_valid_q)
  `PRI_ASSERT(
      hold_goes_to_next_lacking,
      (!reserve_valid_q && |lacks_words) |-> (lacks_words[reserve_ring_d] && !(|lacking_before_holder)))
  `PRI_ASSERT(no_hold_without_lacking, (!reserve_valid_q && !(|lacks_words)) |-> !reserve_valid_d)
  `PRI_ASSERT(no_hold_for_halted,
              (!reserve_valid_q && reserve_valid_d) |-> !halted_i[reserve_ring_d])
  `PRI_ASSERT(last_holder_kept, !reserve_valid_d |-> (reserve_ring_d == reserve_ring_q))
  `PRI_ASSERT(
      hold_kept_until_start,
      (reserve_valid_q && !halted_i[reserve_ring_q] && !holder_starts) |-> (reserve_valid_d && (reserve_ring_d == reserve_ring_q)))
`endif

endmodule
