// =============================================================================
// pri_mont_front_cmd.sv : array command check, slot table and wipe
// =============================================================================

`include "pri_assert.svh"

module pri_mont_front_cmd
  import pri_pkg::*;
#(
    localparam int unsigned NumMontSlots = 4,
    localparam int unsigned RowW         = $clog2(MaxWords / NumBanks)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           cmd_valid_i,
    output logic                           cmd_ready_o,
    // Sources are the reader's
    /* verilator lint_off UNUSEDSIGNAL */
    input  mont_cmd_t                      cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  owner_e      [NumMontSlots-1:0] owner_map_i,
    input  logic                           halt_i,
    output logic        [NumMontSlots-1:0] slot_busy_o,
    output logic        [NumMontSlots-1:0] done_o,
    output fault_t                         fault_o,
    // reader
    input  logic                           reader_idle_i,
    output logic                           launch_o,
    // completions
    input  logic        [NumMontSlots-1:0] product_done_i,
    input  logic        [NumMontSlots-1:0] nprime_done_i,
    input  logic        [             1:0] half_idle_i,
    // slot table for the write-back
    output opmem_addr_t                    dest_o        [NumMontSlots],
    output word_count_t                    words_o       [NumMontSlots],
    // wipe
    output logic                           wipe_o,
    output logic                           half_wipe_o,
    output logic        [        RowW-1:0] wipe_row_o,
    output logic                           active_o,
    output logic        [             1:0] state_o,
    output logic        [             1:0] state_n_o
);

  localparam int unsigned CtxWordsMax = 16;
  localparam int unsigned WipeRows = MaxWords / NumBanks;

  typedef enum logic [1:0] {
    WS_IDLE = 2'd0,
    WS_ZERO = 2'd1,
    WS_WAIT = 2'd2
  } wipe_state_e;

  // ===========================================================================
  // Registers
  // ===========================================================================

  wipe_state_e                    state_q;
  (* keep *)logic        [             1:0] state_n_q;
  logic        [        RowW-1:0] wipe_row_q;
  logic                           wipe_clear_q;
  logic                           halted_q;

  logic        [NumMontSlots-1:0] busy_q;
  logic        [NumMontSlots-1:0] loaded_q;
  logic        [NumMontSlots-1:0] wide_q;
  logic        [NumMontSlots-1:0] loading_q;
  logic        [             1:0] mod_id_q     [NumMontSlots];
  word_count_t                    words_q      [NumMontSlots];
  opmem_addr_t                    dest_q       [NumMontSlots];
  logic        [NumMontSlots-1:0] done_q;
  fault_t                         fault_q;
  owner_e      [NumMontSlots-1:0] owner_seen_q;

  // ===========================================================================
  // Contexts that outlive the ownership map
  // ===========================================================================

  // A new map unloads every context. A modulus left by the previous job
  // belongs to its owner, and a wide one would otherwise make the new owner's
  // first MOD_LOAD of the other context a fault.
  logic                           map_changed;
  logic        [NumMontSlots-1:0] loaded_live;
  logic        [NumMontSlots-1:0] wide_live;

  assign map_changed = owner_map_i != owner_seen_q;
  assign loaded_live = map_changed ? '0 : loaded_q;
  assign wide_live   = map_changed ? '0 : wide_q;

  // ===========================================================================
  // Slots a command names
  // ===========================================================================

  logic [             1:0] cmd_halves;
  logic                    cmd_context;
  logic                    cmd_wide;
  logic [NumMontSlots-1:0] cmd_targets;
  logic [NumMontSlots-1:0] cmd_unloads;

  assign cmd_context = cmd_i.slot[0];
  assign cmd_wide    = cmd_i.words > word_count_t'(CtxWordsMax);

  always_comb begin
    cmd_halves = cmd_i.slot[1] ? 2'b10 : 2'b01;
    if ((cmd_i.op == MC_MOD_LOAD && cmd_i.both_halves) || cmd_i.op == MC_PAIR) begin
      cmd_halves = 2'b11;
    end

    cmd_targets = '0;
    cmd_unloads = '0;
    for (int unsigned h = 0; h < 2; h++) begin
      if (cmd_halves[h] && cmd_i.op != MC_CLEAR) begin
        cmd_targets[2*h+cmd_context] = 1'b1;
      end
      if (cmd_halves[h] && cmd_i.op == MC_MOD_LOAD) begin
        cmd_unloads[2*h+1] = !cmd_context && cmd_wide;
        cmd_unloads[2*h]   = cmd_context && wide_live[2*h];
      end
    end
  end

  // ===========================================================================
  // Fault check
  // ===========================================================================

  logic [NumMontSlots-1:0] owner_ok;
  logic [NumMontSlots-1:0] holds_modulus;
  logic                    size_ok;
  logic                    cmd_fault;

  always_comb begin
    for (int unsigned k = 0; k < NumMontSlots; k++) begin
      owner_ok[k] = owner_map_i[k] == cmd_i.owner;
      holds_modulus[k] = loaded_live[k] && mod_id_q[k] == cmd_i.mod_id && words_q[k] == cmd_i.words;
    end
    size_ok = cmd_i.words >= word_count_t'(MinWords) && cmd_i.words <= word_count_t'(MaxWords) &&
        !(cmd_context && cmd_wide);
    cmd_fault = (cmd_targets & ~owner_ok) != '0 || !size_ok;
    unique case (cmd_i.op)
      MC_MOD_LOAD:     cmd_fault = cmd_fault || (cmd_unloads & (busy_q | ~owner_ok)) != '0;
      MC_MUL, MC_PAIR: cmd_fault = cmd_fault || (cmd_targets & ~holds_modulus) != '0;
      default:         cmd_fault = cmd_i.owner != OWN_MEXP;
    endcase
  end

  // ===========================================================================
  // Acceptance
  // ===========================================================================

  logic cmd_fire;
  logic cmd_take;
  logic clear_fire;
  logic halt_start;

  always_comb begin
    cmd_ready_o = !halt_i && state_q == WS_IDLE;
    if (cmd_i.op != MC_CLEAR) begin
      cmd_ready_o = cmd_ready_o && reader_idle_i && (cmd_targets & busy_q) == '0;
    end
  end

  assign cmd_fire   = cmd_valid_i && cmd_ready_o;
  assign cmd_take   = cmd_fire && !cmd_fault && cmd_i.op != MC_CLEAR;
  assign clear_fire = cmd_fire && !cmd_fault && cmd_i.op == MC_CLEAR;
  assign halt_start = halt_i && !halted_q && state_q == WS_IDLE;
  assign launch_o   = cmd_take;

  // ===========================================================================
  // Wipe sequence
  // ===========================================================================

  wipe_state_e state_d;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      WS_IDLE: begin
        if (clear_fire || halt_start) state_d = WS_ZERO;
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
  assign wipe_row_o  = wipe_row_q;

  // ===========================================================================
  // Slot table
  // ===========================================================================

  logic [NumMontSlots-1:0] done_d;

  always_comb begin
    done_d = busy_q & ((loading_q & nprime_done_i) | (~loading_q & product_done_i));
    if (state_q != WS_IDLE || halt_i) begin
      done_d = '0;
    end
    if (state_q == WS_WAIT && state_d == WS_IDLE && wipe_clear_q && !halt_i) begin
      done_d = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= '0;
      loaded_q     <= '0;
      wide_q       <= '0;
      loading_q    <= '0;
      mod_id_q     <= '{default: '0};
      words_q      <= '{default: '0};
      dest_q       <= '{default: '0};
      done_q       <= '0;
      fault_q      <= '0;
      owner_seen_q <= '{default: OWN_MEXP};
    end else begin
      done_q       <= done_d;
      fault_q      <= '0;
      busy_q       <= busy_q & ~done_q;
      owner_seen_q <= owner_map_i;
      loaded_q     <= loaded_live;
      wide_q       <= wide_live;

      if (cmd_fire && cmd_fault) begin
        fault_q.valid  <= 1'b1;
        fault_q.status <= ST_SLOT_OWNER;
      end

      if (cmd_take) begin
        busy_q <= (busy_q & ~done_q) | cmd_targets;
        for (int unsigned k = 0; k < NumMontSlots; k++) begin
          if (cmd_targets[k]) begin
            loading_q[k] <= cmd_i.op == MC_MOD_LOAD;
            dest_q[k]    <= (k >= 2 && cmd_i.op == MC_PAIR) ? cmd_i.dest_b : cmd_i.dest_a;
          end
          if (cmd_i.op == MC_MOD_LOAD && cmd_targets[k]) begin
            loaded_q[k] <= 1'b1;
            wide_q[k]   <= cmd_wide;
            mod_id_q[k] <= cmd_i.mod_id;
            words_q[k]  <= cmd_i.words;
          end
          if (cmd_unloads[k]) begin
            loaded_q[k] <= 1'b0;
            wide_q[k]   <= 1'b0;
          end
        end
      end

      if (state_q == WS_ZERO) begin
        busy_q    <= '0;
        loaded_q  <= '0;
        wide_q    <= '0;
        loading_q <= '0;
        mod_id_q  <= '{default: '0};
        words_q   <= '{default: '0};
        dest_q    <= '{default: '0};
      end
    end
  end

  assign slot_busy_o = busy_q;
  assign done_o      = halt_i ? '0 : done_q;
  assign fault_o     = fault_q;
  assign dest_o      = dest_q;
  assign words_o     = words_q;
  assign active_o    = state_q != WS_IDLE || busy_q != '0 || (halt_i && !halted_q);
  assign state_o     = state_q;
  assign state_n_o   = state_n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(MontAcceptNoWipe, cmd_fire |-> state_q == WS_IDLE && !halt_i)
  `PRI_ASSERT(MontAcceptFree, (cmd_fire && cmd_i.op != MC_CLEAR) |-> (cmd_targets & busy_q) == '0)
  `PRI_ASSERT(MontAcceptReader, (cmd_fire && cmd_i.op != MC_CLEAR) |-> reader_idle_i)
  `PRI_ASSERT(MontDoneBusy, (done_q != '1) |-> (done_q & ~busy_q) == '0)
  `PRI_ASSERT(MontMapChangeIdle, map_changed |-> busy_q == '0)
  `PRI_ASSERT(MontContextSize, !(loaded_q[1] && wide_q[0]) && !(loaded_q[3] && wide_q[2]))

endmodule
