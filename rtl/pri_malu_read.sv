// =============================================================================
// pri_malu_read.sv : read sequencer of the modular ALU
// =============================================================================

module pri_malu_read
  import pri_pkg::*;
  import pri_malu_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             halt_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The stage reads the fields that size and address the operands
    input  malu_cmd_t                        cmd_i,
    input  malu_cmd_t                        entry_cmd_i   [NumEntries],
    input  decode_t                          entry_decode_i[NumEntries],
    // Only the fields of a group that writes the modulus copy
    input  tag_t                             ahead_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // starts: from cmd_i, from a launch register, or at once
    input  logic                             direct_i,
    input  logic                             launch_i,
    input  logic                             launch_entry_i,
    input  logic                             start_i,
    input  logic                             waiting_i,
    input  logic                             next_entry_i,
    input  logic                             alloc_i,
    // operand memory and write queue
    input  opmem_port_gnt_t                  opmem_gnt_i,
    input  logic                             pop_i,
    output lanes_t                           request_o,
    output opmem_addr_t                      addr_o        [  NumBanks],
    output tag_t                             tag_o,
    output credit_t                          claimed_o,
    // the command in the stage
    output logic                             busy_o,
    output logic                             busy_next_o,
    output logic                             finish_o,
    output logic                             entry_o,
    output logic            [ReadStateW-1:0] state_o,
    output logic            [ReadStateW-1:0] state_next_o
);

  `include "pri_assert.svh"

  // A modular command of more than one group runs a second pass over every
  // group below the last once the signs are known, and writes the last
  // group from the first pass. A halving writes each group one group late
  // and ends with a flush group that reads nothing. Memory operands of a
  // group are read one after another and chained ones are copied together
  // in the cycle after the group's last read.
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
  row_t              r_rows_q        [NumOperands];
  row_t              r_rows_d        [NumOperands];
  credit_t           claimed_q;
  credit_t           claimed_d;

  logic              r_from_entry;
  logic              r_active_memory;
  logic              r_active;
  logic              r_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // The stage uses only some fields of the command and its decode
  malu_cmd_t         r_cmd;
  decode_t           r_decode;
  /* verilator lint_on UNUSEDSIGNAL */
  sources_t          r_chained;
  sources_t          r_memory;
  operand_t          r_order         [NumOperands];
  logic        [1:0] r_count;
  read_phase_e       r_phase;
  group_t            r_group;
  operand_t          r_operand;
  operand_t          r_slot;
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
  logic              r_finish;
  logic              r_push;
  logic              r_done;
  logic              r_mod_read;
  logic              r_load_ahead;
  logic              r_gate;
  group_t            r_write_group;
  opmem_addr_t       r_source        [NumOperands];
  row_t              r_rows          [NumOperands];
  lane_t             r_base;
  row_t              r_row;
  row_t              r_row_up;
  tag_t              r_tag;
  logic              r_valid_q;
  logic              r_valid_d;

  assign r_from_entry = r_valid_q || launch_i || waiting_i;
  assign r_active_memory = r_valid_q || launch_i || direct_i;
  assign r_active = r_active_memory || start_i;
  assign r_entry = r_valid_q ? r_entry_q : (launch_i ? launch_entry_i : (waiting_i ? next_entry_i : alloc_i));
  assign r_cmd = r_from_entry ? entry_cmd_i[r_entry] : cmd_i;
  assign r_decode = r_from_entry ? entry_decode_i[r_entry] : decode(cmd_i.op);
  assign r_phase = r_valid_q ? r_phase_q : RP_MAIN;
  assign r_group = r_valid_q ? r_group_q : '0;
  assign r_operand = r_valid_q ? r_operand_q : '0;
  assign r_lanes = r_valid_q ? r_lanes_q : '0;

  // Memory operands in order. A direct_i start has no chained source, so its
  // order needs nothing from the chain fields of cmd_i.
  assign r_chained = chained_sources(
      entry_cmd_i[r_entry], entry_decode_i[r_entry]
  ) & {NumOperands{r_from_entry}};
  assign r_memory = used_sources(r_decode) & ~r_chained;

  always_comb begin
    r_count = '0;
    for (int unsigned slot = 0; slot < NumOperands; slot++) begin
      r_order[slot] = operand_t'(slot);
    end
    for (int unsigned slot = 0; slot < NumOperands; slot++) begin
      if (r_memory[slot]) begin
        r_order[r_count] = operand_t'(slot);
        r_count          = r_count + 2'd1;
      end
    end
  end

  assign r_slot       = r_order[r_operand];
  assign r_row_up     = r_row + row_t'(1);

  assign r_top_word   = r_cmd.words - word_count_t'(1);
  assign r_last_index = group_t'(r_top_word >> LaneW);
  assign r_operands   = (r_phase == RP_FLUSH) ? 2'd0 : r_count;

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
    case (r_slot)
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
  assign r_load_ahead = ahead_i.valid && ahead_i.complete && ahead_i.load;
  assign r_gate = !r_last_operand ||
      ((!r_push || (claimed_q != credit_t'(QueueDepth))) && (!r_mod_read || !r_load_ahead));

  // Reads own their lanes ahead of the write queue, so a group takes one
  // cycle for each memory operand when no grant is refused. A running
  // command forms its request from the fields it registered at its start,
  // so that the running flag only picks the result, because the request
  // sets the grants of every lower requester of operand memory.
  lanes_t      run_request;
  opmem_addr_t run_addr    [NumBanks];

  assign r_request = r_valid_q ? (halt_i ? '0 : run_request) :
      ((r_active_memory && !halt_i && (r_operands != 2'd0) && r_gate) ? r_needed : '0);
  assign r_granted = r_request & opmem_gnt_i;
  assign r_lanes_now = r_lanes | r_granted | ~r_needed;
  assign r_operand_done = r_gate && ((r_operands == 2'd0) || (&r_lanes_now));

  always_comb begin
    r_tag             = '0;
    r_tag.valid       = r_active && !halt_i && ((|r_granted) || ((r_operands == 2'd0) && r_gate));
    r_tag.entry       = r_entry;
    r_tag.operand     = r_slot;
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
    r_tag.chain       = (r_phase == RP_FLUSH) ? '0 : r_chained;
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
    r_finish    = 1'b0;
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
              r_finish  = 1'b1;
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
      if (pop_i) begin
        claimed_d = claimed_d - credit_t'(1);
      end
    end
  end

  // ===========================================================================
  // Requests of a running command
  // ===========================================================================

  // Fields of the command that stay fixed while it reads. They load in every
  // idle cycle, which takes them at the start as well, so that the enable
  // does not wait for the acceptance of a command from the issuers.
  logic        [1:0] run_count_q;
  operand_t          run_order_q      [NumOperands];
  lane_t             run_base_q       [NumOperands];
  word_count_t       run_words_q;
  group_t            run_last_index_q;
  logic              run_halve_q;
  logic              run_stream_q;
  logic              run_modulus_q;

  always_ff @(posedge clk_i) begin
    if (!r_valid_q) begin
      run_count_q      <= r_count;
      run_order_q      <= r_order;
      run_base_q[0]    <= r_cmd.src_a.addr[LaneW-1:0];
      run_base_q[1]    <= r_cmd.src_b.addr[LaneW-1:0];
      run_base_q[2]    <= r_cmd.src_c.addr[LaneW-1:0];
      run_words_q      <= r_cmd.words;
      run_last_index_q <= r_last_index;
      run_halve_q      <= r_decode.halve;
      run_stream_q     <= r_decode.stream;
      run_modulus_q    <= r_decode.modulus;
    end
  end

  logic     [1:0] run_operands;
  operand_t       run_slot;
  lane_t          run_base;
  row_t           run_row;
  logic           run_push;
  logic           run_last_operand;
  logic           run_gate;
  lanes_t         run_needed;

  assign run_operands = (r_phase_q == RP_FLUSH) ? 2'd0 : run_count_q;
  always_comb begin
    case (r_operand_q)
      2'd1:    run_slot = run_order_q[1];
      2'd2:    run_slot = run_order_q[2];
      default: run_slot = run_order_q[0];
    endcase
    case (run_slot)
      2'd1: begin
        run_base = run_base_q[1];
        run_row  = r_rows_q[1];
      end
      2'd2: begin
        run_base = run_base_q[2];
        run_row  = r_rows_q[2];
      end
      default: begin
        run_base = run_base_q[0];
        run_row  = r_rows_q[0];
      end
    endcase
  end

  assign run_push = (r_phase_q != RP_MAIN) || (run_halve_q ? (r_group_q != '0) :
      (run_stream_q || (r_group_q == run_last_index_q)));
  assign run_last_operand = (run_operands == 2'd0) || (r_operand_q == run_operands - 2'd1);
  assign run_gate = !run_last_operand ||
      ((!run_push || (claimed_q != credit_t'(QueueDepth))) &&
       (!(run_modulus_q && (r_phase_q != RP_FLUSH)) || !r_load_ahead));

  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      run_needed[lane] = word_count_t'({r_group_q, lane_t'(lane) - run_base}) < run_words_q;
      run_addr[lane] = {
        (lane_t'(lane) < run_base) ? (run_row + row_t'(1)) : run_row, lane_t'(lane)
      };
    end
  end

  assign run_request = ((run_operands != 2'd0) && run_gate) ? (run_needed & ~r_lanes_q) : '0;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      addr_o[lane] = r_valid_q ? run_addr[lane] :
          {(lane_t'(lane) < r_base) ? r_row_up : r_row, lane_t'(lane)};
    end
  end

  assign request_o = r_request;
  assign tag_o = r_tag;
  assign claimed_o = claimed_q;
  assign busy_o = r_valid_q;
  assign busy_next_o = r_valid_d;
  assign finish_o = r_finish;
  assign entry_o = r_entry;
  assign state_o = {r_valid_q, r_entry_q, r_phase_q, r_group_q, r_operand_q, r_lanes_q, claimed_q};
  assign state_next_o = {
    r_valid_d, r_entry_d, r_phase_d, r_group_d, r_operand_d, r_lanes_d, claimed_d
  };

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q   <= 1'b0;
      r_entry_q   <= 1'b0;
      r_phase_q   <= RP_MAIN;
      r_group_q   <= '0;
      r_operand_q <= '0;
      r_lanes_q   <= '0;
      for (int unsigned slot = 0; slot < NumOperands; slot++) begin
        r_rows_q[slot] <= '0;
      end
      claimed_q <= '0;
    end else begin
      r_valid_q   <= r_valid_d;
      r_entry_q   <= r_entry_d;
      r_phase_q   <= r_phase_d;
      r_group_q   <= r_group_d;
      r_operand_q <= r_operand_d;
      r_lanes_q   <= r_lanes_d;
      for (int unsigned slot = 0; slot < NumOperands; slot++) begin
        r_rows_q[slot] <= r_rows_d[slot];
      end
      claimed_q <= claimed_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A running command's request and addresses equal those formed from its
  // entry as at its start, which holds only while the entry's fields stay
  // fixed during the read
  `PRI_ASSERT(
      MaluRunRequest,
      r_valid_q |-> (r_request == ({NumBanks{r_active_memory && !halt_i && (r_operands != 2'd0) && r_gate}} & r_needed & ~r_lanes)))

`ifndef PRI_NO_ASSERT
  logic run_addr_moved;

  always_comb begin
    run_addr_moved = 1'b0;
    for (int unsigned lane = 0; lane < NumBanks; lane++) begin
      run_addr_moved |= addr_o[lane] !=
          {row_t'(r_row + row_t'(lane_t'(lane) < r_base)), lane_t'(lane)};
    end
  end
`endif

  `PRI_ASSERT(MaluRunAddress, r_valid_q |-> !run_addr_moved)

endmodule
