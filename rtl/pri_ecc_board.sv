// =============================================================================
// pri_ecc_board.sv : register scoreboard and sticky check flags
// =============================================================================

module pri_ecc_board
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  logic                               clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                               clear_i,
    input  logic                               start_i,
    input  owner_e             [          3:0] owner_map_i,
    input  uinstr_t                            instr_i,
    input  ecc_reg_t                           dest_i,
    input  ecc_reg_t                           src_a_i,
    input  ecc_reg_t                           src_b_i,
    input  logic                               exchange_i,
    input  logic                               renamed_i,
    input  logic                               instr_tag_i,
    input  logic                               step_tag_i,
    input  logic                               issue_mont_i,
    input  logic               [          1:0] issue_slot_i,
    input  logic                               issue_alu_i,
    input  logic                               issue_svc_i,
    input  logic               [          3:0] mont_done_i,
    input  logic                               mont_accept_i,
    input  logic               [          1:0] mont_accept_slot_i,
    input  logic               [          3:0] mont_place_busy_i,
    input  logic               [          3:0] mont_read_pending_i,
    input  mont_chain_status_t                 mont_chain_i,
    output logic                               chained_a_o,
    output logic                               chained_b_o,
    output chain_tag_t                         tag_a_o,
    output chain_tag_t                         tag_b_o,
    output chain_seq_t                         seq_o,
    input  malu_done_t                         malu_done_i,
    input  svc_done_t                          svc_done_i,
    output logic                               hazard_o,
    output logic                               stale_busy_o,
    output logic               [          3:0] slot_owned_o,
    output logic               [          3:0] slot_free_o,
    output logic               [          1:0] free_slot_o,
    output logic               [          3:0] slot_busy_o,
    output logic               [AluCountW-1:0] alu_count_o,
    output logic               [AluCountW-1:0] alu_count_d_o,
    output logic                               svc_busy_o,
    output logic                               svc_busy_d_o,
    output status_e                            svc_status_o,
    output logic                               zero_o,
    output logic                               less_o,
    output logic                               equal_o,
    output logic                               range_checked_o,
    output logic                               range_ok_o,
    output logic                               verify_checked_o,
    output logic                               verify_ok_o,
    output status_e                            release_status_o,
    output state_chk_t                         state_chk_o
);

  `include "pri_assert.svh"

  typedef struct packed {
    reg_mask_t reads;
    reg_mask_t writes;
    logic      flags;    // MA_CMP or MA_ZERO
    logic      zero_op;  // MA_ZERO
    check_e    check;
  } alu_entry_t;

  // Ladder pair registers X, X1, Y and Y1, one bit each
  localparam int unsigned PairRegs = 4;
  typedef logic [PairRegs-1:0] pair_mask_t;

  typedef struct packed {
    logic       live;
    logic       renamed;
    logic       tag;
    pair_mask_t reads;
    pair_mask_t writes;
  } pair_entry_t;

  localparam int unsigned PairEntries = SlotEntries + AluSlots + 1;

  localparam int unsigned AluPtrW = $clog2(AluSlots);
  typedef logic [AluPtrW-1:0] alu_ptr_t;

  // ===========================================================================
  // Operand masks
  // ===========================================================================

  reg_mask_t read_mask;
  reg_mask_t write_mask;
  reg_mask_t other_reads;
  reg_mask_t product_read_a;
  reg_mask_t product_read_b;
  logic      alu_flags;
  logic      chained_a;
  logic      chained_b;

  function automatic reg_mask_t onehot(ecc_reg_t index);
    if (index > RegLast) begin
      return '0;
    end
    return reg_mask_t'(1) << index;
  endfunction

  // Registers index to index + 3
  function automatic reg_mask_t four(ecc_reg_t index);
    return onehot(index) | onehot(index + 7'd1) | onehot(index + 7'd2) | onehot(index + 7'd3);
  endfunction

  // The masks are decoded from the raw operand fields. A renamed operand
  // exchanges X with X1 and Y with Y1, which only moves the pair bits of a
  // one-hot mask, so the decode does not wait for the ladder bit. A mask of
  // a register after the operand picks between the raw and the exchanged
  // index instead. exchange_i is high when the ladder bit renames the
  // instruction's pair operands.
  function automatic reg_mask_t exchanged(reg_mask_t mask);
    reg_mask_t result;
    result = mask;
    result[RegSwapLow+:PairRegs] = {
      mask[RegSwapLow+2], mask[RegSwapLow+3], mask[RegSwapLow], mask[RegSwapLow+1]
    };
    return result;
  endfunction

  reg_mask_t dest_mask;
  reg_mask_t src_a_mask;
  reg_mask_t src_b_mask;
  reg_mask_t src_c_mask;
  reg_mask_t dest_pair_mask;
  reg_mask_t svc_scratch_mask;

  always_comb begin
    dest_mask  = onehot(instr_i.dest);
    src_a_mask = onehot(instr_i.src_a);
    src_b_mask = onehot(instr_i.src_b);
    src_c_mask = onehot(instr_i.src_c);
    if (exchange_i) begin
      dest_mask  = exchanged(dest_mask);
      src_a_mask = exchanged(src_a_mask);
      src_b_mask = exchanged(src_b_mask);
      src_c_mask = exchanged(src_c_mask);
    end
    dest_pair_mask = dest_mask |
        ((exchange_i && pair_reg(instr_i.dest)) ? onehot((instr_i.dest ^ 7'd1) + 7'd1) :
         onehot(instr_i.dest + 7'd1));
    svc_scratch_mask = (exchange_i && pair_reg(instr_i.src_b)) ? four(instr_i.src_b ^ 7'd1) :
        four(instr_i.src_b);
  end


  // A product's sources are kept apart from the other reads, because the
  // chain decision that drops them comes late
  always_comb begin
    other_reads    = '0;
    write_mask     = '0;
    product_read_a = '0;
    product_read_b = '0;
    alu_flags      = 1'b0;
    unique case (instr_i.op)
      UO_MUL: begin
        product_read_a = src_a_mask;
        product_read_b = src_b_mask;
        write_mask     = dest_mask;
      end
      UO_MODL: begin
        other_reads = src_a_mask;
      end
      UO_ALU: begin
        unique case (instr_i.alu_op)
          MA_LOAD_MOD, MA_ZERO: other_reads = src_a_mask;
          MA_CMP:               other_reads = src_a_mask | src_b_mask;
          MA_ADD, MA_SUB, MA_SELECT: begin
            other_reads = src_a_mask | src_b_mask;
            write_mask  = dest_mask;
          end
          MA_ADD_SUB, MA_SUB_SUB: begin
            other_reads = src_a_mask | src_b_mask | src_c_mask;
            write_mask  = dest_mask;
          end
          MA_HALVE, MA_COPY: begin
            other_reads = src_a_mask;
            write_mask  = dest_mask;
          end
          MA_IMM:               write_mask = dest_mask;
          default: begin
            other_reads = '0;
            write_mask  = '0;
          end
        endcase
        alu_flags = (instr_i.alu_op == MA_CMP) || (instr_i.alu_op == MA_ZERO);
      end
      UO_BLIND: begin
        other_reads = src_a_mask | src_b_mask | src_c_mask | onehot(RegC);
        write_mask  = dest_pair_mask;
      end
      UO_READ, UO_BIT: begin
        other_reads = src_a_mask;
      end
      UO_VERIFY: begin
        if (verify_func_e'(instr_i.imm_index[2:0]) == VF_SCAN) begin
          other_reads = src_a_mask | src_b_mask;
        end
      end
      UO_SVC: begin
        other_reads = src_a_mask | (instr_i.modn ? (onehot(RegN) | onehot(RegOneN) | onehot(RegNm2))
                                    : (onehot(RegP) | onehot(RegOne) | onehot(RegPm2)));
        write_mask = dest_mask | svc_scratch_mask;
      end
      default: begin
        other_reads = '0;
        write_mask  = '0;
      end
    endcase
  end

  // A chained source is copied from its producer's store, so later writers
  // of its register need not wait for this product
  assign read_mask = other_reads | (chained_a ? '0 : product_read_a) |
      (chained_b ? '0 : product_read_b);

  // ===========================================================================
  // Busy registers
  // ===========================================================================

  // A register is busy from the issue of a command that reads or writes it
  // until that command's done pulse. The ALU returns dones in issue order,
  // so its entries form a queue. Each array slot holds its running command
  // and the one in its waiting place.
  logic                          svc_busy_q;
  logic                          svc_busy_d;
  reg_mask_t                     svc_reads_q;
  reg_mask_t                     svc_writes_q;
  alu_entry_t                    alu_entry_q   [   AluSlots];
  alu_ptr_t                      alu_head_q;
  alu_ptr_t                      alu_head_d;
  alu_ptr_t                      alu_tail_q;
  alu_ptr_t                      alu_tail_d;
  logic        [  AluCountW-1:0] alu_count_q;
  logic        [  AluCountW-1:0] alu_count_d;
  logic        [   AluSlots-1:0] alu_live_q;
  logic        [   AluSlots-1:0] alu_live_d;

  reg_mask_t                     busy_reads;
  reg_mask_t                     busy_writes;
  logic        [   AluSlots-1:0] alu_renamed_q;
  logic        [   AluSlots-1:0] alu_tag_q;
  logic                          svc_renamed_q;
  logic                          svc_tag_q;
  pair_entry_t                   pair_entry    [PairEntries];
  slot_entry_t [SlotEntries-1:0] slot_entry;
  logic        [ SlotTableW-1:0] slot_table;
  logic        [ SlotTableW-1:0] slot_table_d;

  pri_ecc_slots u_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (clear_i),
      .owner_map_i   (owner_map_i),
      .instr_i       (instr_i),
      .dest_i        (dest_i),
      .src_a_i       (src_a_i),
      .src_b_i       (src_b_i),
      .exchange_i    (exchange_i),
      .read_mask_i   (read_mask),
      .write_mask_i  (write_mask),
      .renamed_i     (renamed_i),
      .instr_tag_i   (instr_tag_i),
      .issue_i       (issue_mont_i),
      .issue_slot_i  (issue_slot_i),
      .accept_i      (mont_accept_i),
      .accept_slot_i (mont_accept_slot_i),
      .done_i        (mont_done_i),
      .place_busy_i  (mont_place_busy_i),
      .read_pending_i(mont_read_pending_i),
      .chain_i       (mont_chain_i),
      .entry_o       (slot_entry),
      .slot_owned_o  (slot_owned_o),
      .slot_busy_o   (slot_busy_o),
      .slot_free_o   (slot_free_o),
      .free_slot_o   (free_slot_o),
      .chained_a_o   (chained_a),
      .chained_b_o   (chained_b),
      .tag_a_o       (tag_a_o),
      .tag_b_o       (tag_b_o),
      .seq_o         (seq_o),
      .table_o       (slot_table),
      .table_d_o     (slot_table_d)
  );

  assign chained_a_o = chained_a;
  assign chained_b_o = chained_b;

  always_comb begin
    busy_reads  = '0;
    busy_writes = '0;
    for (int unsigned entry = 0; entry < SlotEntries; entry++) begin
      if (slot_entry[entry].live) begin
        busy_reads  = busy_reads | slot_entry[entry].reads;
        busy_writes = busy_writes | slot_entry[entry].writes;
      end
    end
    for (int unsigned entry = 0; entry < AluSlots; entry++) begin
      if (alu_live_q[entry]) begin
        busy_reads  = busy_reads | alu_entry_q[entry].reads;
        busy_writes = busy_writes | alu_entry_q[entry].writes;
      end
    end
    if (svc_busy_q) begin
      busy_reads  = busy_reads | svc_reads_q;
      busy_writes = busy_writes | svc_writes_q;
    end
  end

  // ===========================================================================
  // Pair hazards
  // ===========================================================================

  // Pair registers are compared by name only between renamed commands of
  // the same step, and between commands that are not renamed. Otherwise X
  // stands for X1 and Y for Y1, because the bits of two steps may differ.
  // Every hazard decision is then the same for both values of every bit.
  localparam reg_mask_t PairMask = reg_mask_t'({PairRegs{1'b1}}) << RegSwapLow;

  function automatic pair_mask_t merged(pair_mask_t mask);
    return {{2{mask[3] | mask[2]}}, {2{mask[1] | mask[0]}}};
  endfunction

  always_comb begin
    for (int unsigned entry = 0; entry < SlotEntries; entry++) begin
      pair_entry[entry] = '{
          live: slot_entry[entry].live,
          renamed: slot_entry[entry].renamed,
          tag: slot_entry[entry].step_tag,
          reads: slot_entry[entry].reads[RegSwapLow+:PairRegs],
          writes: slot_entry[entry].writes[RegSwapLow+:PairRegs]
      };
    end
    for (int unsigned entry = 0; entry < AluSlots; entry++) begin
      pair_entry[SlotEntries+entry] = '{
          live: alu_live_q[entry],
          renamed: alu_renamed_q[entry],
          tag: alu_tag_q[entry],
          reads: alu_entry_q[entry].reads[RegSwapLow+:PairRegs],
          writes: alu_entry_q[entry].writes[RegSwapLow+:PairRegs]
      };
    end
    pair_entry[PairEntries-1] = '{
        live: svc_busy_q,
        renamed: svc_renamed_q,
        tag: svc_tag_q,
        reads: svc_reads_q[RegSwapLow+:PairRegs],
        writes: svc_writes_q[RegSwapLow+:PairRegs]
    };
  end

  // Read hazards are found for the other reads and for each product source
  // on its own, and a chained source drops its own at the end. A mask
  // enters the hazard only through AND and OR, so this equals the hazard of
  // the full read mask.
  localparam int unsigned ReadParts = 3;

  reg_mask_t                 read_part    [ReadParts];
  logic      [ReadParts-1:0] read_hazard;
  logic                      write_hazard;

  assign read_part = '{other_reads, product_read_a, product_read_b};

  always_comb begin
    pair_mask_t new_reads;
    pair_mask_t new_writes;
    pair_mask_t old_reads;
    pair_mask_t old_writes;
    logic       merge;
    for (int unsigned part = 0; part < ReadParts; part++) begin
      read_hazard[part] = |(read_part[part] & busy_writes & ~PairMask);
    end
    write_hazard = |(write_mask & (busy_writes | busy_reads) & ~PairMask);
    stale_busy_o = 1'b0;
    for (int unsigned entry = 0; entry < PairEntries; entry++) begin
      merge = (pair_entry[entry].renamed != renamed_i) ||
          (renamed_i && (pair_entry[entry].tag != instr_tag_i));
      new_writes = write_mask[RegSwapLow+:PairRegs];
      old_reads = pair_entry[entry].reads;
      old_writes = pair_entry[entry].writes;
      if (merge) begin
        new_writes = merged(new_writes);
        old_reads  = merged(old_reads);
        old_writes = merged(old_writes);
      end
      if (pair_entry[entry].live && |(new_writes & (old_writes | old_reads))) begin
        write_hazard = 1'b1;
      end
      for (int unsigned part = 0; part < ReadParts; part++) begin
        new_reads = read_part[part][RegSwapLow+:PairRegs];
        if (merge) begin
          new_reads = merged(new_reads);
        end
        if (pair_entry[entry].live && |(new_reads & old_writes)) begin
          read_hazard[part] = 1'b1;
        end
      end
      if (pair_entry[entry].live && pair_entry[entry].renamed &&
          (pair_entry[entry].tag != step_tag_i)) begin
        stale_busy_o = 1'b1;
      end
    end
  end

  assign hazard_o = read_hazard[0] || (read_hazard[1] && !chained_a) ||
      (read_hazard[2] && !chained_b) || write_hazard;

  logic    zero_q;
  logic    less_q;
  logic    equal_q;
  logic    range_checked_q;
  logic    range_ok_q;
  logic    verify_checked_q;
  logic    curve_fail_q;
  logic    verify_fail_q;
  logic    retry_q;
  logic    zero_out_q;
  status_e svc_status_q;

  // ===========================================================================
  // Scoreboard update
  // ===========================================================================

  logic    alu_pop;

  assign alu_pop = malu_done_i.valid && (alu_count_q != '0);

  always_comb begin
    svc_busy_d  = (svc_busy_q && !svc_done_i.valid) || issue_svc_i;
    alu_head_d  = alu_head_q + alu_ptr_t'(alu_pop);
    alu_tail_d  = alu_tail_q + alu_ptr_t'(issue_alu_i);
    alu_count_d = alu_count_q + AluCountW'(issue_alu_i) - AluCountW'(alu_pop);
    alu_live_d  = alu_live_q;
    if (alu_pop) begin
      alu_live_d[alu_head_q] = 1'b0;
    end
    if (issue_alu_i) begin
      alu_live_d[alu_tail_q] = 1'b1;
    end
    if (clear_i) begin
      svc_busy_d  = 1'b0;
      alu_head_d  = '0;
      alu_tail_d  = '0;
      alu_count_d = '0;
      alu_live_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      svc_busy_q  <= 1'b0;
      alu_head_q  <= '0;
      alu_tail_q  <= '0;
      alu_count_q <= '0;
      alu_live_q  <= '0;
    end else begin
      svc_busy_q  <= svc_busy_d;
      alu_head_q  <= alu_head_d;
      alu_tail_q  <= alu_tail_d;
      alu_count_q <= alu_count_d;
      alu_live_q  <= alu_live_d;
    end
  end

  // Entries are reset so that their complement copy matches from reset on
  reg_mask_t                 svc_reads_d;
  reg_mask_t                 svc_writes_d;
  logic                      svc_renamed_d;
  logic                      svc_tag_d;
  alu_entry_t                alu_entry_d   [AluSlots];
  alu_entry_t                alu_issued;
  logic       [AluSlots-1:0] alu_renamed_d;
  logic       [AluSlots-1:0] alu_tag_d;

  assign alu_issued = '{
          reads: read_mask,
          writes: write_mask,
          flags: alu_flags,
          zero_op: (instr_i.alu_op == MA_ZERO),
          check: instr_i.check
      };

  always_comb begin
    svc_reads_d   = svc_reads_q;
    svc_writes_d  = svc_writes_q;
    svc_renamed_d = svc_renamed_q;
    svc_tag_d     = svc_tag_q;
    alu_entry_d   = alu_entry_q;
    alu_renamed_d = alu_renamed_q;
    alu_tag_d     = alu_tag_q;
    if (issue_svc_i) begin
      svc_reads_d   = read_mask;
      svc_writes_d  = write_mask;
      svc_renamed_d = renamed_i;
      svc_tag_d     = instr_tag_i;
    end
    if (issue_alu_i) begin
      alu_renamed_d[alu_tail_q] = renamed_i;
      alu_tag_d[alu_tail_q]     = instr_tag_i;
      alu_entry_d[alu_tail_q]   = alu_issued;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      svc_reads_q   <= '0;
      svc_writes_q  <= '0;
      svc_renamed_q <= 1'b0;
      svc_tag_q     <= 1'b0;
      alu_entry_q   <= '{default: alu_entry_t'(0)};
      alu_renamed_q <= '0;
      alu_tag_q     <= '0;
    end else begin
      svc_reads_q   <= svc_reads_d;
      svc_writes_q  <= svc_writes_d;
      svc_renamed_q <= svc_renamed_d;
      svc_tag_q     <= svc_tag_d;
      alu_entry_q   <= alu_entry_d;
      alu_renamed_q <= alu_renamed_d;
      alu_tag_q     <= alu_tag_d;
    end
  end

  // ===========================================================================
  // Flags and release checks
  // ===========================================================================

  logic   head_flags;
  logic   head_zero_op;
  check_e head_check;

  assign head_flags   = alu_entry_q[alu_head_q].flags;
  assign head_zero_op = alu_entry_q[alu_head_q].zero_op;
  assign head_check   = alu_entry_q[alu_head_q].check;

  // Check flags
  logic    zero_d;
  logic    less_d;
  logic    equal_d;
  logic    range_checked_d;
  logic    range_ok_d;
  logic    verify_checked_d;
  logic    curve_fail_d;
  logic    verify_fail_d;
  logic    retry_d;
  logic    zero_out_d;
  status_e svc_status_d;

  always_comb begin
    zero_d           = zero_q;
    less_d           = less_q;
    equal_d          = equal_q;
    range_checked_d  = range_checked_q;
    range_ok_d       = range_ok_q;
    verify_checked_d = verify_checked_q;
    curve_fail_d     = curve_fail_q;
    verify_fail_d    = verify_fail_q;
    retry_d          = retry_q;
    zero_out_d       = zero_out_q;
    svc_status_d     = svc_status_q;
    if (start_i) begin
      zero_d           = 1'b0;
      less_d           = 1'b0;
      equal_d          = 1'b0;
      range_checked_d  = 1'b0;
      range_ok_d       = 1'b1;
      verify_checked_d = 1'b0;
      curve_fail_d     = 1'b0;
      verify_fail_d    = 1'b0;
      retry_d          = 1'b0;
      zero_out_d       = 1'b0;
      svc_status_d     = ST_OK;
    end else begin
      if (svc_done_i.valid && svc_busy_q) begin
        svc_status_d = svc_done_i.status;
      end
      if (alu_pop) begin
        if (head_flags) begin
          zero_d  = malu_done_i.zero;
          less_d  = malu_done_i.less;
          equal_d = malu_done_i.equal;
        end
        unique case (head_check)
          CK_RANGE: begin
            range_checked_d = 1'b1;
            range_ok_d      = range_ok_q && malu_done_i.less;
          end
          CK_CURVE: begin
            verify_checked_d = 1'b1;
            if (head_zero_op ? malu_done_i.zero : !malu_done_i.equal) begin
              curve_fail_d = 1'b1;
            end
          end
          CK_VERIFY: begin
            verify_checked_d = 1'b1;
            if (!malu_done_i.equal) begin
              verify_fail_d = 1'b1;
            end
          end
          CK_RETRY: begin
            if (malu_done_i.zero) begin
              retry_d = 1'b1;
            end
          end
          CK_ZERO: begin
            if (malu_done_i.zero) begin
              zero_out_d = 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q           <= 1'b0;
      less_q           <= 1'b0;
      equal_q          <= 1'b0;
      range_checked_q  <= 1'b0;
      range_ok_q       <= 1'b0;
      verify_checked_q <= 1'b0;
      curve_fail_q     <= 1'b0;
      verify_fail_q    <= 1'b0;
      retry_q          <= 1'b0;
      zero_out_q       <= 1'b0;
      svc_status_q     <= ST_OK;
    end else begin
      zero_q           <= zero_d;
      less_q           <= less_d;
      equal_q          <= equal_d;
      range_checked_q  <= range_checked_d;
      range_ok_q       <= range_ok_d;
      verify_checked_q <= verify_checked_d;
      curve_fail_q     <= curve_fail_d;
      verify_fail_q    <= verify_fail_d;
      retry_q          <= retry_d;
      zero_out_q       <= zero_out_d;
      svc_status_q     <= svc_status_d;
    end
  end

  always_comb begin
    if (retry_q) begin
      release_status_o = StSignRetry;
    end else if (curve_fail_q) begin
      release_status_o = ST_CURVE_RECHECK;
    end else if (range_checked_q && !range_ok_q) begin
      release_status_o = ST_RESULT_RANGE;
    end else if (verify_fail_q) begin
      release_status_o = ST_VERIFY_FAIL;
    end else if (zero_out_q) begin
      release_status_o = ST_X25519_ZERO;
    end else begin
      release_status_o = instr_i.status;
    end
  end

  assign alu_count_o      = alu_count_q;
  assign alu_count_d_o    = alu_count_d;
  assign svc_busy_o       = svc_busy_q;
  assign svc_busy_d_o     = svc_busy_d;
  assign svc_status_o     = svc_status_q;
  assign zero_o           = zero_q;
  assign less_o           = less_q;
  assign equal_o          = equal_q;
  assign range_checked_o  = range_checked_q;
  assign range_ok_o       = range_ok_q;
  assign verify_checked_o = verify_checked_q;
  assign verify_ok_o      = !curve_fail_q && !verify_fail_q;

  logic unused_done;
  assign unused_done = ^{malu_done_i.odd, instr_i};

  // ===========================================================================
  // Complement copy of the slot table
  // ===========================================================================

  // The array slots and the ALU and service entries have a pair of their
  // own, apart from the engine's
  localparam int unsigned AluEntryW = 2 * MaskFoldW + 5;
  localparam int unsigned AluTableW = 2 * AluPtrW + 3 * AluSlots + AluSlots * AluEntryW +
      2 * MaskFoldW + 2;

  function automatic logic [AluEntryW-1:0] alu_entry_bits(alu_entry_t entry);
    return {
      mask_fold(entry.reads), mask_fold(entry.writes), entry.flags, entry.zero_op, entry.check
    };
  endfunction

  logic [AluTableW-1:0] alu_table;
  logic [AluTableW-1:0] alu_table_d;
  logic [AluEntryW-1:0] alu_bits_d  [AluSlots];

  // Masks are folded before the issue select
  always_comb begin
    for (int unsigned entry = 0; entry < AluSlots; entry++) begin
      alu_bits_d[entry] = (issue_alu_i && (alu_tail_q == alu_ptr_t'(entry))) ?
          alu_entry_bits(alu_issued) : alu_entry_bits(alu_entry_q[entry]);
    end
  end

  assign alu_table = {
    alu_head_q,
    alu_tail_q,
    alu_live_q,
    alu_renamed_q,
    alu_tag_q,
    alu_entry_bits(alu_entry_q[3]),
    alu_entry_bits(alu_entry_q[2]),
    alu_entry_bits(alu_entry_q[1]),
    alu_entry_bits(alu_entry_q[0]),
    mask_fold(svc_reads_q),
    mask_fold(svc_writes_q),
    svc_renamed_q,
    svc_tag_q
  };
  assign alu_table_d = {
    alu_head_d,
    alu_tail_d,
    alu_live_d,
    alu_renamed_d,
    alu_tag_d,
    alu_bits_d[3],
    alu_bits_d[2],
    alu_bits_d[1],
    alu_bits_d[0],
    (issue_svc_i ? mask_fold(read_mask) : mask_fold(svc_reads_q)),
    (issue_svc_i ? mask_fold(write_mask) : mask_fold(svc_writes_q)),
    svc_renamed_d,
    svc_tag_d
  };

  // Check flags, the sticky release checks among them
  localparam int unsigned FlagsW = 10 + $bits(status_e);

  logic [FlagsW-1:0] flags;
  logic [FlagsW-1:0] flags_d;

  assign flags = {
    zero_q,
    less_q,
    equal_q,
    range_checked_q,
    range_ok_q,
    verify_checked_q,
    curve_fail_q,
    verify_fail_q,
    retry_q,
    zero_out_q,
    svc_status_q
  };
  assign flags_d = {
    zero_d,
    less_d,
    equal_d,
    range_checked_d,
    range_ok_d,
    verify_checked_d,
    curve_fail_d,
    verify_fail_d,
    retry_d,
    zero_out_d,
    svc_status_d
  };

  pri_ecc_copy #(
      .Bits      (SlotTableW + AluTableW + FlagsW),
      .FoldStaged(1'b1)
  ) u_copy (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .value_i({slot_table, alu_table, flags}),
      .next_i ({slot_table_d, alu_table_d, flags_d}),
      .chk_o  (state_chk_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(alu_done_expected, malu_done_i.valid && !clear_i |-> alu_count_q != '0)
  `PRI_ASSERT(svc_done_expected, svc_done_i.valid && !clear_i |-> svc_busy_q)
  `PRI_ASSERT(alu_queue_count, $countones(alu_live_q) == int'(alu_count_q))
  `PRI_ASSERT(alu_queue_bound, alu_count_q <= AluCountW'(AluSlots))

endmodule
