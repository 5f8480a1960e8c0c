// =============================================================================
// pri_mont_ctrl.sv : command decode, slots, operand port, result buffers
// =============================================================================

`include "pri_assert.svh"

module pri_mont_ctrl
  import pri_pkg::*;
  import pri_mont_pkg::*;
#(
    localparam int unsigned IndexW = $clog2(MaxWords)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         cmd_valid_i,
    output logic                         cmd_ready_o,
    input  mont_cmd_t                    cmd_i,
    output logic            [       3:0] done_o,
    input  owner_e          [       3:0] owner_map_i,
    input  logic                         halt_i,
    output logic                         idle_o,
    output opmem_port_req_t              opmem_req_o,
    input  opmem_port_gnt_t              opmem_gnt_i,
    input  opmem_port_rsp_t              opmem_rsp_i,
    output fault_t                       fault_o,
    output logic            [       3:0] state_o,
    output logic            [       3:0] state_n_o,
    // core
    output logic                         core_clear_o,
    output logic                         core_start_o,
    output core_op_e                     core_op_o,
    output word_count_t                  core_words_o,
    output logic            [       1:0] core_slot_o,
    output logic                         core_dual_o,
    output logic            [       1:0] core_slot_dual_o,
    output logic            [IndexW-1:0] core_base_o,
    output logic                         core_pair_o,
    output logic                         core_write_valid_o[NumBanks],
    output operand_sel_e                 core_write_sel_o  [NumBanks],
    output logic            [IndexW-1:0] core_write_index_o[NumBanks],
    output word_t                        core_write_data_o [NumBanks],
    output logic                         core_write_dual_o,
    input  logic                         core_busy_i,
    input  logic                         core_done_i,
    input  logic                         core_done_second_i,
    input  word_t                        core_result_i     [MaxWords]
);

  localparam int unsigned NumSlotsMont = 4;
  localparam int unsigned HalfWords = MaxWords / 2;
  localparam int unsigned QuarterWords = MaxWords / 4;
  localparam int unsigned RowW = IndexW - 1;
  localparam int unsigned ReadLat = OpmemReadLat;

  typedef enum logic [3:0] {
    MS_IDLE     = 4'd0,
    MS_READ     = 4'd1,
    MS_RUN      = 4'd2,
    MS_RUN_WAIT = 4'd3,
    MS_WRITE    = 4'd4,
    MS_DONE     = 4'd5,
    MS_WIPE     = 4'd6,
    MS_WIPE_END = 4'd7
  } ctrl_state_e;

  typedef struct packed {
    logic              valid;
    operand_sel_e      sel;
    logic [IndexW-1:0] index;
  } read_tag_t;

  // ===========================================================================
  // Slot geometry
  // ===========================================================================

  function automatic logic size_fits(logic [1:0] slot, word_count_t words);
    if (words < word_count_t'(MinWords) || words > word_count_t'(MaxWords)) return 1'b0;
    if (words <= word_count_t'(QuarterWords)) return 1'b1;
    if (words <= word_count_t'(HalfWords)) return (slot[0] == 1'b0);
    return (slot == 2'd0);
  endfunction

  // Modulus words of a slot live in lane register rows from this base
  function automatic logic [IndexW-1:0] slot_base(logic [1:0] slot, word_count_t words);
    if (words > word_count_t'(HalfWords)) return '0;
    if (words > word_count_t'(QuarterWords)) return slot[1] ? IndexW'(HalfWords) : '0;
    return (slot[1] ? IndexW'(HalfWords) : '0) + (slot[0] ? IndexW'(QuarterWords) : '0);
  endfunction

  function automatic logic [IndexW:0] slot_span(word_count_t words);
    if (words > word_count_t'(HalfWords)) return (IndexW + 1)'(MaxWords);
    if (words > word_count_t'(QuarterWords)) return (IndexW + 1)'(HalfWords);
    return (IndexW + 1)'(QuarterWords);
  endfunction

  function automatic logic regions_overlap(logic [1:0] slot_a, word_count_t words_a,
                                           logic [1:0] slot_b, word_count_t words_b);
    logic [IndexW:0] base_a, base_b;
    base_a = (IndexW + 1)'(slot_base(slot_a, words_a));
    base_b = (IndexW + 1)'(slot_base(slot_b, words_b));
    return (base_a < base_b + slot_span(words_b)) && (base_b < base_a + slot_span(words_a));
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  ctrl_state_e state_q, state_d;
  (* keep *)logic        [             3:0] state_n_q;

  // The owner field is checked at accept and not kept
  /* verilator lint_off UNUSEDSIGNAL */
  mont_cmd_t                      cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [NumSlotsMont-1:0] loaded_q;
  logic        [             1:0] mod_id_q    [NumSlotsMont];
  word_count_t                    slot_words_q[NumSlotsMont];
  logic        [NumSlotsMont-1:0] targets_q;
  logic        [             1:0] operand_q;
  logic        [             1:0] operands_q;
  logic                           product_q;
  logic        [        RowW-1:0] row_q       [    NumBanks];
  logic        [        IndexW:0] copy_q;
  logic                           halted_q;
  read_tag_t                      read_tag_q  [    NumBanks] [ReadLat];
  word_t                          buffer_q    [    MaxWords];
  fault_t                         fault_q;
  logic        [NumSlotsMont-1:0] done_q;

  // ===========================================================================
  // Command check
  // ===========================================================================

  logic                           cmd_fire;
  logic                           cmd_fault;
  logic        [NumSlotsMont-1:0] cmd_targets;
  logic        [             1:0] pair_slot0;
  logic        [             1:0] pair_slot1;
  logic        [             1:0] cmd_slot;

  assign pair_slot0 = {1'b0, cmd_i.slot[0]};
  assign pair_slot1 = {1'b1, cmd_i.slot[0]};

  function automatic logic product_ok(owner_e owner, logic [1:0] mod, word_count_t size,
                                      logic [1:0] slot, owner_e [3:0] owners, logic [3:0] loaded,
                                      logic [1:0] mod_id[4], word_count_t words[4]);
    return owners[slot] == owner && size_fits(slot, size) && loaded[slot] && mod_id[slot] == mod &&
        words[slot] == size;
  endfunction

  always_comb begin
    cmd_fault   = 1'b0;
    cmd_targets = '0;
    cmd_slot    = cmd_i.slot;
    unique case (cmd_i.op)
      MC_MOD_LOAD: begin
        if (cmd_i.both_halves && cmd_i.words <= word_count_t'(HalfWords)) begin
          cmd_slot = pair_slot0;
          cmd_targets[pair_slot0] = 1'b1;
          cmd_targets[pair_slot1] = 1'b1;
          cmd_fault = owner_map_i[pair_slot0] != cmd_i.owner ||
              owner_map_i[pair_slot1] != cmd_i.owner || !size_fits(pair_slot0, cmd_i.words);
        end else begin
          cmd_targets[cmd_i.slot] = 1'b1;
          cmd_fault = owner_map_i[cmd_i.slot] != cmd_i.owner || !size_fits(cmd_i.slot, cmd_i.words);
        end
      end
      MC_MUL: begin
        cmd_targets[cmd_i.slot] = 1'b1;
        cmd_fault = !product_ok(
          cmd_i.owner,
          cmd_i.mod_id,
          cmd_i.words,
          cmd_i.slot,
          owner_map_i,
          loaded_q,
          mod_id_q,
          slot_words_q
        );
      end
      MC_PAIR: begin
        cmd_slot = pair_slot0;
        cmd_targets[pair_slot0] = 1'b1;
        cmd_targets[pair_slot1] = 1'b1;
        cmd_fault = cmd_i.words > word_count_t'(HalfWords) || !product_ok(
          cmd_i.owner,
          cmd_i.mod_id,
          cmd_i.words,
          pair_slot0,
          owner_map_i,
          loaded_q,
          mod_id_q,
          slot_words_q
        ) || !product_ok(
          cmd_i.owner,
          cmd_i.mod_id,
          cmd_i.words,
          pair_slot1,
          owner_map_i,
          loaded_q,
          mod_id_q,
          slot_words_q
        );
      end
      MC_CLEAR: begin
        cmd_targets = '1;
        cmd_fault   = owner_map_i[cmd_i.slot] != cmd_i.owner;
      end
    endcase
  end

  assign cmd_ready_o = (state_q == MS_IDLE) && !halt_i;
  assign cmd_fire    = cmd_valid_i && cmd_ready_o;

  // ===========================================================================
  // Operand reads
  // ===========================================================================

  mont_src_t                   read_src;
  operand_sel_e                read_sel;
  logic         [NumBanks-1:0] bank_more;
  logic                        read_last_operand;
  logic                        read_operand_done;
  logic                        write_done;
  logic                        reads_issued_q;
  logic                        read_inflight;
  logic         [  IndexW-1:0] buffer_base;
  logic                        product_half;
  logic         [         1:0] product_slot;
  logic                        full_array;

  assign full_array   = cmd_q.words > word_count_t'(HalfWords);
  assign product_half = (cmd_q.op == MC_PAIR) ? product_q : cmd_q.slot[1];
  assign product_slot = (cmd_q.op == MC_PAIR) ? {product_q, cmd_q.slot[0]} : cmd_q.slot;

  always_comb begin
    case (operand_q)
      2'd0:    read_src = cmd_q.src_a;
      2'd1:    read_src = cmd_q.src_b;
      default: read_src = cmd_q.src_c;
    endcase
    if (cmd_q.op == MC_MOD_LOAD) begin
      read_sel = OS_N;
    end else begin
      case (operand_q)
        2'd0:    read_sel = OS_A;
        2'd1:    read_sel = OS_B;
        default: read_sel = OS_C;
      endcase
    end
    buffer_base = full_array ? '0 : IndexW'(read_src.half ? HalfWords : 0);
  end

  // Word index served by bank b in row r
  function automatic logic [IndexW:0] bank_index(logic [1:0] bank, logic [1:0] base,
                                                 logic [RowW-1:0] row);
    logic [1:0] offset;
    offset = bank - base;
    return {row, 2'b00} + (IndexW + 1)'(offset);
  endfunction

  logic        [  IndexW:0] read_index        [NumBanks];
  logic        [  IndexW:0] write_index       [NumBanks];
  opmem_addr_t              write_base;

  logic        [IndexW-1:0] write_buffer_base;

  assign write_base        = (cmd_q.op == MC_PAIR && product_q) ? cmd_q.dest_b : cmd_q.dest_a;
  assign write_buffer_base = (full_array || !product_half) ? '0 : IndexW'(HalfWords);

  // A pair's second product lands in half 1
  logic [IndexW-1:0] copy_buffer_base;
  logic              copy_half;

  assign copy_half        = (cmd_q.op == MC_PAIR) ? core_done_second_i : cmd_q.slot[1];
  assign copy_buffer_base = copy_half ? IndexW'(HalfWords) : '0;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      read_index[b]  = bank_index(2'(b), read_src.addr[1:0], row_q[b]);
      write_index[b] = bank_index(2'(b), write_base[1:0], row_q[b]);
    end
  end

  always_comb begin
    opmem_req_o = '0;
    bank_more   = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (state_q == MS_READ && !read_src.forward) begin
        bank_more[b]         = read_index[b] < (IndexW + 1)'(cmd_q.words);
        opmem_req_o[b].valid = bank_more[b];
        opmem_req_o[b].addr  = read_src.addr + OpmemAddrW'(read_index[b]);
      end
      // A copy waits for reads in flight, which share the operand write lanes
      if (state_q == MS_READ && read_src.forward && !read_inflight) begin
        bank_more[b] = copy_q < (IndexW + 1)'(cmd_q.words);
      end
      if (state_q == MS_WRITE) begin
        bank_more[b]         = write_index[b] < (IndexW + 1)'(cmd_q.words);
        opmem_req_o[b].valid = bank_more[b];
        opmem_req_o[b].write = 1'b1;
        opmem_req_o[b].addr  = write_base + OpmemAddrW'(write_index[b]);
        opmem_req_o[b].wdata = buffer_q[write_buffer_base+write_index[b][IndexW-1:0]];
      end
    end
  end

  assign read_last_operand = (operand_q + 1'b1 == operands_q);
  // The operand is done when every bank has issued its last word this cycle or before
  always_comb begin
    read_operand_done = 1'b1;
    write_done        = 1'b1;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      logic last_row;
      last_row = (read_src.forward ? copy_q : read_index[b]) + (IndexW + 1)'(NumBanks) >=
          (IndexW + 1)'(cmd_q.words);
      if (bank_more[b] && !(last_row && (read_src.forward || opmem_gnt_i[b]))) begin
        read_operand_done = 1'b0;
      end
      if (read_src.forward && read_inflight) begin
        read_operand_done = 1'b0;
      end
      last_row = write_index[b] + (IndexW + 1)'(NumBanks) >= (IndexW + 1)'(cmd_q.words);
      if (bank_more[b] && !(last_row && opmem_gnt_i[b])) begin
        write_done = 1'b0;
      end
    end
  end

  always_comb begin
    read_inflight = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned i = 0; i < ReadLat; i++) begin
        read_inflight = read_inflight | read_tag_q[b][i].valid;
      end
    end
  end

  // ===========================================================================
  // Core operand writes
  // ===========================================================================

  logic [IndexW-1:0] modulus_base;
  assign modulus_base = slot_base(cmd_q.slot, cmd_q.words);

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      read_tag_t            tag;
      logic      [IndexW:0] index;
      tag                   = read_tag_q[b][ReadLat-1];
      index                 = copy_q + (IndexW + 1)'(b);
      core_write_valid_o[b] = 1'b0;
      core_write_sel_o[b]   = tag.sel;
      core_write_index_o[b] = tag.index;
      core_write_data_o[b]  = opmem_rsp_i[b].rdata;
      if (tag.valid && opmem_rsp_i[b].rvalid) begin
        core_write_valid_o[b] = 1'b1;
      end
      if (state_q == MS_READ && read_src.forward && bank_more[b]) begin
        core_write_valid_o[b] = index < (IndexW + 1)'(cmd_q.words);
        core_write_sel_o[b]   = read_sel;
        core_write_index_o[b] = index[IndexW-1:0];
        core_write_data_o[b]  = buffer_q[buffer_base+index[IndexW-1:0]];
      end
      if (core_write_sel_o[b] == OS_N) begin
        core_write_index_o[b] = core_write_index_o[b] + modulus_base;
      end
    end
  end

  assign core_write_dual_o = cmd_q.both_halves && !full_array;

  // ===========================================================================
  // Core command
  // ===========================================================================

  assign core_clear_o      = (state_q == MS_WIPE);
  assign core_start_o      = (state_q == MS_RUN);
  assign core_op_o         = (cmd_q.op == MC_MOD_LOAD) ? CO_NPRIME : CO_PRODUCT;
  assign core_words_o      = cmd_q.words;
  assign core_slot_o       = product_slot;
  assign core_dual_o       = cmd_q.both_halves && !full_array;
  assign core_slot_dual_o  = {1'b1, cmd_q.slot[0]};
  assign core_base_o       = slot_base(product_slot, cmd_q.words);
  assign core_pair_o       = (cmd_q.op == MC_PAIR);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_comb begin
    state_d = state_q;
    case (state_q)
      MS_IDLE: begin
        if (cmd_fire && !cmd_fault) begin
          state_d = (cmd_i.op == MC_CLEAR) ? MS_WIPE : MS_READ;
        end
      end
      MS_READ: begin
        if (reads_issued_q && !read_inflight) state_d = MS_RUN;
      end
      MS_RUN:  state_d = MS_RUN_WAIT;
      MS_RUN_WAIT: begin
        if (core_done_i) begin
          if (cmd_q.op == MC_MOD_LOAD) begin
            state_d = MS_DONE;
          end else if (cmd_q.op != MC_PAIR || core_done_second_i) begin
            state_d = MS_WRITE;
          end
        end
      end
      MS_WRITE: begin
        if (write_done && !(cmd_q.op == MC_PAIR && !product_q)) state_d = MS_DONE;
      end
      MS_DONE: state_d = MS_IDLE;
      MS_WIPE: state_d = MS_WIPE_END;
      MS_WIPE_END: begin
        if (!core_busy_i) state_d = (cmd_q.op == MC_CLEAR) ? MS_DONE : MS_IDLE;
      end
      default: state_d = MS_WIPE;
    endcase
    if (halt_i && !halted_q && state_q != MS_WIPE && state_q != MS_WIPE_END) begin
      state_d = MS_WIPE;
    end
  end

  logic wiping;
  assign wiping = (state_q == MS_WIPE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= MS_IDLE;
      state_n_q    <= ~MS_IDLE;
      cmd_q        <= '0;
      loaded_q     <= '0;
      mod_id_q     <= '{default: '0};
      slot_words_q <= '{default: '0};
      targets_q    <= '0;
      operand_q    <= '0;
      operands_q   <= '0;
      product_q    <= 1'b0;
      row_q        <= '{default: '0};
      copy_q       <= '0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned i = 0; i < ReadLat; i++) read_tag_q[b][i] <= '0;
      end
      fault_q        <= '0;
      done_q         <= '0;
      halted_q       <= 1'b0;
      reads_issued_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      state_n_q <= ~state_d;
      fault_q   <= '0;
      done_q    <= '0;

      if (cmd_fire) begin
        cmd_q      <= cmd_i;
        cmd_q.slot <= cmd_slot;
        targets_q  <= cmd_targets;
        operand_q  <= '0;
        product_q  <= 1'b0;
        row_q      <= '{default: '0};
        copy_q     <= '0;
        unique case (cmd_i.op)
          MC_MOD_LOAD:       operands_q <= 2'd1;
          MC_MUL:            operands_q <= 2'd2;
          MC_PAIR, MC_CLEAR: operands_q <= 2'd3;
        endcase
        if (cmd_fault) begin
          fault_q.valid  <= 1'b1;
          fault_q.status <= ST_SLOT_OWNER;
        end else if (cmd_i.op == MC_MOD_LOAD) begin
          for (int unsigned k = 0; k < NumSlotsMont; k++) begin
            for (int unsigned t = 0; t < NumSlotsMont; t++) begin
              if (cmd_targets[t] && regions_overlap(
                      2'(k), slot_words_q[k], 2'(t), cmd_i.words
                  )) begin
                loaded_q[k] <= 1'b0;
              end
            end
          end
        end
      end

      // Read pipeline
      for (int unsigned b = 0; b < NumBanks; b++) begin
        read_tag_q[b][0] <= '0;
        if (state_q == MS_READ && !read_src.forward && opmem_gnt_i[b] && bank_more[b]) begin
          read_tag_q[b][0] <= '{valid: 1'b1, sel: read_sel, index: read_index[b][IndexW-1:0]};
        end
        for (int unsigned i = 1; i < ReadLat; i++) begin
          read_tag_q[b][i] <= read_tag_q[b][i-1];
        end
      end

      if (state_q == MS_READ) begin
        if (read_src.forward && !read_inflight) begin
          copy_q <= copy_q + (IndexW + 1)'(NumBanks);
        end else begin
          for (int unsigned b = 0; b < NumBanks; b++) begin
            if (opmem_gnt_i[b] && bank_more[b]) row_q[b] <= row_q[b] + 1'b1;
          end
        end
        if (read_operand_done && read_last_operand) begin
          reads_issued_q <= 1'b1;
        end
        if (read_operand_done && !read_last_operand) begin
          operand_q <= operand_q + 1'b1;
          row_q     <= '{default: '0};
          copy_q    <= '0;
        end
      end

      if (state_q == MS_WRITE) begin
        for (int unsigned b = 0; b < NumBanks; b++) begin
          if (opmem_gnt_i[b] && bank_more[b]) row_q[b] <= row_q[b] + 1'b1;
        end
        if (write_done && cmd_q.op == MC_PAIR && !product_q) begin
          product_q <= 1'b1;
          row_q     <= '{default: '0};
        end
      end

      if (state_q == MS_RUN) begin
        row_q          <= '{default: '0};
        reads_issued_q <= 1'b0;
      end

      if (state_q == MS_RUN_WAIT && core_done_i && cmd_q.op == MC_MOD_LOAD) begin
        for (int unsigned k = 0; k < NumSlotsMont; k++) begin
          if (targets_q[k]) begin
            loaded_q[k]     <= 1'b1;
            mod_id_q[k]     <= cmd_q.mod_id;
            slot_words_q[k] <= cmd_q.words;
          end
        end
      end

      if (state_q == MS_DONE) begin
        done_q <= targets_q;
      end

      if (!halt_i) begin
        halted_q <= 1'b0;
      end else if (state_q == MS_WIPE) begin
        halted_q <= 1'b1;
      end

      if (wiping) begin
        loaded_q       <= '0;
        mod_id_q       <= '{default: '0};
        slot_words_q   <= '{default: '0};
        row_q          <= '{default: '0};
        copy_q         <= '0;
        reads_issued_q <= 1'b0;
        for (int unsigned b = 0; b < NumBanks; b++) begin
          for (int unsigned i = 0; i < ReadLat; i++) read_tag_q[b][i] <= '0;
        end
        if (cmd_q.op != MC_CLEAR) targets_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Result buffers
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (wiping) begin
      buffer_q <= '{default: '0};
    end else if (state_q == MS_RUN_WAIT && core_done_i && cmd_q.op != MC_MOD_LOAD) begin
      for (int unsigned k = 0; k < MaxWords; k++) begin
        if (full_array) begin
          buffer_q[k] <= core_result_i[k];
        end else if (k < HalfWords) begin
          buffer_q[copy_buffer_base+IndexW'(k)] <= core_result_i[k];
        end
      end
    end
  end

  assign done_o    = done_q;
  assign fault_o   = fault_q;
  assign idle_o    = (state_q == MS_IDLE);
  assign state_o   = state_q;
  assign state_n_o = state_n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar b = 0; b < NumBanks; b++) begin : g_read_check
    `PRI_ASSERT(MontReadLatency, !read_tag_q[b][ReadLat-1].valid || opmem_rsp_i[b].rvalid)
  end

  `PRI_ASSERT(MontDoneOrFault, !(done_q != '0 && fault_q.valid))

endmodule
