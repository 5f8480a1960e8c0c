// =============================================================================
// pri_ecc_slots.sv : array slot table, chained sources and tags
// =============================================================================

module pri_ecc_slots
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  logic                                  clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                  clear_i,
    input  owner_e             [NumMontSlots-1:0] owner_map_i,
    input  uinstr_t                               instr_i,
    input  ecc_reg_t                              dest_i,
    input  ecc_reg_t                              src_a_i,
    input  ecc_reg_t                              src_b_i,
    input  logic                                  exchange_i,
    input  reg_mask_t                             read_mask_i,
    input  reg_mask_t                             write_mask_i,
    input  logic                                  renamed_i,
    input  logic                                  instr_tag_i,
    input  logic                                  issue_i,
    input  logic               [             1:0] issue_slot_i,
    input  logic                                  accept_i,
    input  logic               [             1:0] accept_slot_i,
    input  logic               [NumMontSlots-1:0] done_i,
    input  logic               [NumMontSlots-1:0] place_busy_i,
    input  logic               [NumMontSlots-1:0] read_pending_i,
    input  mont_chain_status_t                    chain_i,
    output slot_entry_t        [ SlotEntries-1:0] entry_o,
    output logic               [NumMontSlots-1:0] slot_owned_o,
    output logic               [NumMontSlots-1:0] slot_busy_o,
    output logic               [NumMontSlots-1:0] slot_free_o,
    output logic               [             1:0] free_slot_o,
    output logic                                  chained_a_o,
    output logic                                  chained_b_o,
    output chain_tag_t                            tag_a_o,
    output chain_tag_t                            tag_b_o,
    output chain_seq_t                            seq_o,
    output logic               [  SlotTableW-1:0] table_o,
    output logic               [  SlotTableW-1:0] table_d_o
);

  `include "pri_assert.svh"

  localparam int unsigned NumSeq = 2 ** ChainSeqW;

  // ===========================================================================
  // Slot table
  // ===========================================================================

  // Each slot keeps its running command and the one in its waiting place,
  // oldest first. A done pulse retires the oldest.
  slot_entry_t [ SlotEntries-1:0] entry_q;
  slot_entry_t [ SlotEntries-1:0] entry_d;
  logic        [NumMontSlots-1:0] head_q;
  logic        [NumMontSlots-1:0] head_d;
  logic        [             1:0] count_q         [NumMontSlots];
  logic        [             1:0] count_d         [NumMontSlots];
  logic        [NumMontSlots-1:0] loaded_q;
  logic        [NumMontSlots-1:0] loaded_d;
  logic        [NumMontSlots-1:0] modn_q;
  logic        [NumMontSlots-1:0] modn_d;
  logic                           issue_product;
  chain_seq_t                     seq_q;
  logic        [NumMontSlots-1:0] newest_position;
  logic        [NumMontSlots-1:0] pending_q;

  function automatic int unsigned entry_index(logic [1:0] slot, logic position);
    return 2 * int'(slot) + int'(position);
  endfunction

  assign issue_product = issue_i && (instr_i.op == UO_MUL);

  always_comb begin
    head_d   = head_q;
    loaded_d = loaded_q;
    modn_d   = modn_q;
    for (int unsigned slot = 0; slot < NumMontSlots; slot++) begin
      count_d[slot] = count_q[slot];
      if (done_i[slot] && (count_q[slot] != 2'd0)) begin
        head_d[slot]  = !head_q[slot];
        count_d[slot] = count_d[slot] - 2'd1;
      end
      if (issue_i && (issue_slot_i == 2'(slot))) begin
        count_d[slot] = count_d[slot] + 2'd1;
        if (instr_i.op == UO_MODL) begin
          loaded_d[slot] = 1'b1;
          modn_d[slot]   = instr_i.modn;
        end
      end
    end
    if (clear_i) begin
      head_d   = '0;
      loaded_d = '0;
      modn_d   = '0;
      for (int unsigned slot = 0; slot < NumMontSlots; slot++) begin
        count_d[slot] = 2'd0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      loaded_q <= '0;
      modn_q   <= '0;
      count_q  <= '{default: 2'd0};
    end else begin
      head_q   <= head_d;
      loaded_q <= loaded_d;
      modn_q   <= modn_d;
      count_q  <= count_d;
    end
  end

  // A launched product has read its memory sources once read_pending of its
  // slot is low, and from then on it holds back no later writer of them.
  // Entries beyond the live bit keep their contents.
  logic [SlotEntries-1:0] sources_read;

  always_comb begin
    for (int unsigned slot = 0; slot < NumMontSlots; slot++) begin
      for (int unsigned position = 0; position < 2; position++) begin
        sources_read[2*slot+position] = entry_q[2*slot+position].live &&
            entry_q[2*slot+position].product &&
            !(pending_q[slot] && (newest_position[slot] == 1'(position))) && !read_pending_i[slot];
      end
    end
  end

  // The issued command and the kept entries are formed apart and chosen
  // last, because the issue decision comes late
  slot_entry_t                   issued_entry;
  slot_entry_t [SlotEntries-1:0] kept_entry;
  logic        [SlotEntries-1:0] write_entry;

  always_comb begin
    int unsigned issue_entry;
    issue_entry = entry_index(issue_slot_i, head_q[issue_slot_i] ^ count_q[issue_slot_i][0]);
    kept_entry  = entry_q;
    for (int unsigned entry = 0; entry < SlotEntries; entry++) begin
      if (sources_read[entry]) begin
        kept_entry[entry].reads = '0;
      end
    end
    for (int unsigned slot = 0; slot < NumMontSlots; slot++) begin
      if (done_i[slot] && (count_q[slot] != 2'd0)) begin
        kept_entry[entry_index(2'(slot), head_q[slot])].live = 1'b0;
      end
    end
    if (clear_i) begin
      for (int unsigned entry = 0; entry < SlotEntries; entry++) begin
        kept_entry[entry].live = 1'b0;
      end
    end
    issued_entry = '{
        live: !clear_i,
        product: issue_product,
        renamed: renamed_i,
        step_tag: instr_tag_i,
        reads: read_mask_i,
        writes: write_mask_i,
        dest: dest_i,
        seq: seq_q
    };
    for (int unsigned entry = 0; entry < SlotEntries; entry++) begin
      write_entry[entry] = issue_i && (issue_entry == entry);
      entry_d[entry]     = write_entry[entry] ? issued_entry : kept_entry[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // ===========================================================================
  // Sequence numbers
  // ===========================================================================

  // The counter moves past every value that a store, a running product or a
  // waiting place of our slots shows, and past every product of ours still
  // on its way to the array, so a new tag never equals a live one. The next
  // value is searched from registered state alone, as if the present one
  // were issued, and taken only when it is, which keeps the issue decision
  // off the search.
  chain_seq_t              seq_d;
  chain_seq_t              seq_next;
  logic       [NumSeq-1:0] live_seq;

  always_comb begin
    live_seq = '0;
    for (int unsigned slot = 0; slot < NumMontSlots; slot++) begin
      if (owner_map_i[slot] == OWN_ECC) begin
        if (chain_i.stored[slot].valid && (chain_i.stored[slot].tag.owner == OWN_ECC)) begin
          live_seq[chain_i.stored[slot].tag.seq] = 1'b1;
        end
        if (chain_i.running[slot].valid && (chain_i.running[slot].tag.owner == OWN_ECC)) begin
          live_seq[chain_i.running[slot].tag.seq] = 1'b1;
        end
        if (chain_i.waiting[slot].valid && (chain_i.waiting[slot].tag.owner == OWN_ECC)) begin
          live_seq[chain_i.waiting[slot].tag.seq] = 1'b1;
        end
      end
    end
    for (int unsigned entry = 0; entry < SlotEntries; entry++) begin
      if (entry_q[entry].live && entry_q[entry].product) begin
        live_seq[entry_q[entry].seq] = 1'b1;
      end
    end
  end

  // The nearest free step ahead is found by a prefix OR over the free steps
  // and not by a priority chain, which was the counter's longest path. Its
  // flag picks the counter plus that step, added from the register alone.
  // With no step free the counter moves on by one.
  logic [NumSeq-1:0] free_step;
  logic [NumSeq-1:0] first_free;

  always_comb begin
    for (int unsigned step = 0; step < NumSeq; step++) begin
      free_step[step] = (step != 0) && !live_seq[seq_q+chain_seq_t'(step)];
    end
    for (int unsigned step = 0; step < NumSeq; step++) begin
      logic [NumSeq-1:0] below;
      below            = NumSeq'((1 << step) - 1);
      first_free[step] = free_step[step] && ((free_step & below) == '0);
    end
    seq_next = (free_step == '0) ? seq_q + chain_seq_t'(1) : '0;
    for (int unsigned step = 1; step < NumSeq; step++) begin
      if (first_free[step]) seq_next = seq_next | (seq_q + chain_seq_t'(step));
    end
  end

  assign seq_d = issue_product ? seq_next : seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (clear_i) begin
      seq_q <= '0;
    end else begin
      seq_q <= seq_d;
    end
  end

  assign seq_o = seq_q;

  // ===========================================================================
  // Chained sources
  // ===========================================================================

  // A source is chained when the program marks it and the newest command of
  // a slot is the product that writes it. A product with a later command
  // behind it on its slot could lose its store to that command before the
  // consumer starts, so its consumers wait for the write-back instead.
  logic       [NumMontSlots-1:0] producer_a;
  logic       [NumMontSlots-1:0] producer_b;
  logic       [             1:0] slot_a;
  logic       [             1:0] slot_b;
  chain_seq_t [NumMontSlots-1:0] newest_seq;

  // Both entries of a slot are compared with the sources, and the newest
  // one is picked behind the compare. This keeps the slot count off the
  // compare, whose result gates the issue. A renamed pair source is
  // compared in both forms and picked behind the compare as well.
  logic       [ SlotEntries-1:0] match_a;
  logic       [ SlotEntries-1:0] match_b;
  logic                          exchange_a;
  logic                          exchange_b;

  assign exchange_a = exchange_i && pair_reg(instr_i.src_a);
  assign exchange_b = exchange_i && pair_reg(instr_i.src_b);

  always_comb begin
    for (int unsigned entry = 0; entry < SlotEntries; entry++) begin
      match_a[entry] = entry_q[entry].product && (exchange_a ?
          (entry_q[entry].dest == (instr_i.src_a ^ 7'd1)) : (entry_q[entry].dest == instr_i.src_a));
      match_b[entry] = entry_q[entry].product && (exchange_b ?
          (entry_q[entry].dest == (instr_i.src_b ^ 7'd1)) : (entry_q[entry].dest == instr_i.src_b));
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NumMontSlots; slot++) begin
      int unsigned newest;
      newest_position[slot] = head_q[slot] ^ (count_q[slot] == 2'd2);
      newest                = entry_index(2'(slot), newest_position[slot]);
      newest_seq[slot]      = entry_q[newest].seq;
      producer_a[slot]      = (count_q[slot] != 2'd0) && match_a[newest];
      producer_b[slot]      = (count_q[slot] != 2'd0) && match_b[newest];
    end
  end

  always_comb begin
    slot_a = '0;
    slot_b = '0;
    for (int slot = NumMontSlots - 1; slot >= 0; slot--) begin
      if (producer_a[slot]) slot_a = 2'(slot);
      if (producer_b[slot]) slot_b = 2'(slot);
    end
  end

  assign chained_a_o = (instr_i.op == UO_MUL) && instr_i.chain_a && (producer_a != '0);
  assign chained_b_o = (instr_i.op == UO_MUL) && instr_i.chain_b && (producer_b != '0);

  function automatic chain_tag_t product_tag(logic [1:0] slot, chain_seq_t seq);
    chain_tag_t tag;
    tag.owner    = OWN_ECC;
    tag.producer = chain_producer_e'({1'b0, slot});
    tag.seq      = seq;
    return tag;
  endfunction

  assign tag_a_o = product_tag(slot_a, newest_seq[slot_a]);
  assign tag_b_o = product_tag(slot_b, newest_seq[slot_b]);

  // ===========================================================================
  // Launch tracking
  // ===========================================================================

  // A product of ours is pending from its issue until the array shows it
  // launched: accepted, out of the waiting place, and its tag running or
  // stored. While a pending product names a result of slot k, no product is
  // issued to slot k, so that result stays in its store until the consumer
  // has copied it (Primrose-PKA Montgomery Array, section 10.3, rule 2).
  logic       [NumMontSlots-1:0] pending_d;
  logic       [NumMontSlots-1:0] accepted_q;
  logic       [NumMontSlots-1:0] accepted_d;
  logic       [NumMontSlots-1:0] names_q    [NumMontSlots];
  logic       [NumMontSlots-1:0] names_d    [NumMontSlots];
  chain_seq_t [NumMontSlots-1:0] pend_seq_q;
  chain_seq_t [NumMontSlots-1:0] pend_seq_d;
  logic       [NumMontSlots-1:0] launched;
  logic       [NumMontSlots-1:0] pinned;

  always_comb begin
    for (int unsigned slot = 0; slot < NumMontSlots; slot++) begin
      launched[slot] = pending_q[slot] && accepted_q[slot] && !place_busy_i[slot] &&
          ((chain_i.running[slot].valid &&
            (chain_i.running[slot].tag == product_tag(2'(slot), pend_seq_q[slot]))) ||
          (chain_i.stored[slot].valid &&
           (chain_i.stored[slot].tag == product_tag(2'(slot), pend_seq_q[slot]))));
    end
  end

  always_comb begin
    pinned = '0;
    for (int unsigned slot = 0; slot < NumMontSlots; slot++) begin
      if (pending_q[slot]) begin
        pinned = pinned | names_q[slot];
      end
    end
  end

  always_comb begin
    pending_d  = pending_q & ~launched;
    accepted_d = accepted_q & ~launched;
    names_d    = names_q;
    pend_seq_d = pend_seq_q;
    if (accept_i) begin
      accepted_d[accept_slot_i] = pending_q[accept_slot_i];
    end
    if (issue_product) begin
      pending_d[issue_slot_i]  = 1'b1;
      accepted_d[issue_slot_i] = 1'b0;
      names_d[issue_slot_i]    = '0;
      pend_seq_d[issue_slot_i] = seq_q;
      if (chained_a_o) names_d[issue_slot_i][slot_a] = 1'b1;
      if (chained_b_o) names_d[issue_slot_i][slot_b] = 1'b1;
    end
    if (clear_i) begin
      pending_d  = '0;
      accepted_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      accepted_q <= '0;
      names_q    <= '{default: '0};
      pend_seq_q <= '0;
    end else begin
      pending_q  <= pending_d;
      accepted_q <= accepted_d;
      names_q    <= names_d;
      pend_seq_q <= pend_seq_d;
    end
  end

  // ===========================================================================
  // Slot choice
  // ===========================================================================

  // A product without chained sources needs an idle slot. A chained one may
  // also wait behind the running product of a slot whose place is empty,
  // best behind its own producer, which it then follows directly.
  logic [NumMontSlots-1:0] slot_owned;
  logic [NumMontSlots-1:0] usable;
  logic [NumMontSlots-1:0] idle;
  logic [NumMontSlots-1:0] placeable;
  logic [NumMontSlots-1:0] behind_producer;
  logic                    chained;
  logic [             1:0] free_slot;

  assign chained = chained_a_o || chained_b_o;

  always_comb begin
    for (int unsigned slot = 0; slot < NumMontSlots; slot++) begin
      slot_owned[slot] = (owner_map_i[slot] == OWN_ECC);
      usable[slot] = slot_owned[slot] && loaded_q[slot] && (modn_q[slot] == instr_i.modn) &&
          !pinned[slot];
      idle[slot] = (count_q[slot] == 2'd0);
      placeable[slot] = chained && (count_q[slot] == 2'd1) && !pending_q[slot] &&
          !place_busy_i[slot] && entry_q[entry_index(2'(slot), head_q[slot])].product;
    end
  end

  assign slot_free_o = usable & (idle | placeable);
  assign behind_producer = usable & placeable &
      ((chained_a_o ? producer_a : '0) | (chained_b_o ? producer_b : '0));

  always_comb begin
    free_slot = '0;
    for (int slot = NumMontSlots - 1; slot >= 0; slot--) begin
      if (slot_free_o[slot]) free_slot = 2'(slot);
    end
    for (int slot = NumMontSlots - 1; slot >= 0; slot--) begin
      if (behind_producer[slot]) free_slot = 2'(slot);
    end
    for (int slot = NumMontSlots - 1; slot >= 0; slot--) begin
      if (usable[slot] && idle[slot]) free_slot = 2'(slot);
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < NumMontSlots; slot++) begin
      slot_busy_o[slot] = (count_q[slot] != 2'd0);
    end
  end

  assign entry_o      = entry_q;
  assign slot_owned_o = slot_owned;
  assign free_slot_o  = free_slot;

  logic unused_inputs;
  assign unused_inputs = ^{chain_i.last, instr_i};

  // ===========================================================================
  // Table bits for the complement copy
  // ===========================================================================

  logic [SlotEntries*SlotEntryW-1:0] entry_bits_q;
  logic [SlotEntries*SlotEntryW-1:0] entry_bits_d;

  // Masks are folded before the issue select
  always_comb begin
    for (int unsigned entry = 0; entry < SlotEntries; entry++) begin
      entry_bits_q[entry*SlotEntryW+:SlotEntryW] = slot_entry_bits(entry_q[entry]);
      entry_bits_d[entry*SlotEntryW+:SlotEntryW] = write_entry[entry] ?
          slot_entry_bits(issued_entry) : slot_entry_bits(kept_entry[entry]);
    end
  end

  assign table_o = {
    entry_bits_q,
    seq_q,
    head_q,
    count_q[3],
    count_q[2],
    count_q[1],
    count_q[0],
    loaded_q,
    modn_q,
    pending_q,
    accepted_q,
    names_q[3],
    names_q[2],
    names_q[1],
    names_q[0],
    pend_seq_q
  };
  assign table_d_o = {
    entry_bits_d,
    (clear_i ? chain_seq_t'(0) : seq_d),
    head_d,
    count_d[3],
    count_d[2],
    count_d[1],
    count_d[0],
    loaded_d,
    modn_d,
    pending_d,
    accepted_d,
    names_d[3],
    names_d[2],
    names_d[1],
    names_d[0],
    pend_seq_d
  };

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(
      slot_count_bound,
      (count_q[0] <= 2'd2) && (count_q[1] <= 2'd2) && (count_q[2] <= 2'd2) && (count_q[3] <= 2'd2))
  `PRI_ASSERT(issue_to_free_slot,
              issue_product |-> slot_free_o[issue_slot_i] || (count_q[issue_slot_i] == 2'd0))
  `PRI_ASSERT(
      chained_outside_pairs,
      (chained_a_o -> ((src_a_i < RegSwapLow) || (src_a_i > RegSwapHigh))) && (chained_b_o -> ((src_b_i < RegSwapLow) || (src_b_i > RegSwapHigh))))
  `PRI_ASSERT(new_seq_not_live, issue_product |-> !live_seq[seq_q])

endmodule
