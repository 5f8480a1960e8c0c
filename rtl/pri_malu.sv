// =============================================================================
// pri_malu.sv : group-serial modular ALU
// =============================================================================

module pri_malu
  import pri_pkg::*;
  import pri_malu_pkg::*;
(
    input  logic                                 clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                 cmd_valid_i,
    output logic                                 cmd_ready_o,
    input  malu_cmd_t                            cmd_i,
    output malu_done_t                           done_o,
    output owner_e                               done_owner_o,
    output logic                                 read_pending_o,
    // The chain inputs read as idle where no array is connected
    input  mont_chain_status_t                   mont_chain_i = '0,
    output chain_read_t        [NumOperands-1:0] mont_read_o,
    input  chain_row_t         [NumOperands-1:0] mont_row_i = '0,
    input  chain_read_t                          store_read_i = '0,
    output chain_row_t                           store_row_o,
    output malu_chain_status_t                   chain_o,
    input  logic                                 clear_i = 1'b0,
    input  logic                                 job_start_i = 1'b0,
    input  logic                                 halt_i,
    output logic                                 idle_o,
    output opmem_port_req_t                      opmem_req_o,
    input  opmem_port_gnt_t                      opmem_gnt_i,
    input  opmem_port_rsp_t                      opmem_rsp_i,
    output fault_t                               fault_o,
    output state_chk_t                           state_chk_o
);

  `include "pri_assert.svh"

  localparam int unsigned StateW = StateChkW;

  // ===========================================================================
  // Command entries
  // ===========================================================================

  // An entry holds a command from its acceptance to the carry stage of its
  // final row. The older of two entries runs first, so results and done
  // pulses keep the order of acceptance.
  logic               [NumEntries-1:0] entry_valid_q;
  logic               [NumEntries-1:0] entry_valid_d;
  logic               [NumEntries-1:0] launched_q;
  logic               [NumEntries-1:0] launched_d;
  logic               [NumEntries-1:0] read_done_q;
  logic               [NumEntries-1:0] read_done_d;
  malu_cmd_t                           entry_cmd_q    [  NumEntries];
  decode_t                             entry_decode_q [  NumEntries];
  logic                                older_q;
  logic                                older_d;
  logic                                oldest;
  logic                                alloc;
  logic                                accept;
  logic                                direct;
  logic                                sweep_q;
  logic                                launch_q;
  logic                                launch_d;
  logic                                launch_entry_q;
  logic                                launch_entry_d;
  logic                                waiting_any;
  logic               [NumEntries-1:0] waiting;
  logic               [NumEntries-1:0] held;
  logic               [NumEntries-1:0] bad;
  logic               [NumEntries-1:0] drop;
  logic                                carry_final;
  logic               [NumEntries-1:0] entry_free;
  logic                                carry_entry;
  chain_tag_t                          entry_tag      [  NumEntries];
  logic               [NumEntries-1:0] entry_storable;
  logic               [NumEntries-1:0] other_ready;
  logic               [NumEntries-1:0] chained_only;
  logic                                start_now;
  tag_t                                tag_q          [OpmemReadLat];
  logic                                mod_write;
  logic               [NumEntries-1:0] store_valid;
  chain_tag_t                          store_tag      [  NumEntries];
  mont_chain_status_t                  mont_chain_q;

  // An entry is free again in the cycle its command selects its final row,
  // so the next command of a chain is accepted in time to start as the
  // result it names is selected
  always_comb begin
    entry_free = ~entry_valid_q;
    if (carry_final) begin
      entry_free[carry_entry] = 1'b1;
    end
  end

  assign alloc       = !entry_free[0];
  assign cmd_ready_o = (|entry_free) && !halt_i && !sweep_q;
  assign accept      = cmd_valid_i && cmd_ready_o;
  assign oldest      = entry_valid_q[older_q] ? older_q : !older_q;

  assign waiting     = entry_valid_q & ~launched_q;
  assign waiting_any = |waiting;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      entry_cmd_q[alloc]    <= cmd_i;
      entry_decode_q[alloc] <= decode(cmd_i.op);
    end
  end

  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_entry
    assign entry_tag[entry] = result_tag(entry_cmd_q[entry]);
    assign entry_storable[entry] = storable(entry_cmd_q[entry], entry_decode_q[entry]);
    assign chained_only[entry] = (used_sources(
        entry_decode_q[entry]
    ) & ~chained_sources(
        entry_cmd_q[entry], entry_decode_q[entry]
    )) == '0;

    // An ALU candidate is held once its producer's final group has left the
    // tag register, because the consumer's first chained read then comes no
    // earlier than the producer's final select, and takes that row from the
    // result port.
    assign other_ready[entry] = read_done_q[entry] && entry_storable[entry] &&
        !(tag_q[0].valid && (tag_q[0].entry == 1'(entry)));

    pri_malu_check u_check (
        .cmd_i         (entry_cmd_q[entry]),
        .decode_i      (entry_decode_q[entry]),
        .other_valid_i (entry_valid_q[1-entry]),
        .other_tag_i   (entry_tag[1-entry]),
        .other_ready_i (other_ready[1-entry]),
        .store_valid_i (store_valid),
        .store_tag_i   (store_tag),
        .mont_chain_q_i(mont_chain_q),
        .mont_last_i   (mont_chain_i.last),
        .held_o        (held[entry]),
        .bad_o         (bad[entry])
    );
  end

  // A waiting command whose candidate names no result is dropped
  assign drop = waiting & bad & {NumEntries{!halt_i && !clear_i}};

  // ===========================================================================
  // Launch
  // ===========================================================================

  // A waiting command with a memory source is launched from a register, so
  // the array's status never reaches an operand-memory request in the cycle
  // it changes. A waiting command whose sources are all chained starts in
  // the cycle its candidates are held when the read stage is idle, because
  // it requests no memory and its row reads come from the tag register. A
  // command without chained sources that finds nothing ahead of it starts
  // in the cycle it is accepted.
  logic next_entry;
  logic next_valid;
  logic r_valid_q;
  logic r_valid_d;

  assign next_entry = waiting[oldest] ? oldest : !oldest;
  assign next_valid = waiting[next_entry];
  assign direct = accept && !(cmd_i.src_a.chain || cmd_i.src_b.chain || cmd_i.src_c.chain) &&
      !r_valid_q && !launch_q && !waiting_any;

  assign start_now = next_valid && held[next_entry] && !bad[next_entry] && chained_only[next_entry] &&
      !r_valid_q && !launch_q && !halt_i && !clear_i;
  assign launch_d = next_valid && held[next_entry] && !bad[next_entry] && !r_valid_d && !start_now &&
      !halt_i && !clear_i;
  assign launch_entry_d = launch_d ? next_entry : launch_entry_q;

  // ===========================================================================
  // Read stage
  // ===========================================================================

  // Memory operands of a group are read one after another and chained ones
  // are copied together in the cycle after the group's last read.
  lanes_t                       r_request;
  opmem_addr_t                  r_addr          [NumBanks];
  tag_t                         r_tag;
  credit_t                      claimed_q;
  logic                         r_finish;
  logic                         r_entry;
  logic        [ReadStateW-1:0] read_state;
  logic        [ReadStateW-1:0] read_state_next;
  logic                         w_pop;

  pri_malu_read u_read (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .halt_i        (halt_i),
      .cmd_i         (cmd_i),
      .entry_cmd_i   (entry_cmd_q),
      .entry_decode_i(entry_decode_q),
      .ahead_i       (tag_q[0]),
      .direct_i      (direct),
      .launch_i      (launch_q),
      .launch_entry_i(launch_entry_q),
      .start_i       (start_now),
      .waiting_i     (waiting_any),
      .next_entry_i  (next_entry),
      .alloc_i       (alloc),
      .opmem_gnt_i   (opmem_gnt_i),
      .pop_i         (w_pop),
      .request_o     (r_request),
      .addr_o        (r_addr),
      .tag_o         (r_tag),
      .claimed_o     (claimed_q),
      .busy_o        (r_valid_q),
      .busy_next_o   (r_valid_d),
      .finish_o      (r_finish),
      .entry_o       (r_entry),
      .state_o       (read_state),
      .state_next_o  (read_state_next)
  );

  // ===========================================================================
  // Chained rows
  // ===========================================================================

  // A group's chained rows are read in the cycle after its last read, from
  // the tag register, and land in the row registers as its memory data
  // arrives. The store of an array slot answers from its flops and the
  // ALU's own store also passes the row its carry stage selects now.
  /* verilator lint_off UNUSEDSIGNAL */
  // The copy reads only the group fields of the tag and the sources
  tag_t                          copy;
  malu_cmd_t                     copy_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  chain_tag_t                    copy_tag        [NumOperands];
  chain_read_t [NumOperands-1:0] own_read;
  chain_row_t  [NumOperands-1:0] own_row;
  chain_row_t                    chain_row_q     [NumOperands];
  logic        [NumOperands-1:0] copy_gone;
  logic                          store_write;
  chain_tag_t                    store_write_tag;

  assign copy     = tag_q[0];
  assign copy_cmd = entry_cmd_q[copy.entry];

  always_comb begin
    for (int unsigned slot = 0; slot < NumOperands; slot++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      mont_src_t src;
      /* verilator lint_on UNUSEDSIGNAL */
      logic      read;
      src               = source(copy_cmd, slot);
      copy_tag[slot]    = src.candidate[src.pick];
      read              = copy.valid && copy.complete && copy.chain[slot];
      mont_read_o[slot] = '0;
      own_read[slot]    = '0;
      copy_gone[slot]   = 1'b0;
      if (copy_tag[slot].producer == CP_ALU) begin
        own_read[slot] = '{
            valid: read,
            store: {copy_tag[slot].owner, copy_tag[slot].seq[0]},
            row: copy.group
        };
        copy_gone[slot] = read &&
            !(store_valid[copy_tag[slot].seq[0]] && (store_tag[copy_tag[slot].seq[0]] == copy_tag[slot])) &&
            !(store_write && carry_final && (store_write_tag == copy_tag[slot]));
      end else begin
        mont_read_o[slot] = '{valid: read, store: copy_tag[slot].producer[1:0], row: copy.group};
        copy_gone[slot] = read &&
            !(mont_chain_i.stored[copy_tag[slot].producer[1:0]].valid &&
              (mont_chain_i.stored[copy_tag[slot].producer[1:0]].tag == copy_tag[slot]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < NumOperands; slot++) begin
      if (halt_i) begin
        chain_row_q[slot] <= '0;
      end else if (copy.valid && copy.complete && copy.chain[slot]) begin
        chain_row_q[slot] <= (copy_tag[slot].producer == CP_ALU) ? own_row[slot] : mont_row_i[slot];
      end
    end
  end

  // ===========================================================================
  // Read data return
  // ===========================================================================

  tag_t                          arrival;
  logic                          arrived        [   NumBanks];
  word_t                         rotated        [   NumBanks];
  word_t                         stage_q        [NumOperands] [NumBanks];
  group_data_t [NumOperands-1:0] operand;
  logic        [NumOperands-1:0] row_parity_bad;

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

  // Words arriving now bypass the staging registers, and chained operands
  // come from the row registers
  always_comb begin
    for (int unsigned slot = 0; slot < NumOperands; slot++) begin
      row_parity_bad[slot] = 1'b0;
      for (int unsigned position = 0; position < NumBanks; position++) begin
        operand[slot][position] = stage_q[slot][position];
        if (arrival.chain[slot]) begin
          operand[slot][position] = chain_row_q[slot][position].data;
          if (^chain_row_q[slot][position] != 1'b0) begin
            row_parity_bad[slot] = 1'b1;
          end
        end else if (arrived[position] && (arrival.operand == operand_t'(slot))) begin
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

  logic   w_push;
  write_t carry_write;
  /* verilator lint_off UNUSEDSIGNAL */
  // A stored result has at most four groups
  group_t carry_group;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .group_o       (carry_group),
      .write_o       (carry_write)
  );

  assign carry_final = w_push && carry_write.done;

  // ===========================================================================
  // Result store
  // ===========================================================================

  // Every selected row of a result that fits an entry goes into the entry
  // of its sequence number, words beyond s as zero, with the parity formed
  // from the selected word.
  logic       store_open_q;
  logic       store_open_d;
  logic       store_empty;
  chain_row_t store_write_row;

  assign store_write     = w_push && entry_storable[carry_entry];
  assign store_write_tag = entry_tag[carry_entry];
  assign store_empty     = halt_i || clear_i || job_start_i;

  always_comb begin
    for (int unsigned position = 0; position < NumBanks; position++) begin
      store_write_row[position].data = carry_write.lanes[position] ?
          carry_write.data[position] : '0;
      store_write_row[position].parity = carry_write.lanes[position] &&
          carry_write.parity[position];
    end
  end

  always_comb begin
    store_open_d = store_open_q;
    if (store_empty) begin
      store_open_d = 1'b0;
    end else if (store_write) begin
      store_open_d = !carry_final;
    end
  end

  pri_malu_store u_store (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .empty_i     (store_empty),
      .write_i     (store_write),
      .final_i     (carry_final),
      .release_i   (carry_final && !entry_storable[carry_entry]),
      .tag_i       (store_write_tag),
      .row_i       (store_row_t'(carry_group)),
      .data_i      (store_write_row),
      .valid_o     (store_valid),
      .tag_o       (store_tag),
      .array_read_i(store_read_i),
      .array_row_o (store_row_o),
      .own_read_i  (own_read),
      .own_tag_i   (copy_tag),
      .own_row_o   (own_row)
  );

  // Status for the array
  always_comb begin
    chain_o          = '0;
    chain_o.last     = store_write && carry_final && !halt_i;
    chain_o.last_tag = store_write_tag;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      chain_o.stored[{store_tag[entry].owner, 1'(entry)}].valid = store_valid[entry];
      chain_o.stored[{store_tag[entry].owner, 1'(entry)}].tag   = store_tag[entry];
    end
    chain_o.running.valid = entry_valid_q[oldest];
    chain_o.running.tag   = entry_tag[oldest];
    chain_o.waiting.valid = entry_valid_q[!oldest];
    chain_o.waiting.tag   = entry_tag[!oldest];
  end

  // ===========================================================================
  // Write stage
  // ===========================================================================

  write_t     w_head;
  lanes_t     w_request;
  logic       w_empty;
  logic       w_full;
  lanes_t     w_lanes_q;
  lanes_t     w_lanes_d;
  lanes_t     w_granted;
  lanes_t     w_lanes_now;
  malu_done_t done_q;
  malu_done_t done_d;
  owner_e     done_owner_q;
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

  // The queue takes the lanes that the read stage leaves free. It drains
  // at the latest when the read stage waits for a free row.
  assign w_request   = (!w_empty && !halt_i) ? (w_head.lanes & ~w_lanes_q & ~r_request) : '0;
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
      // Write data is driven in every cycle and taken only with write set,
      // so it does not wait for the read request of an accepted command
      opmem_req_o[lane]         = '0;
      opmem_req_o[lane].wdata   = w_head.data[lane];
      opmem_req_o[lane].wparity = w_head.parity[lane];
      if (r_request[lane]) begin
        opmem_req_o[lane].valid = 1'b1;
        opmem_req_o[lane].addr  = r_addr[lane];
      end else if (w_request[lane]) begin
        opmem_req_o[lane].valid = 1'b1;
        opmem_req_o[lane].write = 1'b1;
        opmem_req_o[lane].addr  = {w_head.row, lane_t'(lane)};
      end
    end
  end

  // ===========================================================================
  // Faults
  // ===========================================================================

  // A dropped command and a chained copy whose tag has gone fail the job
  // with the array's fault, a stored word with bad parity with the parity
  // fault. The copy goes on, because the halt that follows drops it.
  fault_t fault_q;
  fault_t fault_d;

  always_comb begin
    fault_d = '0;
    if (!halt_i) begin
      if ((|drop) || (|copy_gone)) begin
        fault_d = '{valid: 1'b1, status: ST_SLOT_OWNER};
      end else if (g1_fire && (|(arrival.chain & row_parity_bad))) begin
        fault_d = '{valid: 1'b1, status: ST_OPMEM_PARITY};
      end
    end
  end

  // ===========================================================================
  // Control registers
  // ===========================================================================

  // A CLEAR empties the waiting places without a fault, and the issuers
  // offer it only when no ALU command of theirs runs
  always_comb begin
    entry_valid_d = entry_valid_q;
    launched_d    = launched_q;
    read_done_d   = read_done_q;
    older_d       = older_q;
    if (halt_i) begin
      entry_valid_d = '0;
      launched_d    = '0;
      read_done_d   = '0;
      older_d       = 1'b0;
    end else begin
      if (clear_i) begin
        entry_valid_d = entry_valid_d & launched_q;
      end
      entry_valid_d = entry_valid_d & ~drop;
      if (launch_d || start_now) begin
        launched_d[next_entry] = 1'b1;
      end
      if (r_finish) begin
        read_done_d[r_entry] = 1'b1;
      end
      if (carry_final) begin
        entry_valid_d[carry_entry] = 1'b0;
      end
      if (accept) begin
        entry_valid_d[alloc] = 1'b1;
        launched_d[alloc]    = direct;
        read_done_d[alloc]   = direct && r_finish;
        older_d              = entry_valid_d[!alloc] ? !alloc : alloc;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q  <= '0;
      launched_q     <= '0;
      read_done_q    <= '0;
      older_q        <= 1'b0;
      launch_q       <= 1'b0;
      launch_entry_q <= 1'b0;
      w_lanes_q      <= '0;
      done_q         <= '0;
      done_owner_q   <= OWN_MEXP;
      store_open_q   <= 1'b0;
      fault_q        <= '0;
      mont_chain_q   <= '0;
      halt_q         <= 1'b0;
      sweep_q        <= 1'b0;
      sweep_row_q    <= '0;
    end else begin
      entry_valid_q  <= entry_valid_d;
      launched_q     <= launched_d;
      read_done_q    <= read_done_d;
      older_q        <= older_d;
      launch_q       <= launch_d;
      launch_entry_q <= launch_entry_d;
      w_lanes_q      <= w_lanes_d;
      done_q         <= done_d;
      done_owner_q   <= w_head.owner;
      store_open_q   <= store_open_d;
      fault_q        <= fault_d;
      mont_chain_q   <= mont_chain_i;
      halt_q         <= halt_i;
      sweep_q        <= sweep_d;
      sweep_row_q    <= sweep_row_d;
    end
  end

  assign done_o         = done_q;
  assign done_owner_o   = done_owner_q;
  assign fault_o        = fault_q;
  assign read_pending_o = |(entry_valid_q & ~read_done_q);
  assign idle_o         = !(|entry_valid_q) && w_empty && !sweep_q;

  // ===========================================================================
  // Complement state copy
  // ===========================================================================

  logic [StateW-1:0] state_q;
  logic [StateW-1:0] state_d;
  (* keep *)logic [StateW-1:0] state_copy_n_q;

  assign state_q = {
    entry_valid_q,
    launched_q,
    read_done_q,
    older_q,
    launch_q,
    read_state,
    w_lanes_q,
    done_q.valid,
    store_open_q,
    sweep_q
  };
  assign state_d = {
    entry_valid_d,
    launched_d,
    read_done_d,
    older_d,
    launch_d,
    read_state_next,
    w_lanes_d,
    done_d.valid,
    store_open_d,
    sweep_d
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_copy_n_q <= '1;
    end else begin
      state_copy_n_q <= ~state_d;
    end
  end

  assign state_chk_o.value   = state_q;
  assign state_chk_o.value_n = state_copy_n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A halt lets the issuer drop its command
  `PRI_ASSERT_HANDSHAKE(cmd_handshake, cmd_valid_i, cmd_ready_o, cmd_i, clk_i, (rst_ni && !halt_i))
  `PRI_ASSERT_KNOWN(done_known, done_o.valid)
  `PRI_ASSERT_KNOWN(fault_known, fault_o.valid)

  `PRI_ASSERT(
      cmd_words_range,
      cmd_valid_i |-> (cmd_i.words >= word_count_t'(MinWords)) && (cmd_i.words <= word_count_t'(MaxWords)))
  `PRI_ASSERT(cmd_dest_aligned, cmd_valid_i |-> (cmd_i.dest[LaneW-1:0] == '0))
  `PRI_ASSERT(cmd_known_op, cmd_valid_i |-> (cmd_i.op inside {[MA_LOAD_MOD : MA_COPY]}))
  `PRI_ASSERT(cmd_no_forward,
              cmd_valid_i |-> !(cmd_i.src_a.forward || cmd_i.src_b.forward || cmd_i.src_c.forward))

  for (genvar lane = 0; lane < NumBanks; lane++) begin : g_lane_checks
    `PRI_ASSERT(read_data_returned,
                (arrival.valid && arrival.lanes[lane]) |-> opmem_rsp_i[lane].rvalid)
  end

  // The copy has one port, so a read never meets a write
  `PRI_ASSERT(modulus_one_access, !(mod_read && (mod_write || sweep_q)))
  `PRI_ASSERT(queue_has_room, w_push |-> !w_full)
  `PRI_ASSERT(claims_cover_queue, (w_count <= claimed_q) && (claimed_q <= credit_t'(QueueDepth)))
  `PRI_ASSERT(state_copy_matches, state_copy_n_q == ~state_q)
  `PRI_ASSERT(launch_into_free_stage, launch_q |-> !r_valid_q)
  `PRI_ASSERT(finish_in_order, carry_final |-> (carry_entry == oldest))
  `PRI_ASSERT(MaluClearQuiet, clear_i |-> !(|(entry_valid_q & launched_q & ~read_done_q)))
  `PRI_ASSERT(job_start_idle, job_start_i |-> !(|entry_valid_q))

  // A command's done pulse follows its last operand-memory read. The entry
  // whose final row enters the write queue has ended its reads, and every
  // done pulse is owed by a command whose reads have ended.
  `PRI_ASSERT(MaluDoneAfterReads, carry_final |-> read_done_q[carry_entry])

`ifndef PRI_NO_ASSERT
  logic [3:0] done_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_owed_q <= '0;
    end else if (halt_i) begin
      done_owed_q <= '0;
    end else begin
      done_owed_q <= done_owed_q + 4'(r_finish) - 4'(done_o.valid);
    end
  end
`endif

  `PRI_ASSERT(MaluDoneOwed, done_o.valid |-> (done_owed_q != '0))

  // An ALU result counted as held has its final row in the sum or the carry
  // stage, so the consumer's first read meets it. The halt cycle is left
  // out, because the halt holds back the carry stage's push while the entry
  // stays valid until the end of that cycle.
  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_held_checks
    `PRI_ASSERT(MaluHeldSelects,
                (entry_valid_q[entry] && other_ready[entry] && !halt_i) |->
                ((arrival.valid && arrival.complete && arrival.done && (arrival.entry == 1'(entry))) ||
                 (carry_final && (carry_entry == 1'(entry)))))
  end

  // No stored result is overwritten while a waiting command names it or a
  // launched one still has rows of it to copy
  logic [NumEntries-1:0] names_stored;

  always_comb begin
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      names_stored[entry] = 1'b0;
      for (int unsigned other = 0; other < NumEntries; other++) begin
        sources_t chained;
        chained = chained_sources(entry_cmd_q[other], entry_decode_q[other]);
        for (int unsigned slot = 0; slot < NumOperands; slot++) begin
          /* verilator lint_off UNUSEDSIGNAL */
          mont_src_t src;
          /* verilator lint_on UNUSEDSIGNAL */
          src = source(entry_cmd_q[other], slot);
          if (entry_valid_q[other] && !read_done_q[other] && chained[slot] &&
              ((src.candidate[0] == store_tag[entry]) || (src.candidate[1] == store_tag[entry]))) begin
            names_stored[entry] = 1'b1;
          end
        end
      end
    end
  end

  `PRI_ASSERT(
      MaluStoreLive,
      (((store_write && !store_open_q) || (carry_final && !entry_storable[carry_entry])) && store_valid[store_write_tag.seq[0]]) |-> !names_stored[store_write_tag.seq[0]])

endmodule
