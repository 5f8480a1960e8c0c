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

    output logic           start_o,
    output ring_id_t       start_ring_o,
    output logic     [6:0] chk_o,
    output logic     [6:0] chk_d_o
);

  ring_id_t ptr_d, ptr_q;
  logic [7:0] credit_d, credit_q;
  logic reserve_valid_d, reserve_valid_q;
  ring_id_t reserve_ring_d, reserve_ring_q;

  logic     [NumRings-1:0] pool_ok;
  logic     [NumRings-1:0] eligible;
  logic     [NumRings-1:0] lacks_words;
  logic     [NumRings-1:0] rotated;
  logic                    found;
  ring_id_t                offset;
  ring_id_t                next_ring;
  logic     [         7:0] next_weight;
  logic     [NumRings-1:0] lacking_rotated;
  logic                    lacking_found;
  ring_id_t                lacking_offset;

  // ===========================================================================
  // Eligibility
  // ===========================================================================

  // Once the pool is reserved, only the reserving ring may take random words.
  // Rings whose next job needs none are not affected.
  always_comb begin
    for (int unsigned r = 0; r < NumRings; r++) begin
      pool_ok[r] = (need_i[r] == '0) ||
                   ((need_i[r] <= pool_level_i) &&
                    (!reserve_valid_q || (reserve_ring_q == ring_id_t'(r))));
      eligible[r] = ready_i[r] && pool_ok[r];
      lacks_words[r] = ready_i[r] && (need_i[r] != '0) && (need_i[r] > pool_level_i);
    end
  end

  // First eligible ring after the pointer
  always_comb begin
    rotated = (eligible >> ptr_q) | (eligible << (NumRings - 32'(ptr_q)));
    found   = 1'b0;
    offset  = '0;
    for (int r = NumRings - 1; r >= 1; r--) begin
      if (rotated[r]) begin
        found  = 1'b1;
        offset = ring_id_t'(r);
      end
    end
    next_ring = ptr_q + offset;
  end

  // First ring from the pointer on that lacks only random words
  always_comb begin
    lacking_rotated = (lacks_words >> ptr_q) | (lacks_words << (NumRings - 32'(ptr_q)));
    lacking_found   = 1'b0;
    lacking_offset  = '0;
    for (int r = NumRings - 1; r >= 0; r--) begin
      if (lacking_rotated[r]) begin
        lacking_found  = 1'b1;
        lacking_offset = ring_id_t'(r);
      end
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
    next_weight     = weight_i[next_ring];

    if (allow_i) begin
      if (eligible[ptr_q]) begin
        start_o = 1'b1;
        if ((credit_q + 1'b1) >= ((weight_i[ptr_q] == '0) ? 8'd1 : weight_i[ptr_q])) begin
          ptr_d    = ptr_q + 1'b1;
          credit_d = '0;
        end else begin
          credit_d = credit_q + 1'b1;
        end
      end else if (found) begin
        start_o      = 1'b1;
        start_ring_o = next_ring;
        if (next_weight <= 8'd1) begin
          ptr_d    = next_ring + 1'b1;
          credit_d = '0;
        end else begin
          ptr_d    = next_ring;
          credit_d = 8'd1;
        end
      end
    end

    // The pool is held for a lacking ring under the pointer, or for the
    // first one that a start of a later ring passes over
    if (!reserve_valid_q && lacking_found && ((lacking_offset == '0) ||
        (start_o && (start_ring_o != ptr_q) && (lacking_offset < offset)))) begin
      reserve_valid_d = 1'b1;
      reserve_ring_d  = ptr_q + lacking_offset;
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

  // A ring lacking only random words that is under the pointer, or lies
  // between the pointer and the ring that starts, leaves the pool held
`ifndef PRI_NO_ASSERT
  logic [NumRings-1:0] passed;

  for (genvar r = 0; r < NumRings; r++) begin : g_passed
    assign passed[r] = (ring_id_t'(r) == ptr_q) ||
                       (start_o && ((ring_id_t'(r) - ptr_q) < (start_ring_o - ptr_q)));
  end

  `PRI_ASSERT(lacking_ring_holds_pool,
              (!reserve_valid_q && |(lacks_words & passed)) |=> reserve_valid_q)
`endif

endmodule
