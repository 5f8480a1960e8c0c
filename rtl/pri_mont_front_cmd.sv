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
    // the value malu_chain_i takes in the next cycle, its tags only
    /* verilator lint_off UNUSEDSIGNAL */
    input  malu_chain_status_t                    malu_chain_next_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // selected result rows of the halves
    input  logic               [             1:0] result_valid_i,
    input  logic               [             1:0] result_context_i,
    input  logic               [        RowW-1:0] result_row_i     [           2],
    input  logic               [             1:0] result_last_i,
    input  logic               [NumMontSlots-1:0] slot_last_i,
    output logic               [             1:0] result_ready_o,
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
    output opmem_addr_t                           push_dest_o      [NumMontSlots],
    output word_count_t                           push_words_o     [NumMontSlots],
    input  logic               [NumMontSlots-1:0] write_pending_i,
    input  logic               [NumMontSlots-1:0] unwritten_i,
    input  logic               [NumMontSlots-1:0] write_done_i,
    input  logic                                  write_empty_i,
    // address-compare forwarding
    input  logic               [             1:0] forward_valid_i,
    input  logic               [             1:0] forward_slot_i,
    input  opmem_addr_t                           forward_dest_i   [           2],
    // operand reader
    input  logic                                  reader_free_i,
    output logic                                  launch_o,
    // the reader's view of each place's command and of the port's, and
    // which of them launches
    output front_launch_t                         launch_view_o    [    NumViews],
    output logic               [    NumViews-1:0] launch_pick_o,
    // wipe
    output logic                                  wipe_o,
    output logic                                  half_wipe_o,
    output logic                                  drop_o,
    output logic                                  port_drop_o,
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
  logic                           zero_q;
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

  // what each place starts on its own slot, kept per slot so that a launch
  // only enables these registers into the running ones
  logic        [NumMontSlots-1:0] place_target_q;
  logic        [NumMontSlots-1:0] place_product_q;
  chain_tag_t                     place_tag_q     [NumMontSlots];
  logic        [        RowW-1:0] place_last_row_q[NumMontSlots];
  opmem_addr_t                    place_dest_q    [NumMontSlots];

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

  // A row of a slot whose last result still waits for its write-back is
  // held on the result port, so that the store keeps that result
  always_comb begin
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      row_now[k] = run_valid_q[k] && result_valid_i[k/2] && result_context_i[k/2] == 1'(k % 2) &&
          !unwritten_i[k];
      first_now[k] = row_now[k] && result_row_i[k/2] == '0;
      last_now[k] = run_valid_q[k] && slot_last_i[k] && !unwritten_i[k];
    end
    for (int unsigned h = 0; h < 2; h++) begin
      store_take_o[h]   = running && (row_now[2*h] || row_now[2*h+1]);
      result_ready_o[h] = !unwritten_i[2*h+32'(result_context_i[h])];
    end
  end

  // ===========================================================================
  // Tags of every slot
  // ===========================================================================

  chain_tag_t                    wait_tag   [NumMontSlots];
  logic       [NumMontSlots-1:0] wait_valid;

  assign wait_valid = place_valid_q & place_product_q;
  assign wait_tag   = place_tag_q;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chain_tag_t result_tag(mont_cmd_t cmd, int unsigned slot);
    return '{owner: cmd.owner, producer: chain_producer_e'(slot), seq: cmd.seq};
  endfunction

  function automatic opmem_addr_t slot_dest(mont_cmd_t cmd, int unsigned slot);
    return (slot >= 2 && cmd.op == MC_PAIR) ? cmd.dest_b : cmd.dest_a;
  endfunction

  function automatic logic [RowW-1:0] last_row(word_count_t words);
    return RowW'((words - 1'b1) >> 2);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    chain_o = '0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      chain_o.last[k]    = running && last_now[k];
      chain_o.stored[k]  = '{valid: stored_valid_q[k], tag: stored_tag_q[k]};
      chain_o.running[k] = '{valid: run_valid_q[k], tag: run_tag_q[k]};
      chain_o.waiting[k] = '{valid: wait_valid[k], tag: wait_tag[k]};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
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

  // ===========================================================================
  // Candidates
  // ===========================================================================

  // Each function reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  // Which live tags of its producer a candidate equals
  typedef struct packed {
    logic stored;
    logic running;
    logic waiting;
    logic last;
  } tag_match_t;

  typedef tag_match_t [2:0][1:0] command_match_t;

  // The candidates of every place compared with the live tags, registered
  // from the values that both sides take in the next cycle
  command_match_t [NumMontSlots-1:0] match_q;
  command_match_t [NumMontSlots-1:0] match_live;
  logic           [NumMontSlots-1:0] followed_q;

  function automatic tag_match_t match_tags(
      chain_tag_t tag, chain_tag_t stored_tag[NumMontSlots], chain_tag_t run_tag[NumMontSlots],
      chain_tag_t wait_t[NumMontSlots], malu_chain_status_t alu);
    logic       [1:0] p;
    logic       [1:0] entry;
    tag_match_t       match;
    p = tag.producer[1:0];
    entry = {tag.owner, tag.seq[0]};
    match = '{
        stored: stored_tag[p] == tag,
        running: run_tag[p] == tag,
        waiting: wait_t[p] == tag,
        last: 1'b0
    };
    if (tag.producer == CP_ALU) begin
      match = '{
          stored: alu.stored[entry].tag == tag,
          running: alu.running.tag == tag,
          waiting: alu.waiting.tag == tag,
          last: alu.last_tag == tag
      };
    end
    return match;
  endfunction

  // Held, coming or none. A tag that matches more than one live result of
  // its producer names no single one and counts as none.
  function automatic chain_class_e classify(
      chain_tag_t tag, tag_match_t match, logic [NumMontSlots-1:0] stored_valid,
      logic [NumMontSlots-1:0] run_valid, logic [NumMontSlots-1:0] last,
      logic [NumMontSlots-1:0] wait_v, malu_chain_status_t alu);
    logic [1:0] p;
    logic [1:0] entry;
    logic       stored_hit;
    logic       run_hit;
    logic       wait_hit;
    p     = tag.producer[1:0];
    entry = {tag.owner, tag.seq[0]};
    if (tag.producer == CP_ALU) begin
      stored_hit = alu.stored[entry].valid && match.stored;
      run_hit    = alu.running.valid && match.running;
      wait_hit   = alu.waiting.valid && match.waiting;
      if (alu.last && match.last) return CL_HELD;
    end else if (tag.producer < CP_ALU) begin
      stored_hit = stored_valid[p] && match.stored;
      run_hit    = run_valid[p] && match.running;
      wait_hit   = wait_v[p] && match.waiting;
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

  // A held result of an array slot has the command's size. Both compares
  // are made from registers and the last select only picks one.
  function automatic logic held_size_ok(chain_tag_t tag, logic [NumMontSlots-1:0] last,
                                        word_count_t stored_words[NumMontSlots],
                                        word_count_t slot_words[NumMontSlots], word_count_t words);
    logic [1:0] p;
    logic       stored_ok;
    logic       slot_ok;
    p         = tag.producer[1:0];
    stored_ok = stored_words[p] == words;
    slot_ok   = slot_words[p] == words;
    return last[p] ? slot_ok : stored_ok;
  endfunction

  // Every chained source of a command: all held, or one names no result
  typedef struct packed {
    logic held;
    logic bad;
  } source_check_t;

  function automatic source_check_t check_sources(
      mont_cmd_t cmd, owner_e [NumMontSlots-1:0] owner_map, logic [NumMontSlots-1:0] stored_valid,
      word_count_t stored_words[NumMontSlots], word_count_t slot_words[NumMontSlots],
      logic [NumMontSlots-1:0] run_valid, logic [NumMontSlots-1:0] last,
      logic [NumMontSlots-1:0] wait_v, malu_chain_status_t alu, command_match_t match);
    source_check_t                    result;
    mont_src_t                        sources   [3];
    logic          [             2:0] used;
    logic          [NumMontSlots-1:0] own_slots;
    result     = '{held: 1'b1, bad: 1'b0};
    own_slots  = command_slots(cmd, '0).targets;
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
          tag      = sources[i].candidate[j];
          class_id = classify(tag, match[i][j], stored_valid, run_valid, last, wait_v, alu);
          if (tag.owner != cmd.owner) result.bad = 1'b1;
          if (tag.producer < CP_ALU && owner_map[tag.producer[1:0]] != cmd.owner) begin
            result.bad = 1'b1;
          end
          if (tag.producer == CP_ALU && cmd.words > word_count_t'(NarrowWords)) result.bad = 1'b1;
          if (class_id == CL_NONE) result.bad = 1'b1;
          // The command's own waiting tag would make it wait for itself
          if (tag.producer < CP_ALU && own_slots[tag.producer[1:0]] && tag.seq == cmd.seq) begin
            result.bad = 1'b1;
          end
          if (class_id != CL_HELD) result.held = 1'b0;
          if (class_id == CL_HELD && tag.producer < CP_ALU && !held_size_ok(
                  tag, last, stored_words, slot_words, cmd.words
              )) begin
            result.bad = 1'b1;
          end
        end
      end
    end
    return result;
  endfunction

  // What a candidate needs of the live tags. Everything here is fixed while
  // its command waits, or changes only with a slot's size, so it is formed a
  // cycle ahead and the launch decision reads registers.
  typedef struct packed {
    logic                    live;          // used chained source
    logic                    fault;         // fails a check of its own fields
    logic                    alu;           // producer is the ALU
    logic [NumMontSlots-1:0] slot;          // producer slot
    logic [3:0]              entry;         // entry of the ALU store
    logic                    kept_differs;  // stored result of the slot has another s
    logic                    last_differs;  // running result of the slot has another s
  } candidate_t;

  typedef candidate_t [2:0][1:0] command_terms_t;

  function automatic command_terms_t candidate_terms(
      mont_cmd_t cmd, owner_e [NumMontSlots-1:0] owner_map, logic [NumMontSlots-1:0] kept_differs,
      logic [NumMontSlots-1:0] last_differs);
    command_terms_t                    result;
    mont_src_t                         sources   [3];
    logic           [             2:0] used;
    logic           [NumMontSlots-1:0] own_slots;
    own_slots  = command_slots(cmd, '0).targets;
    sources[0] = cmd.src_a;
    sources[1] = cmd.src_b;
    sources[2] = cmd.src_c;
    used       = {cmd.op == MC_PAIR, cmd.op == MC_MUL || cmd.op == MC_PAIR, cmd.op != MC_CLEAR};
    result     = '0;
    for (int unsigned i = 0; i < 3; i++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        chain_tag_t       tag;
        logic       [1:0] p;
        tag               = sources[i].candidate[j];
        p                 = tag.producer[1:0];
        result[i][j].live = used[i] && sources[i].chain;
        result[i][j].alu  = tag.producer == CP_ALU;
        if (tag.producer < CP_ALU) result[i][j].slot[p] = 1'b1;
        result[i][j].entry[{tag.owner, tag.seq[0]}] = 1'b1;
        result[i][j].kept_differs = kept_differs[p];
        result[i][j].last_differs = last_differs[p];
        result[i][j].fault = sources[i].forward || cmd.op == MC_MOD_LOAD ||
            tag.owner != cmd.owner || tag.producer > CP_ALU ||
            (tag.producer == CP_ALU && cmd.words > word_count_t'(NarrowWords)) ||
            (tag.producer < CP_ALU && owner_map[p] != cmd.owner) ||
            (tag.producer < CP_ALU && own_slots[p] && tag.seq == cmd.seq);
      end
    end
    return result;
  endfunction

  // Which live results of its producer a candidate hits
  typedef struct packed {
    logic stored;
    logic running;
    logic waiting;
  } candidate_hit_t;

  function automatic candidate_hit_t candidate_hits(
      candidate_t term, tag_match_t match, logic [NumMontSlots-1:0] stored_valid,
      logic [NumMontSlots-1:0] run_valid, logic [NumMontSlots-1:0] wait_v, malu_chain_status_t alu);
    logic           [3:0] alu_stored;
    candidate_hit_t       hit;
    for (int unsigned e = 0; e < 4; e++) alu_stored[e] = alu.stored[e].valid;
    if (term.alu) begin
      hit = '{
          stored: (term.entry & alu_stored) != '0 && match.stored,
          running: alu.running.valid && match.running,
          waiting: alu.waiting.valid && match.waiting
      };
    end else begin
      hit = '{
          stored: (term.slot & stored_valid) != '0 && match.stored,
          running: (term.slot & run_valid) != '0 && match.running,
          waiting: (term.slot & wait_v) != '0 && match.waiting
      };
    end
    return hit;
  endfunction

  // The check of the waiting command split on the slots' last rows. A
  // command is ready when ok is set, every slot of need selects its last row
  // and no slot of forbid does, so that the last rows enter the launch
  // decision at its end.
  typedef struct packed {
    logic                    ok;
    logic [NumMontSlots-1:0] need;
    logic [NumMontSlots-1:0] forbid;
  } source_terms_t;

  function automatic source_terms_t source_terms(
      command_terms_t terms, logic [NumMontSlots-1:0] stored_valid,
      logic [NumMontSlots-1:0] run_valid, logic [NumMontSlots-1:0] wait_v, malu_chain_status_t alu,
      command_match_t match);
    source_terms_t result;
    result = '{ok: 1'b1, need: '0, forbid: '0};
    for (int unsigned i = 0; i < 3; i++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        candidate_t     term;
        candidate_hit_t hit;
        logic           held;
        logic           run_only;
        term     = terms[i][j];
        hit      = candidate_hits(term, match[i][j], stored_valid, run_valid, wait_v, alu);
        held     = hit.stored && !hit.running && !hit.waiting;
        run_only = !hit.stored && hit.running && !hit.waiting;
        if (term.live) begin
          if (term.fault) result.ok = 1'b0;
          if (term.alu) begin
            if (!held && !(alu.last && match[i][j].last)) result.ok = 1'b0;
          end else begin
            // A result still running is held once its last row is selected
            if (!run_only && !(held && !(term.kept_differs && term.last_differs))) begin
              result.ok = 1'b0;
            end
            if (run_only || (held && term.kept_differs)) result.need = result.need | term.slot;
            if ((held || run_only) && term.last_differs) result.forbid = result.forbid | term.slot;
          end
        end
      end
    end
    return result;
  endfunction

  // A candidate that names no single result, or a held one of another s
  function automatic logic source_fault(
      command_terms_t terms, logic [NumMontSlots-1:0] stored_valid,
      logic [NumMontSlots-1:0] run_valid, logic [NumMontSlots-1:0] last,
      logic [NumMontSlots-1:0] wait_v, malu_chain_status_t alu, command_match_t match);
    logic bad;
    bad = 1'b0;
    for (int unsigned i = 0; i < 3; i++) begin
      for (int unsigned j = 0; j < 2; j++) begin
        candidate_t     term;
        candidate_hit_t hit;
        logic           named;
        logic           held;
        logic           run_only;
        logic           last_slot;
        term      = terms[i][j];
        hit       = candidate_hits(term, match[i][j], stored_valid, run_valid, wait_v, alu);
        held      = hit.stored && !hit.running && !hit.waiting;
        run_only  = !hit.stored && hit.running && !hit.waiting;
        named     = held || run_only || (!hit.stored && !hit.running && hit.waiting);
        last_slot = (term.slot & last) != '0;
        if (term.live) begin
          if (term.fault) bad = 1'b1;
          if (term.alu) begin
            if (!named && !(alu.last && match[i][j].last)) bad = 1'b1;
          end else begin
            if (!named) bad = 1'b1;
            if (held && (last_slot ? term.last_differs : term.kept_differs)) bad = 1'b1;
            if (run_only && last_slot && term.last_differs) bad = 1'b1;
          end
        end
      end
    end
    return bad;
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

  logic [NumMontSlots-1:0] owner_ok;
  logic [NumMontSlots-1:0] holds_modulus;
  logic [NumMontSlots-1:0] slot_busy;
  logic                    size_ok;
  logic                    source_flags_bad;
  logic                    cmd_fault;

  // The candidates of a chained source are checked from the cycle after
  // acceptance, by the check of the waiting command. Their compares do not
  // fit in the acceptance cycle beside the place registers.
  always_comb begin
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      owner_ok[k] = owner_map_i[k] == cmd_i.owner;
      holds_modulus[k] = loaded_live[k] && mod_id_q[k] == cmd_i.mod_id && words_q[k] == cmd_i.words;
    end
    source_flags_bad = (cmd_i.src_a.chain && (cmd_i.src_a.forward || cmd_i.op == MC_MOD_LOAD)) ||
        (cmd_i.src_b.chain && cmd_i.src_b.forward && cmd_i.op inside {MC_MUL, MC_PAIR}) ||
        (cmd_i.src_c.chain && cmd_i.src_c.forward && cmd_i.op == MC_PAIR);
    size_ok = cmd_i.words >= word_count_t'(MinWords) && cmd_i.words <= word_count_t'(MaxWords) &&
        !(cmd_i.slot[0] && cmd_i.words > word_count_t'(NarrowWords));
    cmd_fault = (cmd_slots.targets & ~owner_ok) != '0 || !size_ok || source_flags_bad;
    unique case (cmd_i.op)
      MC_MOD_LOAD:     cmd_fault = cmd_fault || (cmd_slots.unloads & (slot_busy | ~owner_ok)) != '0;
      MC_MUL, MC_PAIR: cmd_fault = cmd_fault || (cmd_slots.targets & ~holds_modulus) != '0;
      default:         cmd_fault = cmd_i.owner != OWN_MEXP;
    endcase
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
  assign load_take  = cmd_fire && cmd_i.op == MC_MOD_LOAD && !cmd_fault;
  assign cmd_take   = cmd_fire && !cmd_fault && cmd_i.op != MC_CLEAR;
  assign clear_fire = cmd_fire && !cmd_fault && cmd_i.op == MC_CLEAR;
  assign halt_start = halt_i && !halted_q && (state_q == WS_IDLE || state_q == WS_DRAIN);

  // ===========================================================================
  // Waiting commands
  // ===========================================================================

  command_terms_t [NumMontSlots-1:0] terms_q;

  logic           [NumMontSlots-1:0] wait_bad;
  logic           [NumMontSlots-1:0] ready;
  logic           [NumMontSlots-1:0] launch_one;
  logic           [NumMontSlots-1:0] launch_slots;
  logic           [NumMontSlots-1:0] run_follow;
  logic           [NumMontSlots-1:0] drop_targets;
  logic                              direct;

  always_comb begin
    ready        = '0;
    wait_bad     = '0;
    drop_targets = '0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      source_terms_t                    terms;
      logic                             bad;
      logic                             slots_free;
      logic          [NumMontSlots-1:0] need;
      bad = source_fault(terms_q[k], stored_valid_q, run_valid_q, last_now, wait_valid,
                         malu_chain_i, match_live[k]);
      terms = source_terms(terms_q[k], stored_valid_q, run_valid_q, wait_valid, malu_chain_i,
                           match_live[k]);
      // A context takes its next start once the half has selected the
      // last row of its product and leaves it in the next cycle.
      slots_free = (place_span_q[k] & half_busy_i & ~nprime_done_i) == '0;
      need = terms.need | (place_span_q[k] & run_valid_q);
      if (place_valid_q[k] && place_primary_q[k]) begin
        wait_bad[k] = bad;
        ready[k] = running && reader_free_i && slots_free && terms.ok &&
            (need & ~last_now) == '0 && (terms.forbid & last_now) == '0;
        if (bad) drop_targets = drop_targets | place_span_q[k];
      end
    end

    // oldest first
    launch_one = '0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      launch_one[k] = ready[k] && (ready & older_q[k]) == '0;
    end
  end

  always_comb begin
    launch_slots = '0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      if (launch_one[k]) launch_slots = launch_slots | place_span_q[k];
    end
    run_follow = (launch_slots & place_target_q) | ~(run_valid_q | run_load_q);
  end

  // A command without chained sources that finds nothing to wait for is
  // launched in the cycle it is accepted, as in the earlier design
  assign direct = cmd_valid_i && cmd_ready_o && !cmd_fault && cmd_i.op != MC_CLEAR &&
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
  // the launch decision. The views and the decision are registered apart,
  // and the view is picked behind the registers, so that the decision
  // drives no wide select.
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
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      launch_view_o[k] =
          launch_view(place_cmd_q[k], forward_valid_i, forward_slot, forward_dest_i, run_valid_q);
    end
    launch_view_o[NumMontSlots] =
        launch_view(cmd_i, forward_valid_i, forward_slot, forward_dest_i, run_valid_q);
  end

  // A launch at acceptance finds no place launching
  assign launch_pick_o = {launch_one == '0, launch_one};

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
      zero_q       <= 1'b0;
      wipe_row_q   <= '0;
      wipe_clear_q <= 1'b0;
      halted_q     <= 1'b0;
    end else begin
      state_q   <= state_d;
      state_n_q <= ~state_d;
      zero_q    <= state_d == WS_ZERO;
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

  // The operand-memory requests and the load ports take the drop from a
  // copy of the wipe state of their own, so that a halt reaches those ports
  // without the load of every register that the drop clears.
  assign port_drop_o = zero_q || halt_i;

  // ===========================================================================
  // Candidate compares for the next cycle
  // ===========================================================================

  // A launch only selects between compares made beside it, so that the tag
  // compares stay off the path from the launch decision.
  command_match_t [NumMontSlots-1:0] match_d;

  always_comb begin
    logic zero;
    zero = state_q == WS_ZERO;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      mont_cmd_t next_cmd;
      mont_src_t sources  [3];
      next_cmd   = place_valid_q[k] ? place_cmd_q[k] : cmd_i;
      sources[0] = next_cmd.src_a;
      sources[1] = next_cmd.src_b;
      sources[2] = next_cmd.src_c;
      for (int unsigned i = 0; i < 3; i++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          chain_tag_t       tag;
          logic       [1:0] p;
          logic       [1:0] entry;
          logic             stored_keep;
          logic             stored_last;
          logic             wait_accept;
          logic             wait_keep;
          logic             place_next;
          tag = sources[i].candidate[j];
          p = tag.producer[1:0];
          entry = {tag.owner, tag.seq[0]};
          // Each late choice picks between compares made in parallel
          stored_keep = tag == stored_tag_q[p];
          stored_last = tag == run_tag_q[p];
          wait_accept = tag == result_tag(cmd_i, 32'(p));
          wait_keep = tag == place_tag_q[p];
          // The place's tag in the next cycle, which is also the running
          // tag after a launch
          place_next = place_valid_q[p] ? wait_keep : wait_accept;
          match_d[k][i][j] = '{
              stored: last_now[p] ? stored_last : stored_keep,
              running: stored_last,
              waiting: place_next,
              last: 1'b0
          };
          // The wipe clears the places and the tags together, and the
          // emptied places name slot 0
          if (zero)
            match_d[k][i][j] = '{stored: 1'b1, running: 1'b1, waiting: 1'b1, last: 1'b0};
          if (tag.producer == CP_ALU && !zero) begin
            match_d[k][i][j] = '{
                stored: malu_chain_next_i.stored[entry].tag == tag,
                running: malu_chain_next_i.running.tag == tag,
                waiting: malu_chain_next_i.waiting.tag == tag,
                last: malu_chain_next_i.last_tag == tag
            };
          end
        end
      end
    end
  end

  // Every tag of both sides resets to zero, so every compare starts equal
  // to an array slot's tags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NumMontSlots; k++) begin
        for (int unsigned i = 0; i < 3; i++) begin
          for (int unsigned j = 0; j < 2; j++) begin
            match_q[k][i][j] <= '{stored: 1'b1, running: 1'b1, waiting: 1'b1, last: 1'b0};
          end
        end
      end
      followed_q <= '0;
    end else begin
      match_q    <= match_d;
      followed_q <= run_follow;
    end
  end

  // A slot whose running fields followed its place in the last cycle holds
  // the place's tag, so its running compare is the waiting one. This keeps
  // the launch decision off the compare registers.
  always_comb begin
    match_live = match_q;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      for (int unsigned i = 0; i < 3; i++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          if ((terms_q[k][i][j].slot & followed_q) != '0) begin
            match_live[k][i][j].running = match_q[k][i][j].waiting;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Candidate terms for the next cycle
  // ===========================================================================

  // The terms follow the place's command, the ownership map and the slots'
  // sizes as those registers take them in the next cycle.
  command_terms_t [NumMontSlots-1:0] terms_d;

  always_comb begin
    logic zero;
    zero = state_q == WS_ZERO;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      mont_cmd_t                    next_cmd;
      logic      [NumMontSlots-1:0] kept_differs;
      logic      [NumMontSlots-1:0] last_differs;
      next_cmd = place_valid_q[k] ? place_cmd_q[k] : cmd_i;
      if (zero) next_cmd = '0;
      for (int unsigned s = 0; s < NumMontSlots; s++) begin
        kept_differs[s] = last_now[s] ? words_q[s] != next_cmd.words :
            stored_words_q[s] != next_cmd.words;
        last_differs[s] = words_q[s] != next_cmd.words;
        if (load_take && cmd_slots.targets[s]) last_differs[s] = cmd_i.words != next_cmd.words;
        if (zero) last_differs[s] = 1'b0;
      end
      terms_d[k] = candidate_terms(next_cmd, owner_map_i, kept_differs, last_differs);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < NumMontSlots; k++) begin
        terms_q[k] <= candidate_terms('0, {NumMontSlots{OWN_MEXP}}, '0, '0);
      end
    end else begin
      terms_q <= terms_d;
    end
  end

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

  // The slot state after a launch from a place and after a launch at
  // acceptance is formed apart, and the acceptance decision picks at the end.
  typedef struct packed {
    logic [NumMontSlots-1:0] place_valid;
    logic [NumMontSlots-1:0] run_valid;
    logic [NumMontSlots-1:0] run_load;
    logic [NumMontSlots-1:0] stored_valid;
  } slot_state_t;

  function automatic slot_state_t launch_state(
      slot_state_t state, logic [NumMontSlots-1:0] places, logic [NumMontSlots-1:0] targets,
      logic [NumMontSlots-1:0] unloads, logic [NumMontSlots-1:0] product);
    slot_state_t result;
    result             = state;
    result.place_valid = places & ~targets & ~unloads;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      if (targets[k]) begin
        result.run_valid[k] = product[k];
        result.run_load[k]  = !product[k];
      end
      if (!product[k] && (targets[k] || unloads[k])) result.stored_valid[k] = 1'b0;
    end
    return result;
  endfunction

  slot_state_t slot_kept;
  slot_state_t slot_placed;
  slot_state_t slot_direct;
  slot_state_t slot_d;

  always_comb begin
    logic [NumMontSlots-1:0] product;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      product[k] = place_valid_q[k] ? place_product_q[k] : cmd_i.op != MC_MOD_LOAD;
    end

    // results, and faulted commands leave their places
    slot_kept = '{
        place_valid: place_valid_q & ~drop_targets,
        run_valid: run_valid_q & ~last_now,
        run_load: run_load_q & ~nprime_done_i,
        stored_valid: (stored_valid_q & ~first_now) | last_now
    };

    // A new map or a stop empties everything, and a command accepted in the
    // cycle of a new map is kept
    if (empty_all) begin
      slot_kept.place_valid  = '0;
      slot_kept.run_valid    = '0;
      slot_kept.stored_valid = '0;
      if (!running) slot_kept.run_load = '0;
    end

    slot_placed = launch_state(
      slot_kept,
      place_valid_q & ~drop_targets,
      launch_slots & place_target_q,
      launch_slots & ~place_target_q,
      product
    );
    slot_direct = launch_state(slot_kept, place_valid_q & ~drop_targets, cmd_slots.targets,
                               cmd_slots.unloads, product);

    slot_d = (launch_one != '0) ? slot_placed : slot_kept;
    if (cmd_take) slot_d.place_valid = slot_d.place_valid | cmd_places;
    if (direct) slot_d = slot_direct;
    if (state_q == WS_ZERO) slot_d.run_load = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q         <= '0;
      wide_q           <= '0;
      mod_id_q         <= '{default: '0};
      words_q          <= '{default: '0};
      owner_seen_q     <= '{default: OWN_MEXP};
      place_valid_q    <= '0;
      place_primary_q  <= '0;
      place_link_q     <= '{default: '0};
      place_span_q     <= '{default: '0};
      place_cmd_q      <= '{default: mont_cmd_t'('0)};
      older_q          <= '{default: '0};
      place_target_q   <= '0;
      place_product_q  <= '0;
      place_tag_q      <= '{default: chain_tag_t'('0)};
      place_last_row_q <= '{default: '0};
      place_dest_q     <= '{default: '0};
      run_valid_q      <= '0;
      run_load_q       <= '0;
      run_tag_q        <= '{default: chain_tag_t'('0)};
      run_last_row_q   <= '{default: '0};
      run_dest_q       <= '{default: '0};
      stored_valid_q   <= '0;
      stored_tag_q     <= '{default: chain_tag_t'('0)};
      stored_words_q   <= '{default: '0};
      done_q           <= '0;
      fault_q          <= '0;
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

      place_valid_q  <= slot_d.place_valid;
      run_valid_q    <= slot_d.run_valid;
      run_load_q     <= slot_d.run_load;
      stored_valid_q <= slot_d.stored_valid;

      // results
      for (int unsigned k = 0; k < NumMontSlots; k++) begin
        if (last_now[k]) begin
          stored_tag_q[k]   <= run_tag_q[k];
          stored_words_q[k] <= words_q[k];
        end
      end

      // A slot's running fields follow its place, or the port while the
      // place is empty, in every cycle in which the slot runs nothing, and
      // take the place's fields when the place launches onto a running
      // slot. A launch at acceptance only meets idle slots, so the
      // acceptance decision enables none of these registers.
      for (int unsigned k = 0; k < NumMontSlots; k++) begin
        if (run_follow[k]) begin
          if (place_valid_q[k]) begin
            run_tag_q[k]      <= place_tag_q[k];
            run_last_row_q[k] <= place_last_row_q[k];
            run_dest_q[k]     <= place_dest_q[k];
          end else begin
            run_tag_q[k]      <= result_tag(cmd_i, k);
            run_last_row_q[k] <= last_row(cmd_i.words);
            run_dest_q[k]     <= slot_dest(cmd_i, k);
          end
        end
      end

      // acceptance
      // An empty place follows the command port in every cycle, and only a
      // command that is taken and not launched at once makes it valid. The
      // acceptance decision then enables only the valid bits, and the place
      // registers load behind one multiplexer from the port. Fields of an
      // empty place are never read.
      for (int unsigned k = 0; k < NumMontSlots; k++) begin
        if (!place_valid_q[k]) begin
          place_cmd_q[k]      <= cmd_i;
          place_primary_q[k]  <= k == 32'(cmd_primary);
          place_link_q[k]     <= cmd_primary;
          place_target_q[k]   <= cmd_slots.targets[k];
          place_product_q[k]  <= cmd_i.op != MC_MOD_LOAD;
          place_tag_q[k]      <= result_tag(cmd_i, k);
          place_last_row_q[k] <= last_row(cmd_i.words);
          place_dest_q[k]     <= slot_dest(cmd_i, k);
          place_span_q[k]     <= cmd_places;
          for (int unsigned j = 0; j < NumMontSlots; j++) begin
            older_q[j][k] <= 1'b0;
            older_q[k][j] <= place_valid_q[j] && place_primary_q[j] && !launch_one[j];
          end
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
        run_tag_q    <= '{default: chain_tag_t'('0)};
        stored_tag_q <= '{default: chain_tag_t'('0)};
        place_cmd_q  <= '{default: mont_cmd_t'('0)};
        place_tag_q  <= '{default: chain_tag_t'('0)};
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
  `PRI_ASSERT(MontPortDrop, port_drop_o == drop_o)
  // The registered compares equal the compares of the current tags
`ifndef PRI_NO_ASSERT
  command_match_t [NumMontSlots-1:0] match_now;

  always_comb begin
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      mont_src_t sources[3];
      sources[0] = place_cmd_q[k].src_a;
      sources[1] = place_cmd_q[k].src_b;
      sources[2] = place_cmd_q[k].src_c;
      for (int unsigned i = 0; i < 3; i++) begin
        for (int unsigned j = 0; j < 2; j++) begin
          match_now[k][i][j] = match_tags(sources[i].candidate[j], stored_tag_q, run_tag_q,
                                          place_tag_q, malu_chain_i);
        end
      end
    end
  end
`endif

  `PRI_ASSERT(MontTagMatch, match_live == match_now)

  // The registered terms equal those of the current command and sizes, and
  // the checks made from them agree with the check of the whole command
`ifndef PRI_NO_ASSERT
  command_terms_t [NumMontSlots-1:0] terms_now;
  logic           [NumMontSlots-1:0] ready_whole;
  logic           [NumMontSlots-1:0] bad_whole;

  always_comb begin
    ready_whole = '0;
    bad_whole   = '0;
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      logic          [NumMontSlots-1:0] kept_differs;
      logic          [NumMontSlots-1:0] last_differs;
      source_check_t                    sources;
      for (int unsigned s = 0; s < NumMontSlots; s++) begin
        kept_differs[s] = stored_words_q[s] != place_cmd_q[k].words;
        last_differs[s] = words_q[s] != place_cmd_q[k].words;
      end
      terms_now[k] = candidate_terms(place_cmd_q[k], owner_seen_q, kept_differs, last_differs);
      sources = check_sources(
        place_cmd_q[k],
        owner_seen_q,
        stored_valid_q,
        stored_words_q,
        words_q,
        run_valid_q,
        last_now,
        wait_valid,
        malu_chain_i,
        match_live[k]
      );
      if (place_valid_q[k] && place_primary_q[k]) begin
        bad_whole[k] = sources.bad;
        ready_whole[k] = running && reader_free_i && sources.held && !sources.bad &&
            (place_span_q[k] & half_busy_i & ~nprime_done_i) == '0 &&
            (place_span_q[k] & run_valid_q & ~last_now) == '0;
      end
    end
  end
`endif

  `PRI_ASSERT(MontTermsNow, terms_q == terms_now)
  `PRI_ASSERT(MontReadySplit, ready == ready_whole)
  `PRI_ASSERT(MontFaultSplit, wait_bad == bad_whole)

  // The half flags the last row from its own count, which must match the
  // size of the running command
  for (genvar k = 0; k < NumMontSlots; k++) begin : g_last_check
    `PRI_ASSERT(MontLastRow, !row_now[k] || last_now[k] == (result_row_i[k/2] == run_last_row_q[k]))
    `PRI_ASSERT(MontLastSlot,
                slot_last_i[k] ==
                (result_last_i[k/2] && result_valid_i[k/2] && result_context_i[k/2] == 1'(k % 2)))
  end
  for (genvar k = 0; k < NumMontSlots; k++) begin : g_place_check
    `PRI_ASSERT(
        MontPlaceLink,
        place_valid_q[k] |-> (place_valid_q[place_link_q[k]] && place_primary_q[place_link_q[k]]))
  end



endmodule
