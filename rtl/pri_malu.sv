// =============================================================================
// pri_malu.sv : group-serial modular ALU
// =============================================================================

module pri_malu
  import pri_pkg::*;
  import pri_malu_pkg::*;
(
    input  logic            clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic            cmd_valid_i,
    output logic            cmd_ready_o,
    input  malu_cmd_t       cmd_i,
    output malu_done_t      done_o,
    input  logic            halt_i,
    output logic            idle_o,
    output opmem_port_req_t opmem_req_o,
    input  opmem_port_gnt_t opmem_gnt_i,
    input  opmem_port_rsp_t opmem_rsp_i,
    output state_chk_t      state_chk_o
);

  `include "pri_assert.svh"

  localparam int unsigned StateW = 25;

  // ===========================================================================
  // Command entries
  // ===========================================================================

  logic      [NumEntries-1:0] entry_valid_q;
  logic      [NumEntries-1:0] entry_valid_d;
  malu_cmd_t                  entry_cmd_q   [NumEntries];
  decode_t                    entry_decode_q[NumEntries];
  logic                       alloc_q;
  logic                       alloc_d;
  logic                       accept;
  logic                       r_valid_q;
  logic                       sweep_q;

  assign cmd_ready_o = !r_valid_q && !entry_valid_q[alloc_q] && !halt_i && !sweep_q;
  assign accept      = cmd_valid_i && cmd_ready_o;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      entry_cmd_q[alloc_q]    <= cmd_i;
      entry_decode_q[alloc_q] <= decode(cmd_i.op);
    end
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================

  // A modular command of more than one group runs a second pass over every
  // group below the last once the signs are known, and writes the last
  // group from the first pass. A halving writes each group one group late
  // and ends with a flush group that reads nothing.
  logic              r_valid_d;
  logic              r_entry_q;
  logic              r_entry_d;
  read_phase_e       r_phase_q;
  read_phase_e       r_phase_d;
  group_t            r_group_q;
  group_t            r_group_d;
  operand_t          r_operand_q;
  operand_t          r_operand_d;
  lanes_t            r_lanes_q;
  lanes_t            r_lanes_d;
  row_t              r_rows_q       [ NumOperands];
  row_t              r_rows_d       [ NumOperands];
  credit_t           claimed_q;
  credit_t           claimed_d;

  logic              r_active;
  logic              r_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // Each stage uses only some fields of the command and its decode
  malu_cmd_t         r_cmd;
  decode_t           r_decode;
  /* verilator lint_on UNUSEDSIGNAL */
  read_phase_e       r_phase;
  group_t            r_group;
  operand_t          r_operand;
  lanes_t            r_lanes;
  word_count_t       r_top_word;
  group_t            r_last_index;
  lanes_t            r_last_lanes;
  logic        [1:0] r_operands;
  lanes_t            r_needed;
  lanes_t            r_request;
  lanes_t            r_granted;
  lanes_t            r_lanes_now;
  logic              r_main;
  logic              r_main_last;
  logic              r_two_pass;
  logic              r_group_last;
  logic              r_last_operand;
  logic              r_operand_done;
  logic              r_push;
  logic              r_done;
  logic              r_mod_read;
  logic              r_load_ahead;
  logic              r_gate;
  group_t            r_write_group;
  opmem_addr_t       r_source       [ NumOperands];
  row_t              r_rows         [ NumOperands];
  lane_t             r_base;
  row_t              r_row;
  row_t              r_row_up;
  tag_t              r_tag;
  tag_t              tag_q          [OpmemReadLat];
  lanes_t            w_request;
  logic              w_pop;

  assign r_active     = r_valid_q || accept;
  assign r_entry      = r_valid_q ? r_entry_q : alloc_q;
  assign r_cmd        = r_valid_q ? entry_cmd_q[r_entry_q] : cmd_i;
  assign r_decode     = r_valid_q ? entry_decode_q[r_entry_q] : decode(cmd_i.op);
  assign r_phase      = r_valid_q ? r_phase_q : RP_MAIN;
  assign r_group      = r_valid_q ? r_group_q : '0;
  assign r_operand    = r_valid_q ? r_operand_q : '0;
  assign r_lanes      = r_valid_q ? r_lanes_q : '0;

  assign r_row_up     = r_row + row_t'(1);

  assign r_top_word   = r_cmd.words - word_count_t'(1);
  assign r_last_index = group_t'(r_top_word >> LaneW);
  assign r_operands   = (r_phase == RP_FLUSH) ? 2'd0 : r_decode.operands;

  // Words of the last group, by position
  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      r_last_lanes[lane] = (lane_t'(lane) <= r_top_word[LaneW-1:0]);
    end
  end

  assign r_source[0] = r_cmd.src_a.addr;
  assign r_source[1] = r_cmd.src_b.addr;
  assign r_source[2] = r_cmd.src_c.addr;

  always_comb begin
    for (int unsigned slot = 0; slot < NumOperands; slot++) begin
      r_rows[slot] = r_valid_q ? r_rows_q[slot] : row_t'(r_source[slot] >> LaneW);
    end
    case (r_operand)
      2'd1: begin
        r_base = r_cmd.src_b.addr[LaneW-1:0];
        r_row  = r_rows[1];
      end
      2'd2: begin
        r_base = r_cmd.src_c.addr[LaneW-1:0];
        r_row  = r_rows[2];
      end
      default: begin
        r_base = r_cmd.src_a.addr[LaneW-1:0];
        r_row  = r_rows[0];
      end
    endcase
  end

  // Operands may start on any word, so lane j holds word (j - base) mod 4 of
  // the group and lanes below the base offset read the next row
  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      r_needed[lane] = word_count_t'({r_group, lane_t'(lane) - r_base}) < r_cmd.words;
    end
  end

  // Group roles
  assign r_main = (r_phase == RP_MAIN);
  assign r_main_last = r_main && (r_group == r_last_index);
  assign r_two_pass = r_decode.modular && (r_last_index != '0);
  assign r_group_last   = (r_phase == RP_FLUSH) ||
      (r_group == ((r_phase == RP_REDO) ? (r_last_index - group_t'(1)) : r_last_index));
  assign r_last_operand = (r_operands == 2'd0) || (r_operand == r_operands - 2'd1);
  assign r_mod_read = r_decode.modulus && (r_phase != RP_FLUSH);
  assign r_write_group  = (r_phase == RP_FLUSH) ? r_last_index :
      (r_main && r_decode.halve) ? (r_group - group_t'(1)) : r_group;

  always_comb begin
    r_push = 1'b1;
    r_done = 1'b1;
    if (r_main) begin
      r_push = r_decode.halve ? (r_group != '0) : (r_decode.stream || r_main_last);
      r_done = r_main_last && !r_two_pass && !r_decode.halve;
    end else if (r_phase == RP_REDO) begin
      r_done = r_group_last;
    end
  end

  // The last read of a group waits for room in the write queue, and for the
  // modulus copy when the group ahead of it writes that copy, because the
  // copy has one port.
  assign r_load_ahead = tag_q[0].valid && tag_q[0].complete && tag_q[0].load;
  assign r_gate = !r_last_operand ||
      ((!r_push || (claimed_q != credit_t'(QueueDepth))) && (!r_mod_read || !r_load_ahead));

  // Writes own their lanes first
  assign r_request = (r_active && !halt_i && (r_operands != 2'd0) && r_gate) ?
      (r_needed & ~r_lanes & ~w_request) : '0;
  assign r_granted = r_request & opmem_gnt_i;
  assign r_lanes_now = r_lanes | r_granted | ~r_needed;
  assign r_operand_done = r_gate && ((r_operands == 2'd0) || (&r_lanes_now));

  always_comb begin
    r_tag             = '0;
    r_tag.valid       = r_active && !halt_i && ((|r_granted) || ((r_operands == 2'd0) && r_gate));
    r_tag.entry       = r_entry;
    r_tag.operand     = r_operand;
    r_tag.rotate      = r_base;
    r_tag.lanes       = r_granted;
    r_tag.complete    = r_operand_done && r_last_operand;
    r_tag.modulus     = r_mod_read;
    r_tag.load        = r_decode.load_mod;
    r_tag.flush       = (r_phase == RP_FLUSH);
    r_tag.redo        = (r_phase == RP_REDO);
    r_tag.group       = r_group;
    r_tag.last        = r_main_last;
    r_tag.needed      = (r_group == r_last_index) ? r_last_lanes : '1;
    r_tag.push        = r_push;
    r_tag.done        = r_done;
    r_tag.write_group = r_write_group;
    if (r_decode.writes) begin
      r_tag.write_lanes = (r_write_group == r_last_index) ? r_last_lanes : '1;
    end
  end

  always_comb begin
    r_valid_d   = r_valid_q;
    r_entry_d   = r_entry_q;
    r_phase_d   = r_phase_q;
    r_group_d   = r_group_q;
    r_operand_d = r_operand_q;
    r_lanes_d   = r_lanes_q;
    if (halt_i) begin
      r_valid_d   = 1'b0;
      r_phase_d   = RP_MAIN;
      r_group_d   = '0;
      r_operand_d = '0;
      r_lanes_d   = '0;
    end else if (r_active) begin
      r_valid_d   = 1'b1;
      r_entry_d   = r_entry;
      r_phase_d   = r_phase;
      r_group_d   = r_group;
      r_operand_d = r_operand;
      r_lanes_d   = r_lanes_now;
      if (r_operand_done) begin
        r_lanes_d = '0;
        if (!r_last_operand) begin
          r_operand_d = r_operand + operand_t'(1);
        end else begin
          r_operand_d = '0;
          r_group_d   = r_group + group_t'(1);
          if (r_group_last) begin
            r_group_d = '0;
            if (r_main && r_two_pass) begin
              r_phase_d = RP_REDO;
            end else if (r_main && r_decode.halve) begin
              r_phase_d = RP_FLUSH;
            end else begin
              r_valid_d = 1'b0;
              r_phase_d = RP_MAIN;
            end
          end
        end
      end
    end
  end

  // Rows of the current group in each operand. They step together when a
  // group ends and restart from the sources for the second pass, so the
  // grants only pick among values formed ahead of them.
  always_comb begin
    for (int unsigned slot = 0; slot < NumOperands; slot++) begin
      row_t first_row;
      first_row      = row_t'(r_source[slot] >> LaneW);
      r_rows_d[slot] = r_rows[slot];
      if (r_active && r_operand_done && r_last_operand) begin
        r_rows_d[slot] = r_group_last ? first_row : (r_rows[slot] + row_t'(1));
      end
    end
  end

  // Queue entries held or claimed by groups in flight
  always_comb begin
    claimed_d = claimed_q;
    if (halt_i) begin
      claimed_d = '0;
    end else begin
      if (r_tag.valid && r_tag.complete && r_tag.push) begin
        claimed_d = claimed_d + credit_t'(1);
      end
      if (w_pop) begin
        claimed_d = claimed_d - credit_t'(1);
      end
    end
  end

  // ===========================================================================
  // Read data return
  // ===========================================================================

  tag_t                          arrival;
  logic                          arrived [   NumBanks];
  word_t                         rotated [   NumBanks];
  word_t                         stage_q [NumOperands] [NumBanks];
  group_data_t [NumOperands-1:0] operand;

  assign arrival = tag_q[OpmemReadLat-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < OpmemReadLat; index++) begin
        tag_q[index] <= '0;
      end
    end else if (halt_i) begin
      for (int unsigned index = 0; index < OpmemReadLat; index++) begin
        tag_q[index] <= '0;
      end
    end else begin
      tag_q[0] <= r_tag;
      for (int unsigned index = 1; index < OpmemReadLat; index++) begin
        tag_q[index] <= tag_q[index-1];
      end
    end
  end

  // Word p of the group comes from lane (p + base) mod 4
  always_comb begin
    for (int unsigned position = 0; position < NumBanks; position++) begin
      lane_t lane;
      lane              = lane_t'(position) + arrival.rotate;
      arrived[position] = arrival.valid && arrival.lanes[lane];
      rotated[position] = opmem_rsp_i[lane].rdata;
    end
  end

  // Words arriving now bypass the staging registers
  always_comb begin
    for (int unsigned slot = 0; slot < NumOperands; slot++) begin
      for (int unsigned position = 0; position < NumBanks; position++) begin
        operand[slot][position] = stage_q[slot][position];
        if (arrived[position] && (arrival.operand == operand_t'(slot))) begin
          operand[slot][position] = rotated[position];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NumOperands; slot++) begin
      for (int unsigned position = 0; position < NumBanks; position++) begin
        if (halt_i) begin
          stage_q[slot][position] <= '0;
        end else if (arrived[position] && (arrival.operand == operand_t'(slot))) begin
          stage_q[slot][position] <= rotated[position];
        end
      end
    end
  end

  // ===========================================================================
  // Modulus copies
  // ===========================================================================

  // One RAM row per context and group. A group reads its row one cycle
  // before its data arrives. A halt zeroizes both copies, one row a cycle.
  // The port ignores halt itself, which would otherwise reach the macro
  // address pins too late, and the sweep that follows overwrites any row
  // written in the halt cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the fields that address the copy
  tag_t        mod_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        mod_read;
  logic        mod_write;
  logic        mod_req;
  mod_addr_t   mod_addr;
  group_data_t mod_wdata;
  group_data_t mod_rdata;
  logic        halt_q;
  logic        sweep_d;
  mod_addr_t   sweep_row_q;
  mod_addr_t   sweep_row_d;
  logic        g1_fire;

  assign mod_tag   = tag_q[OpmemReadLat-2];
  assign g1_fire   = arrival.valid && arrival.complete;
  assign mod_read  = mod_tag.valid && mod_tag.complete && mod_tag.modulus;
  assign mod_write = g1_fire && arrival.load;
  assign mod_req   = mod_read || mod_write || sweep_q;

  always_comb begin
    if (sweep_q) begin
      mod_addr  = sweep_row_q;
      mod_wdata = '0;
    end else if (mod_write) begin
      mod_addr  = {entry_cmd_q[arrival.entry].mod_context, arrival.group};
      mod_wdata = operand[0];
    end else begin
      mod_addr  = {entry_cmd_q[mod_tag.entry].mod_context, mod_tag.group};
      mod_wdata = operand[0];
    end
  end

  pri_ram_1p #(
      .Depth(ModDepth),
      .Width(NumBanks * WordW)
  ) u_modulus (
      .clk_i  (clk_i),
      .req_i  (mod_req),
      .write_i(mod_write || sweep_q),
      .addr_i (mod_addr),
      .wdata_i(mod_wdata),
      .rdata_o(mod_rdata)
  );

  // Zeroize sweep
  always_comb begin
    sweep_d     = sweep_q;
    sweep_row_d = sweep_row_q;
    if (halt_i && !halt_q) begin
      sweep_d     = 1'b1;
      sweep_row_d = '0;
    end else if (sweep_q) begin
      sweep_row_d = sweep_row_q + mod_addr_t'(1);
      if (sweep_row_q == mod_addr_t'(ModDepth - 1)) begin
        sweep_d = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Sum and carry stages
  // ===========================================================================

  logic   carry_entry;
  logic   w_push;
  write_t carry_write;

  pri_malu_arith u_arith (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .halt_i        (halt_i),
      .fire_i        (g1_fire),
      .tag_i         (arrival),
      .sum_cmd_i     (entry_cmd_q[arrival.entry]),
      .sum_decode_i  (entry_decode_q[arrival.entry]),
      .carry_cmd_i   (entry_cmd_q[carry_entry]),
      .carry_decode_i(entry_decode_q[carry_entry]),
      .operand_i     (operand),
      .modulus_i     (mod_rdata),
      .entry_o       (carry_entry),
      .push_o        (w_push),
      .write_o       (carry_write)
  );

  // ===========================================================================
  // Write stage
  // ===========================================================================

  write_t     w_head;
  logic       w_empty;
  logic       w_full;
  lanes_t     w_lanes_q;
  lanes_t     w_lanes_d;
  lanes_t     w_granted;
  lanes_t     w_lanes_now;
  malu_done_t done_q;
  malu_done_t done_d;
  credit_t    w_count;

  pri_fifo #(
      .Width($bits(write_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(halt_i),
      .push_i (w_push),
      .data_i (carry_write),
      .pop_i  (w_pop),
      .data_o (w_head),
      .empty_o(w_empty),
      .full_o (w_full),
      .count_o(w_count)
  );

  assign w_request   = (!w_empty && !halt_i) ? (w_head.lanes & ~w_lanes_q) : '0;
  assign w_granted   = w_request & opmem_gnt_i;
  assign w_lanes_now = w_lanes_q | w_granted | ~w_head.lanes;
  assign w_pop       = !w_empty && !halt_i && (&w_lanes_now);

  always_comb begin
    w_lanes_d = w_lanes_q;
    done_d    = '0;
    if (halt_i) begin
      w_lanes_d = '0;
    end else if (!w_empty) begin
      w_lanes_d = w_pop ? '0 : w_lanes_now;
      if (w_pop && w_head.done) begin
        done_d.valid = 1'b1;
        done_d.zero  = w_head.flags.zero;
        done_d.odd   = w_head.flags.odd;
        done_d.less  = w_head.flags.less;
        done_d.equal = w_head.flags.equal;
      end
    end
  end

  // ===========================================================================
  // Operand-memory port
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      opmem_req_o[lane] = '0;
      if (w_request[lane]) begin
        opmem_req_o[lane].valid = 1'b1;
        opmem_req_o[lane].write = 1'b1;
        opmem_req_o[lane].addr  = {w_head.row, lane_t'(lane)};
        opmem_req_o[lane].wdata = w_head.data[lane];
      end else if (r_request[lane]) begin
        opmem_req_o[lane].valid = 1'b1;
        opmem_req_o[lane].addr  = {(lane_t'(lane) < r_base) ? r_row_up : r_row, lane_t'(lane)};
      end
    end
  end

  // ===========================================================================
  // Control registers
  // ===========================================================================

  always_comb begin
    entry_valid_d = entry_valid_q;
    alloc_d       = alloc_q;
    if (halt_i) begin
      entry_valid_d = '0;
      alloc_d       = 1'b0;
    end else begin
      if (accept) begin
        entry_valid_d[alloc_q] = 1'b1;
        alloc_d                = !alloc_q;
      end
      if (w_pop && w_head.done) begin
        entry_valid_d[w_head.entry] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      alloc_q       <= 1'b0;
      r_valid_q     <= 1'b0;
      r_entry_q     <= 1'b0;
      r_phase_q     <= RP_MAIN;
      r_group_q     <= '0;
      r_operand_q   <= '0;
      r_lanes_q     <= '0;
      for (int unsigned slot = 0; slot < NumOperands; slot++) begin
        r_rows_q[slot] <= '0;
      end
      claimed_q   <= '0;
      w_lanes_q   <= '0;
      done_q      <= '0;
      halt_q      <= 1'b0;
      sweep_q     <= 1'b0;
      sweep_row_q <= '0;
    end else begin
      entry_valid_q <= entry_valid_d;
      alloc_q       <= alloc_d;
      r_valid_q     <= r_valid_d;
      r_entry_q     <= r_entry_d;
      r_phase_q     <= r_phase_d;
      r_group_q     <= r_group_d;
      r_operand_q   <= r_operand_d;
      r_lanes_q     <= r_lanes_d;
      for (int unsigned slot = 0; slot < NumOperands; slot++) begin
        r_rows_q[slot] <= r_rows_d[slot];
      end
      claimed_q   <= claimed_d;
      w_lanes_q   <= w_lanes_d;
      done_q      <= done_d;
      halt_q      <= halt_i;
      sweep_q     <= sweep_d;
      sweep_row_q <= sweep_row_d;
    end
  end

  assign done_o = done_q;
  assign idle_o = !(|entry_valid_q) && !sweep_q;

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  logic [StateW-1:0] state_q;
  logic [StateW-1:0] state_d;
  (* keep *)logic [StateW-1:0] state_copy_n_q;

  assign state_q = {
    entry_valid_q,
    alloc_q,
    r_valid_q,
    r_entry_q,
    r_phase_q,
    r_group_q,
    r_operand_q,
    r_lanes_q,
    claimed_q,
    w_lanes_q,
    done_q.valid,
    sweep_q
  };
  assign state_d = {
    entry_valid_d,
    alloc_d,
    r_valid_d,
    r_entry_d,
    r_phase_d,
    r_group_d,
    r_operand_d,
    r_lanes_d,
    claimed_d,
    w_lanes_d,
    done_d.valid,
    sweep_d
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_copy_n_q <= '1;
    end else begin
      state_copy_n_q <= ~state_d;
    end
  end

  assign state_chk_o.value   = {(StateChkW - StateW)'(0), state_q};
  assign state_chk_o.value_n = {{(StateChkW - StateW) {1'b1}}, state_copy_n_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A halt lets the issuer drop its command
  `PRI_ASSERT_HANDSHAKE(cmd_handshake, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, (rst_ni && !halt_i))
  `PRI_ASSERT_KNOWN(done_known, done_o.valid)

  `PRI_ASSERT(
      cmd_words_range,
      cmd_valid_i |-> (cmd_i.words >= word_count_t'(MinWords)) && (cmd_i.words <= word_count_t'(MaxWords)))
  `PRI_ASSERT(cmd_dest_aligned, cmd_valid_i |-> (cmd_i.dest[LaneW-1:0] == '0))
  `PRI_ASSERT(cmd_known_op, cmd_valid_i |-> (cmd_i.op inside {[MA_LOAD_MOD : MA_COPY]}))

  for (genvar lane = 0; lane < NumBanks; lane++) begin : g_lane_checks
    `PRI_ASSERT(read_data_returned,
                (arrival.valid && arrival.lanes[lane]) |-> opmem_rsp_i[lane].rvalid)
  end

  // The copy has one port, so a read never meets a write
  `PRI_ASSERT(modulus_one_access, !(mod_read && (mod_write || sweep_q)))
  `PRI_ASSERT(queue_has_room, w_push |-> !w_full)
  `PRI_ASSERT(claims_cover_queue, (w_count <= claimed_q) && (claimed_q <= credit_t'(QueueDepth)))
  `PRI_ASSERT(state_copy_matches, state_copy_n_q == ~state_q)

endmodule
