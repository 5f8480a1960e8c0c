// =============================================================================
// pri_mont_front_cmd.sv : array command check, waiting places and launch
// =============================================================================

`include "pri_assert.svh"

module pri_mont_front_cmd
  import pri_pkg::*;
  import pri_mont_pkg::*;
  import pri_mont_front_pkg::*;
#(
    localparam int unsigned RowW = $clog2(StoreRows)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  cmd_valid_i,
    output logic                                  cmd_ready_o,
    input  mont_cmd_t                             cmd_i,
    input  owner_e             [NumMontSlots-1:0] owner_map_i,
    input  logic                                  halt_i,
    output logic               [NumMontSlots-1:0] place_busy_o,
    output logic               [NumMontSlots-1:0] slot_busy_o,
    output logic               [NumMontSlots-1:0] done_o,
    output fault_t                                fault_o,
    output mont_chain_status_t                    chain_o,
    input  malu_chain_status_t                    malu_chain_i,
    // selected result rows of the halves
    input  logic               [             1:0] result_valid_i,
    input  logic               [             1:0] result_context_i,
    input  logic               [        RowW-1:0] result_row_i    [           2],
    output logic               [             1:0] store_take_o,
    output logic               [NumMontSlots-1:0] first_o,
    // completions
    input  logic               [NumMontSlots-1:0] nprime_done_i,
    input  logic               [NumMontSlots-1:0] half_busy_i,
    input  logic               [             1:0] half_idle_i,
    // write-back
    output logic               [NumMontSlots-1:0] push_o,
    output logic               [NumMontSlots-1:0] row_o,
    output logic               [NumMontSlots-1:0] last_o,
    output logic                                  clear_o,
    output opmem_addr_t                           push_dest_o     [NumMontSlots],
    output word_count_t                           push_words_o    [NumMontSlots],
    input  logic               [NumMontSlots-1:0] write_pending_i,
    input  logic               [NumMontSlots-1:0] write_done_i,
    input  logic                                  write_empty_i,
    // address-compare forwarding
    input  logic               [             1:0] forward_valid_i,
    input  logic               [             1:0] forward_slot_i,
    input  opmem_addr_t                           forward_dest_i  [           2],
    // operand reader
    input  logic                                  reader_free_i,
    output logic                                  launch_o,
    output front_launch_t                         launch_cmd_o,
    // wipe
    output logic                                  wipe_o,
    output logic                                  half_wipe_o,
    output logic                                  drop_o,
    output logic                                  store_lost_o,
    output logic                                  active_o,
    output logic               [             1:0] state_o,
    output logic               [             1:0] state_n_o
);

  localparam int unsigned WipeRows = StoreRows;

  typedef enum logic [1:0] {
    WS_IDLE  = 2'd0,
    WS_ZERO  = 2'd1,
    WS_WAIT  = 2'd2,
    WS_DRAIN = 2'd3
  } wipe_state_e;

  typedef enum logic [1:0] {
    CL_NONE   = 2'd0,
    CL_COMING = 2'd1,
    CL_HELD   = 2'd2
  } chain_class_e;

  // ===========================================================================
  // Registers
  // ===========================================================================

  wipe_state_e                    state_q;
  (* keep *)logic        [             1:0] state_n_q;
  logic        [        RowW-1:0] wipe_row_q;
  logic                           wipe_clear_q;
  logic                           halted_q;

  // slot table
  logic        [NumMontSlots-1:0] loaded_q;
  logic        [NumMontSlots-1:0] wide_q;
  logic        [             1:0] mod_id_q        [NumMontSlots];
  word_count_t                    words_q         [NumMontSlots];
  owner_e      [NumMontSlots-1:0] owner_seen_q;

  // waiting places, the command in the place of its lowest slot
  logic        [NumMontSlots-1:0] place_valid_q;
  logic        [NumMontSlots-1:0] place_primary_q;
  logic        [             1:0] place_link_q    [NumMontSlots];
  logic        [NumMontSlots-1:0] place_span_q    [NumMontSlots];
  mont_cmd_t                      place_cmd_q     [NumMontSlots];
  logic        [NumMontSlots-1:0] older_q         [NumMontSlots];

  // running and stored results
  logic        [NumMontSlots-1:0] run_valid_q;
  logic        [NumMontSlots-1:0] run_load_q;
  chain_tag_t                     run_tag_q       [NumMontSlots];
  logic        [        RowW-1:0] run_last_row_q  [NumMontSlots];
  opmem_addr_t                    run_dest_q      [NumMontSlots];
  logic        [NumMontSlots-1:0] stored_valid_q;
  chain_tag_t                     stored_tag_q    [NumMontSlots];
  word_count_t                    stored_words_q  [NumMontSlots];

  logic        [NumMontSlots-1:0] done_q;
  fault_t                         fault_q;

  // ===========================================================================
  // Contexts that outlive the ownership map
  // ===========================================================================

  // A new map unloads every context and empties every place and store. A
  // modulus left by the previous job belongs to its owner, and a wide one
  // would otherwise make the new owner's first MOD_LOAD of the other context
  // a fault.
  logic                           map_changed;
  logic        [NumMontSlots-1:0] loaded_live;
  logic        [NumMontSlots-1:0] wide_live;

  assign map_changed = owner_map_i != owner_seen_q;

  // Candidate owners are checked against the registered map. It differs
  // from owner_map_i only in the first cycle of a job, when no result exists
  // that a chained source could name.

  assign loaded_live = map_changed ? '0 : loaded_q;
  assign wide_live   = map_changed ? '0 : wide_q;

  // ===========================================================================
  // Result rows
  // ===========================================================================

  logic                    running;
  logic [NumMontSlots-1:0] row_now;
  logic [NumMontSlots-1:0] first_now;
  logic [NumMontSlots-1:0] last_now;

  // A halt in this cycle is taken by the wipe that follows and by the
  // registers behind the launch, so it stays off the launch paths
  assign running = state_q == WS_IDLE;

  always_comb begin
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      row_now[k]   = run_valid_q[k] && result_valid_i[k/2] && result_context_i[k/2] == 1'(k % 2);
      first_now[k] = row_now[k] && result_row_i[k/2] == '0;
      last_now[k]  = row_now[k] && result_row_i[k/2] == run_last_row_q[k];
    end
    for (int unsigned h = 0; h < 2; h++) begin
      store_take_o[h] = running && (row_now[2*h] || row_now[2*h+1]);
    end
  end

  // ===========================================================================
  // Tags of every slot
  // ===========================================================================

  chain_tag_t                    wait_tag   [NumMontSlots];
  logic       [NumMontSlots-1:0] wait_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chain_tag_t result_tag(mont_cmd_t cmd, int unsigned slot);
    return '{owner: cmd.owner, producer: chain_producer_e'(slot), seq: cmd.seq};
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      wait_valid[k] = place_valid_q[k] && place_cmd_q[place_link_q[k]].op != MC_MOD_LOAD;
      wait_tag[k]   = result_tag(place_cmd_q[place_link_q[k]], k);
    end
  end

  always_comb begin
    chain_o = '0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      chain_o.last[k]    = running && last_now[k];
      chain_o.stored[k]  = '{valid: stored_valid_q[k], tag: stored_tag_q[k]};
      chain_o.running[k] = '{valid: run_valid_q[k], tag: run_tag_q[k]};
      chain_o.waiting[k] = '{valid: wait_valid[k], tag: wait_tag[k]};
    end
  end

  // ===========================================================================
  // Candidates
  // ===========================================================================

  // Each function reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  // Held, coming or none. A tag that matches more than one live result of
  // its producer names no single one and counts as none.
  function automatic chain_class_e classify(
      chain_tag_t tag, logic [NumMontSlots-1:0] stored_valid, chain_tag_t stored_tag[NumMontSlots],
      logic [NumMontSlots-1:0] run_valid, chain_tag_t run_tag[NumMontSlots],
      logic [NumMontSlots-1:0] last, logic [NumMontSlots-1:0] wait_v,
      chain_tag_t wait_t[NumMontSlots], malu_chain_status_t alu);
    logic [1:0] p;
    logic [1:0] entry;
    logic       stored_hit;
    logic       run_hit;
    logic       wait_hit;
    p     = tag.producer[1:0];
    entry = {tag.owner, tag.seq[0]};
    if (tag.producer == CP_ALU) begin
      stored_hit = alu.stored[entry].valid && alu.stored[entry].tag == tag;
      run_hit    = alu.running.valid && alu.running.tag == tag;
      wait_hit   = alu.waiting.valid && alu.waiting.tag == tag;
      if (alu.last && alu.last_tag == tag) return CL_HELD;
    end else if (tag.producer < CP_ALU) begin
      stored_hit = stored_valid[p] && stored_tag[p] == tag;
      run_hit    = run_valid[p] && run_tag[p] == tag;
      wait_hit   = wait_v[p] && wait_t[p] == tag;
      if (run_hit && last[p] && !stored_hit && !wait_hit) return CL_HELD;
    end else begin
      return CL_NONE;
    end
    unique case ({
      stored_hit, run_hit, wait_hit
    })
      3'b100:         return CL_HELD;
      3'b010, 3'b001: return CL_COMING;
      default:        return CL_NONE;
    endcase
  endfunction

  // Size of a held result of an array slot
  function automatic word_count_t held_words(chain_tag_t tag, logic [NumMontSlots-1:0] last,
                                             word_count_t stored_words[NumMontSlots],
                                             word_count_t slot_words[NumMontSlots]);
    logic [1:0] p;
    p = tag.producer[1:0];
    return last[p] ? slot_words[p] : stored_words[p];
  endfunction

  // Every chained source of a command: all held, or one names no result
  typedef struct packed {
    logic held;
    logic bad;
  } source_check_t;

  function automatic source_check_t check_sources(
      mont_cmd_t cmd, owner_e [NumMontSlots-1:0] owner_map, logic [NumMontSlots-1:0] stored_valid,
      chain_tag_t stored_tag[NumMontSlots], word_count_t stored_words[NumMontSlots],
      word_count_t slot_words[NumMontSlots], logic [NumMontSlots-1:0] run_valid,
      chain_tag_t run_tag[NumMontSlots], logic [NumMontSlots-1:0] last,
      logic [NumMontSlots-1:0] wait_v, chain_tag_t wait_t[NumMontSlots], malu_chain_status_t alu);
    source_check_t       result;
    mont_src_t           sources[3];
    logic          [2:0] used;
    result     = '{held: 1'b1, bad: 1'b0};
    sources[0] = cmd.src_a;
    sources[1] = cmd.src_b;
    sources[2] = cmd.src_c;
    used       = {cmd.op == MC_PAIR, cmd.op == MC_MUL || cmd.op == MC_PAIR, cmd.op != MC_CLEAR};
    for (int unsigned i = 0; i < 3; i++) begin
      if (used[i] && sources[i].chain) begin
        if (sources[i].forward || cmd.op == MC_MOD_LOAD) result.bad = 1'b1;
        for (int unsigned j = 0; j < 2; j++) begin
          chain_tag_t   tag;
          chain_class_e class_id;
          tag = sources[i].candidate[j];
          class_id = classify(tag, stored_valid, stored_tag, run_valid, run_tag, last, wait_v,
                              wait_t, alu);
          if (tag.owner != cmd.owner) result.bad = 1'b1;
          if (tag.producer < CP_ALU && owner_map[tag.producer[1:0]] != cmd.owner) begin
            result.bad = 1'b1;
          end
          if (tag.producer == CP_ALU && cmd.words > word_count_t'(NarrowWords)) result.bad = 1'b1;
          if (class_id == CL_NONE) result.bad = 1'b1;
          if (class_id != CL_HELD) result.held = 1'b0;
          if (class_id == CL_HELD && tag.producer < CP_ALU && held_words(
                  tag, last, stored_words, slot_words
              ) != cmd.words) begin
            result.bad = 1'b1;
          end
        end
      end
    end
    return result;
  endfunction

  // A used chained source names the tag
  function automatic logic names_tag(mont_cmd_t cmd, chain_tag_t tag);
    logic result;
    result = 1'b0;
    if (cmd.op == MC_MUL || cmd.op == MC_PAIR) begin
      if (cmd.src_a.chain && (cmd.src_a.candidate[0] == tag || cmd.src_a.candidate[1] == tag)) begin
        result = 1'b1;
      end
      if (cmd.src_b.chain && (cmd.src_b.candidate[0] == tag || cmd.src_b.candidate[1] == tag)) begin
        result = 1'b1;
      end
      if (cmd.op == MC_PAIR && cmd.src_c.chain &&
          (cmd.src_c.candidate[0] == tag || cmd.src_c.candidate[1] == tag)) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Slots a command names
  // ===========================================================================

  typedef struct packed {
    logic [NumMontSlots-1:0] targets;
    logic [NumMontSlots-1:0] unloads;
  } slots_t;

  function automatic slots_t command_slots(mont_cmd_t cmd, logic [NumMontSlots-1:0] wide);
    slots_t       result;
    logic   [1:0] halves;
    logic         wide_cmd;
    wide_cmd = cmd.words > word_count_t'(NarrowWords);
    halves   = cmd.slot[1] ? 2'b10 : 2'b01;
    if ((cmd.op == MC_MOD_LOAD && cmd.both_halves) || cmd.op == MC_PAIR) halves = 2'b11;
    result = '0;
    for (int unsigned h = 0; h < 2; h++) begin
      if (halves[h] && cmd.op != MC_CLEAR) result.targets[2*h+32'(cmd.slot[0])] = 1'b1;
      if (halves[h] && cmd.op == MC_MOD_LOAD) begin
        result.unloads[2*h+1] = !cmd.slot[0] && wide_cmd;
        result.unloads[2*h]   = cmd.slot[0] && wide[2*h];
      end
    end
    return result;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  slots_t                    cmd_slots;
  logic   [NumMontSlots-1:0] cmd_places;
  logic   [             1:0] cmd_primary;
  logic                      cmd_chained;

  assign cmd_slots  = command_slots(cmd_i, wide_live);
  assign cmd_places = cmd_slots.targets | cmd_slots.unloads;

  // The command is kept in the place of its lowest target slot
  always_comb begin
    cmd_primary = '0;
    for (int k = NumMontSlots - 1; k >= 0; k--) begin
      if (cmd_slots.targets[k]) cmd_primary = 2'(k);
    end
  end
  assign cmd_chained = cmd_i.src_a.chain || cmd_i.src_b.chain || cmd_i.src_c.chain;

  // ===========================================================================
  // Acceptance check
  // ===========================================================================

  logic          [NumMontSlots-1:0] owner_ok;
  logic          [NumMontSlots-1:0] holds_modulus;
  logic          [NumMontSlots-1:0] slot_busy;
  logic                             size_ok;
  logic                             cmd_fault;
  logic                             cmd_fault_base;
  // A new command is only checked, never launched in its own cycle
  /* verilator lint_off UNUSEDSIGNAL */
  source_check_t                    cmd_sources;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      owner_ok[k] = owner_map_i[k] == cmd_i.owner;
      holds_modulus[k] = loaded_live[k] && mod_id_q[k] == cmd_i.mod_id && words_q[k] == cmd_i.words;
    end
    cmd_sources = check_sources(
      cmd_i,
      owner_seen_q,
      stored_valid_q,
      stored_tag_q,
      stored_words_q,
      words_q,
      run_valid_q,
      run_tag_q,
      last_now,
      wait_valid,
      wait_tag,
      malu_chain_i
    );
    size_ok = cmd_i.words >= word_count_t'(MinWords) && cmd_i.words <= word_count_t'(MaxWords) &&
        !(cmd_i.slot[0] && cmd_i.words > word_count_t'(NarrowWords));
    cmd_fault_base = (cmd_slots.targets & ~owner_ok) != '0 || !size_ok;
    unique case (cmd_i.op)
      MC_MOD_LOAD:
      cmd_fault_base = cmd_fault_base || (cmd_slots.unloads & (slot_busy | ~owner_ok)) != '0;
      MC_MUL, MC_PAIR:
      cmd_fault_base = cmd_fault_base || (cmd_slots.targets & ~holds_modulus) != '0;
      default: cmd_fault_base = cmd_i.owner != OWN_MEXP;
    endcase
    cmd_fault = cmd_fault_base || (cmd_i.op != MC_CLEAR && cmd_sources.bad);
  end

  // ===========================================================================
  // Acceptance
  // ===========================================================================

  logic cmd_fire;
  logic load_take;
  logic cmd_take;
  logic clear_fire;
  logic halt_start;

  always_comb begin
    cmd_ready_o = !halt_i && state_q == WS_IDLE;
    if (cmd_i.op != MC_CLEAR) begin
      cmd_ready_o = cmd_ready_o && (cmd_places & place_valid_q) == '0;
    end
    // Without a chained source a command waits for its slots to be idle,
    // as the issuers that do not chain expect
    if (cmd_i.op != MC_CLEAR && !cmd_chained) begin
      cmd_ready_o = cmd_ready_o && (cmd_places & slot_busy) == '0;
    end
  end

  assign cmd_fire   = cmd_valid_i && cmd_ready_o;
  // A MOD_LOAD never has a chained source, so its only source check is the
  // chain bit of its modulus
  assign load_take  = cmd_fire && cmd_i.op == MC_MOD_LOAD && !cmd_fault_base && !cmd_i.src_a.chain;
  assign cmd_take   = cmd_fire && !cmd_fault && cmd_i.op != MC_CLEAR;
  assign clear_fire = cmd_fire && !cmd_fault && cmd_i.op == MC_CLEAR;
  assign halt_start = halt_i && !halted_q && (state_q == WS_IDLE || state_q == WS_DRAIN);

  // ===========================================================================
  // Waiting commands
  // ===========================================================================

  logic      [NumMontSlots-1:0] wait_bad;
  logic      [NumMontSlots-1:0] ready;
  logic      [NumMontSlots-1:0] launch_one;
  logic      [NumMontSlots-1:0] launch_targets;
  logic      [NumMontSlots-1:0] launch_unloads;
  logic      [NumMontSlots-1:0] drop_targets;
  mont_cmd_t                    launch_cmd;
  // Unloads come from the span recorded at acceptance
  /* verilator lint_off UNUSEDSIGNAL */
  slots_t                       launch_slots;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [NumMontSlots-1:0] launch_span;
  logic                         direct;

  always_comb begin
    ready        = '0;
    wait_bad     = '0;
    drop_targets = '0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      source_check_t sources;
      logic          slots_free;
      sources = check_sources(
        place_cmd_q[k],
        owner_seen_q,
        stored_valid_q,
        stored_tag_q,
        stored_words_q,
        words_q,
        run_valid_q,
        run_tag_q,
        last_now,
        wait_valid,
        wait_tag,
        malu_chain_i
      );
      slots_free = 1'b1;
      for (int unsigned t = 0; t < NumMontSlots; t++) begin
        // A context takes its next start once the half has selected the
        // last row of its product and leaves it in the next cycle.
        if (place_span_q[k][t] &&
            ((run_valid_q[t] && !last_now[t]) || (half_busy_i[t] && !nprime_done_i[t]))) begin
          slots_free = 1'b0;
        end
      end
      if (place_valid_q[k] && place_primary_q[k]) begin
        wait_bad[k] = sources.bad;
        ready[k]    = running && reader_free_i && slots_free && sources.held && !sources.bad;
        if (sources.bad) drop_targets = drop_targets | place_span_q[k];
      end
    end

    // oldest first
    launch_one = '0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      launch_one[k] = ready[k] && (ready & older_q[k]) == '0;
    end
  end

  always_comb begin
    launch_cmd  = '0;
    launch_span = '0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      if (launch_one[k]) begin
        launch_cmd  = place_cmd_q[k];
        launch_span = place_span_q[k];
      end
    end
    if (direct) begin
      launch_cmd  = cmd_i;
      launch_span = cmd_places;
    end
    launch_slots = command_slots(launch_cmd, wide_q);
    if (launch_one == '0 && !direct) launch_slots = '0;
  end

  always_comb begin
    launch_targets = launch_slots.targets;
    launch_unloads = launch_span & ~launch_slots.targets;
  end

  // A command without chained sources that finds nothing to wait for is
  // launched in the cycle it is accepted, as in the earlier design
  // Without chained sources the source checks cannot fail, so the direct
  // launch leaves them off its path.
  assign direct = cmd_valid_i && cmd_ready_o && !cmd_fault_base && cmd_i.op != MC_CLEAR &&
      !cmd_chained && running && reader_free_i && launch_one == '0;
  assign launch_o = launch_one != '0 || direct;

  // ===========================================================================
  // Launch
  // ===========================================================================

  // A source forwarded by address is copied only while the slot that holds
  // the remembered result runs no product, so the copy ends long before that
  // slot selects its next result.

  function automatic front_src_t source_path(
      mont_src_t src, logic [1:0] forward_valid, logic [1:0] forward_slot[2],
      opmem_addr_t forward_dest[2], logic [NumMontSlots-1:0] run_valid);
    front_src_t result;
    chain_tag_t tag;
    tag    = src.pick ? src.candidate[1] : src.candidate[0];
    result = '{kind: RK_MEMORY, store: '0, check: 1'b0, alu: 1'b0, tag: tag, addr: src.addr};
    if (src.chain) begin
      result.alu   = src.candidate[0].producer == CP_ALU || src.candidate[1].producer == CP_ALU;
      result.kind  = (tag.producer == CP_ALU) ? RK_ALU : RK_STORE;
      result.store = (tag.producer == CP_ALU) ? {tag.owner, tag.seq[0]} : tag.producer[1:0];
      result.check = 1'b1;
    end else if (src.forward && forward_valid[src.half] && forward_dest[src.half] == src.addr &&
                 !run_valid[forward_slot[src.half]]) begin
      result.kind  = RK_STORE;
      result.store = forward_slot[src.half];
    end
    return result;
  endfunction

  logic [1:0] forward_slot[2];

  assign forward_slot[0] = forward_slot_i[0] ? 2'd1 : 2'd0;
  assign forward_slot[1] = forward_slot_i[1] ? 2'd3 : 2'd2;

  // The reader's view of every command that may launch is formed beside
  // the launch decision, which then only selects one of them.
  function automatic front_launch_t launch_view(
      mont_cmd_t cmd, logic [1:0] forward_valid, logic [1:0] half_slot[2],
      opmem_addr_t forward_dest[2], logic [NumMontSlots-1:0] run_valid);
    front_launch_t                    view;
    logic          [NumMontSlots-1:0] targets;
    targets         = command_slots(cmd, '0).targets;
    view            = '0;
    view.op         = (cmd.op == MC_MOD_LOAD) ? CO_NPRIME : CO_PRODUCT;
    view.pair       = cmd.op == MC_PAIR;
    view.context_id = cmd.slot[0];
    view.halves     = {targets[3] | targets[2], targets[1] | targets[0]};
    view.words      = cmd.words;
    view.a          = source_path(cmd.src_a, forward_valid, half_slot, forward_dest, run_valid);
    view.b          = source_path(cmd.src_b, forward_valid, half_slot, forward_dest, run_valid);
    view.c          = source_path(cmd.src_c, forward_valid, half_slot, forward_dest, run_valid);
    return view;
  endfunction

  always_comb begin
    launch_cmd_o = '0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      if (launch_one[k]) begin
        launch_cmd_o = launch_cmd_o |
            launch_view(place_cmd_q[k], forward_valid_i, forward_slot, forward_dest_i, run_valid_q);
      end
    end
    if (direct) begin
      launch_cmd_o = launch_view(cmd_i, forward_valid_i, forward_slot, forward_dest_i, run_valid_q);
    end
  end

  // ===========================================================================
  // Wipe sequence
  // ===========================================================================

  wipe_state_e state_d;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      WS_IDLE: begin
        if (halt_start) state_d = WS_ZERO;
        else if (clear_fire) state_d = WS_DRAIN;
      end
      WS_DRAIN: begin
        if (halt_start || write_empty_i) state_d = WS_ZERO;
      end
      WS_ZERO: begin
        if (wipe_row_q == RowW'(WipeRows - 1)) state_d = WS_WAIT;
      end
      WS_WAIT: begin
        if (half_idle_i == 2'b11) state_d = WS_IDLE;
      end
      default: state_d = WS_ZERO;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= WS_IDLE;
      state_n_q    <= ~WS_IDLE;
      wipe_row_q   <= '0;
      wipe_clear_q <= 1'b0;
      halted_q     <= 1'b0;
    end else begin
      state_q   <= state_d;
      state_n_q <= ~state_d;
      if (state_q == WS_ZERO) begin
        wipe_row_q <= wipe_row_q + 1'b1;
      end else begin
        wipe_row_q <= '0;
      end

      if (clear_fire) begin
        wipe_clear_q <= 1'b1;
      end else if (halt_i || state_q == WS_IDLE) begin
        wipe_clear_q <= 1'b0;
      end

      // A halt during a CLEAR rides on its wipe
      if (!halt_i) begin
        halted_q <= 1'b0;
      end else if (halt_start || state_q != WS_IDLE) begin
        halted_q <= 1'b1;
      end
    end
  end

  assign wipe_o      = state_q == WS_ZERO;
  assign half_wipe_o = state_q == WS_ZERO && wipe_row_q == '0;
  assign drop_o      = state_q == WS_ZERO || halt_i;

  // ===========================================================================
  // Slot table, places and tags
  // ===========================================================================

  logic [NumMontSlots-1:0] done_d;
  logic                    empty_all;

  assign empty_all = !running || map_changed;

  always_comb begin
    done_d = '0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      done_d[k] = (run_load_q[k] && nprime_done_i[k]) || write_done_i[k];
    end
    if (state_q != WS_IDLE || halt_i) begin
      done_d = '0;
    end
    if (state_q == WS_WAIT && state_d == WS_IDLE && wipe_clear_q && !halt_i) begin
      done_d = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q        <= '0;
      wide_q          <= '0;
      mod_id_q        <= '{default: '0};
      words_q         <= '{default: '0};
      owner_seen_q    <= '{default: OWN_MEXP};
      place_valid_q   <= '0;
      place_primary_q <= '0;
      place_link_q    <= '{default: '0};
      place_span_q    <= '{default: '0};
      place_cmd_q     <= '{default: mont_cmd_t'('0)};
      older_q         <= '{default: '0};
      run_valid_q     <= '0;
      run_load_q      <= '0;
      run_tag_q       <= '{default: chain_tag_t'('0)};
      run_last_row_q  <= '{default: '0};
      run_dest_q      <= '{default: '0};
      stored_valid_q  <= '0;
      stored_tag_q    <= '{default: chain_tag_t'('0)};
      stored_words_q  <= '{default: '0};
      done_q          <= '0;
      fault_q         <= '0;
    end else begin
      done_q       <= done_d;
      fault_q      <= '0;
      owner_seen_q <= owner_map_i;
      loaded_q     <= loaded_live;
      wide_q       <= wide_live;

      if ((cmd_fire && cmd_fault) || wait_bad != '0) begin
        fault_q.valid  <= 1'b1;
        fault_q.status <= ST_SLOT_OWNER;
      end

      // results
      for (int unsigned k = 0; k < NumMontSlots; k++) begin
        if (first_now[k]) stored_valid_q[k] <= 1'b0;
        if (last_now[k]) begin
          run_valid_q[k]    <= 1'b0;
          stored_valid_q[k] <= 1'b1;
          stored_tag_q[k]   <= run_tag_q[k];
          stored_words_q[k] <= words_q[k];
        end
        if (run_load_q[k] && nprime_done_i[k]) run_load_q[k] <= 1'b0;
      end

      // faulted commands leave their places
      place_valid_q <= place_valid_q & ~drop_targets;

      // A new map or a stop empties everything, and a command accepted in
      // the cycle of a new map is kept
      if (empty_all) begin
        place_valid_q  <= '0;
        run_valid_q    <= '0;
        stored_valid_q <= '0;
        if (!running) run_load_q <= '0;
      end

      // launch
      if (launch_o) begin
        place_valid_q <= place_valid_q & ~drop_targets & ~launch_targets & ~launch_unloads;
        for (int unsigned k = 0; k < NumMontSlots; k++) begin
          if (launch_targets[k]) begin
            run_valid_q[k] <= launch_cmd.op != MC_MOD_LOAD;
            run_load_q[k] <= launch_cmd.op == MC_MOD_LOAD;
            run_tag_q[k] <= result_tag(launch_cmd, k);
            run_last_row_q[k] <= RowW'((launch_cmd.words - 1'b1) >> 2);
            run_dest_q[k]     <= (k >= 2 && launch_cmd.op == MC_PAIR) ? launch_cmd.dest_b :
                launch_cmd.dest_a;
          end
          if (launch_cmd.op == MC_MOD_LOAD && (launch_targets[k] || launch_unloads[k])) begin
            stored_valid_q[k] <= 1'b0;
          end
        end
      end

      // acceptance
      // A place takes the command's fields on every acceptance, and only a
      // command that is taken and not launched at once makes it valid. This
      // keeps the source checks off the enables of the wide registers.
      if (cmd_fire && cmd_i.op != MC_CLEAR) begin
        for (int unsigned k = 0; k < NumMontSlots; k++) begin
          if (cmd_places[k]) begin
            place_primary_q[k] <= k == 32'(cmd_primary);
            place_link_q[k]    <= cmd_primary;
          end
          if (k == 32'(cmd_primary)) begin
            place_span_q[k] <= cmd_places;
            place_cmd_q[k]  <= cmd_i;
            for (int unsigned j = 0; j < NumMontSlots; j++) begin
              older_q[j][k] <= 1'b0;
              older_q[k][j] <= place_valid_q[j] && place_primary_q[j] && !launch_one[j];
            end
          end
        end
      end
      if (cmd_take && !direct) begin
        for (int unsigned k = 0; k < NumMontSlots; k++) begin
          if (cmd_places[k]) place_valid_q[k] <= 1'b1;
        end
      end
      if (load_take) begin
        for (int unsigned k = 0; k < NumMontSlots; k++) begin
          if (cmd_slots.targets[k]) begin
            loaded_q[k] <= 1'b1;
            wide_q[k]   <= cmd_i.words > word_count_t'(NarrowWords);
            mod_id_q[k] <= cmd_i.mod_id;
            words_q[k]  <= cmd_i.words;
          end
          if (cmd_slots.unloads[k]) begin
            loaded_q[k] <= 1'b0;
            wide_q[k]   <= 1'b0;
          end
        end
      end

      if (state_q == WS_ZERO) begin
        loaded_q     <= '0;
        wide_q       <= '0;
        mod_id_q     <= '{default: '0};
        words_q      <= '{default: '0};
        run_load_q   <= '0;
        run_tag_q    <= '{default: chain_tag_t'('0)};
        stored_tag_q <= '{default: chain_tag_t'('0)};
        place_cmd_q  <= '{default: mont_cmd_t'('0)};
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      slot_busy[k] = place_valid_q[k] || run_valid_q[k] || run_load_q[k] || write_pending_i[k] ||
          done_q[k];
      push_o[k] = running && first_now[k];
      push_dest_o[k] = run_dest_q[k];
      push_words_o[k] = words_q[k];
    end
  end

  // A stored result that a waiting command still names is being replaced
  always_comb begin
    store_lost_o = 1'b0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      for (int unsigned j = 0; j < NumMontSlots; j++) begin
        if (first_now[k] && stored_valid_q[k] && place_valid_q[j] && place_primary_q[j] &&
            names_tag(
                place_cmd_q[j], stored_tag_q[k]
            )) begin
          store_lost_o = 1'b1;
        end
      end
    end
  end

  assign first_o      = first_now;
  assign row_o        = running ? row_now : '0;
  assign last_o       = running ? last_now : '0;
  assign clear_o      = clear_fire;
  assign place_busy_o = place_valid_q;
  assign slot_busy_o  = slot_busy;
  assign done_o       = halt_i ? '0 : done_q;
  assign fault_o      = fault_q;
  assign active_o     = state_q != WS_IDLE || slot_busy != '0 || (halt_i && !halted_q);
  assign state_o      = state_q;
  assign state_n_o    = state_n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(MontAcceptNoWipe, cmd_fire |-> state_q == WS_IDLE && !halt_i)
  `PRI_ASSERT(MontAcceptPlace,
              (cmd_fire && cmd_i.op != MC_CLEAR) |-> (cmd_places & place_valid_q) == '0)
  `PRI_ASSERT(MontLaunchOne, $onehot0(launch_one))
  `PRI_ASSERT(MontLaunchReader, launch_o |-> reader_free_i)
  `PRI_ASSERT(MontMapChangeIdle, map_changed |-> slot_busy == '0)
  `PRI_ASSERT(MontContextSize, !(loaded_q[1] && wide_q[0]) && !(loaded_q[3] && wide_q[2]))
  `PRI_ASSERT(MontDrainOnlyClear, state_q == WS_DRAIN |-> wipe_clear_q || halt_i)
  for (genvar k = 0; k < NumMontSlots; k++) begin : g_place_check
    `PRI_ASSERT(
        MontPlaceLink,
        place_valid_q[k] |-> (place_valid_q[place_link_q[k]] && place_primary_q[place_link_q[k]]))
  end



endmodule
