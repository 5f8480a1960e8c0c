// =============================================================================
// pri_ring_load.sv : operand, key, constant and random-word loads
// =============================================================================

`include "pri_assert.svh"

module pri_ring_load
  import pri_pkg::*;
  import pri_ring_pkg::*;
  import pri_ecc_pkg::*;
#(
    parameter logic Window = 1'b0
) (
    input logic clk_i,
    // Assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Job state
    input logic                         clear_i,
    input logic                         prepare_i,
    input logic                         load_i,
    input logic                         drain_i,
    input ring_id_t                     ring_i,
    // The load reads the addresses, lengths, slot and curve of the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input ring_entry_t                  entry_i,
    input op_info_t                     info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input size_bits_t                   bits_i,
    input word_count_t                  words_i,
    input logic        [PoolLevelW-1:0] pool_level_i,

    // DMA
    output logic        cmd_valid_o,
    output dma_cmd_t    cmd_o,
    input  logic        cmd_grant_i,
    input  logic        operand_rsp_i,
    input  status_e     rsp_status_i,
    input  field_bits_t rsp_bits_i,
    input  logic        dma_busy_i,

    // Key transfer
    output logic          key_valid_o,
    input  logic          key_ready_i,
    output key_xfer_req_t key_o,
    input  unit_done_t    key_done_i,
    output logic          key_cancel_o,

    // Random-word fill
    output logic       fill_valid_o,
    input  logic       fill_ready_i,
    output fill_req_t  fill_o,
    input  unit_done_t fill_done_i,
    output logic       fill_cancel_o,

    // Curve constants
    output logic       const_valid_o,
    input  logic       const_ready_i,
    output const_req_t const_o,
    input  unit_done_t const_done_i,
    output logic       const_cancel_o,

    output logic              complete_o,
    output logic              drained_o,
    output status_e           status_o,
    output field_bits_t [2:0] in_bits_o
);

  // Parts in read order: in0 (two for a pair), in1, in2 (two for a pair).
  // A curve part k goes to window register k.
  localparam int unsigned NumParts = 5;

  typedef logic [2:0] part_t;

  function automatic logic [1:0] input_of(part_t part);
    unique case (part)
      3'd0, 3'd1: return 2'd0;
      3'd2:       return 2'd1;
      default:    return 2'd2;
    endcase
  endfunction

  // ===========================================================================
  // Part geometry
  // ===========================================================================

  curve_e                curve;
  logic   [NumParts-1:0] parts;
  logic   [    LenW-1:0] half_len;
  logic   [    LenW-1:0] field_len;

  assign curve = curve_e'(entry_i.curve);
  assign parts = {
    info_i.inputs[2] && info_i.pairs[2],
    info_i.inputs[2],
    info_i.inputs[1],
    info_i.inputs[0] && info_i.pairs[0],
    info_i.inputs[0]
  };
  assign half_len = LenW'(pair_octets(curve));
  assign field_len = LenW'(curve_octets(curve));

  // The second half of each pair and the digest length are taken during
  // validation, so no adder or compare sits in the command path. Validation
  // takes two cycles, and the pair addresses add their low words in the first
  // and carry into their high words in the second.
  logic [    63:0] in0_high_q;
  logic [    63:0] in2_high_q;
  logic            in0_carry_q;
  logic            in2_carry_q;
  logic            prepare_q;
  logic [LenW-1:0] digest_len_q;
  logic [LenW-1:0] digest_len;

  assign digest_len = info_i.digests[1] ? entry_i.in1_len : entry_i.in0_len;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepare_q <= 1'b0;
    end else begin
      prepare_q <= prepare_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in0_high_q   <= '0;
      in2_high_q   <= '0;
      in0_carry_q  <= 1'b0;
      in2_carry_q  <= 1'b0;
      digest_len_q <= '0;
    end else if (prepare_i) begin
      digest_len_q <= (digest_len > field_len) ? field_len : digest_len;
      if (!prepare_q) begin
        {in0_carry_q, in0_high_q[31:0]} <= 33'(entry_i.in0_addr[31:0]) + 33'(half_len);
        {in2_carry_q, in2_high_q[31:0]} <= 33'(entry_i.in2_addr[31:0]) + 33'(half_len);
      end else begin
        in0_high_q[63:32] <= entry_i.in0_addr[63:32] + 32'(in0_carry_q);
        in2_high_q[63:32] <= entry_i.in2_addr[63:32] + 32'(in2_carry_q);
      end
    end
  end

  // ===========================================================================
  // Operand reads
  // ===========================================================================

  logic        [NumParts-1:0] issued_q;
  logic        [NumParts-1:0] done_q;
  status_e     [NumParts-1:0] part_status_q;
  field_bits_t [         2:0] in_bits_q;
  logic        [NumParts-1:0] todo;
  logic        [NumParts-1:0] pending;
  part_t                      next_part;
  part_t                      answer_part;

  assign todo    = parts & ~issued_q;
  assign pending = issued_q & ~done_q;

  always_comb begin
    next_part   = 3'd4;
    answer_part = 3'd4;
    for (int k = NumParts - 1; k >= 0; k--) begin
      if (todo[k]) next_part = part_t'(k);
      if (pending[k]) answer_part = part_t'(k);
    end
  end

  always_comb begin
    cmd_o             = '0;
    cmd_o.kind        = DK_OPERAND;
    cmd_o.window      = Window;
    cmd_o.ring        = ring_i;
    cmd_o.field_bits  = field_bits_t'(bits_i);
    cmd_o.field_words = 8'(words_i);
    cmd_o.opmem_addr  = region_base(Window, 32'(next_part), words_i);

    unique case (next_part)
      3'd0: begin
        cmd_o.host_addr = entry_i.in0_addr;
        cmd_o.byte_len  = entry_i.in0_len;
      end
      3'd1: begin
        cmd_o.host_addr = in0_high_q;
        cmd_o.byte_len  = entry_i.in0_len;
      end
      3'd2: begin
        cmd_o.host_addr = entry_i.in1_addr;
        cmd_o.byte_len  = entry_i.in1_len;
      end
      3'd3: begin
        cmd_o.host_addr = entry_i.in2_addr;
        cmd_o.byte_len  = entry_i.in2_len;
      end
      default: begin
        cmd_o.host_addr = in2_high_q;
        cmd_o.byte_len  = entry_i.in2_len;
      end
    endcase

    if (info_i.uses_curve) begin
      if (info_i.pairs[input_of(next_part)]) begin
        cmd_o.byte_len   = half_len;
        cmd_o.field_bits = (next_part >= 3'd3) ? curve_n_bits(curve) : curve_p_bits(curve);
      end else if (info_i.digests[input_of(next_part)]) begin
        cmd_o.byte_len   = digest_len_q;
        cmd_o.field_bits = field_bits_t'({field_len, 3'b000});
      end else begin
        cmd_o.field_bits = field_bits_t'(8 * MaxCurveScalar);
      end
    end else begin
      // Public regions: in0 to RG_N, in1 to RG_A, in2 to RG_B
      cmd_o.opmem_addr = region_base(Window, 32'(input_of(next_part)), words_i);
      // Twice the field for MOD_RED x
      if ((next_part == 3'd2) && info_i.double_in1) begin
        cmd_o.field_bits  = {bits_i, 1'b0};
        cmd_o.field_words = {words_i, 1'b0};
      end
    end
  end

  assign cmd_valid_o = load_i && (todo != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q      <= '0;
      done_q        <= '0;
      part_status_q <= '{default: ST_OK};
      in_bits_q     <= '0;
    end else if (clear_i) begin
      issued_q      <= '0;
      done_q        <= '0;
      part_status_q <= '{default: ST_OK};
      in_bits_q     <= '0;
    end else begin
      if (cmd_valid_o && cmd_grant_i) issued_q[next_part] <= 1'b1;
      if (operand_rsp_i) begin
        done_q[answer_part]        <= 1'b1;
        part_status_q[answer_part] <= rsp_status_i;
        // The first value of a pair gives the input's length
        if ((answer_part != 3'd1) && (answer_part != 3'd4)) begin
          in_bits_q[input_of(answer_part)] <= rsp_bits_i;
        end
      end
    end
  end

  assign in_bits_o = in_bits_q;

  // ===========================================================================
  // Key, fill and constant requests
  // ===========================================================================

  // The key's window address depends only on the descriptor, so it is
  // registered during validation, off the request to the key store
  opmem_addr_t key_dest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) key_dest_q <= '0;
    else if (prepare_i) key_dest_q <= {Window, key_offset(entry_i.opcode, bits_i)};
  end

  // Each request is raised in the load stage. One that is still waiting for
  // ready when the job drains is kept up, accepted and then cancelled.
  logic    key_need;
  logic    fill_need;
  logic    const_need;
  logic    key_raised_q;
  logic    key_accepted_q;
  logic    key_finished_q;
  status_e key_status_q;
  logic    fill_raised_q;
  logic    fill_accepted_q;
  logic    fill_finished_q;
  status_e fill_status_q;
  logic    const_raised_q;
  logic    const_accepted_q;
  logic    const_finished_q;
  status_e const_status_q;
  logic    key_outstanding;
  logic    fill_outstanding;
  logic    const_outstanding;

  assign key_need = info_i.uses_slot;
  assign fill_need = (entry_i.need != '0);
  assign const_need = info_i.uses_curve;
  assign key_outstanding = key_raised_q || (key_accepted_q && !key_finished_q);
  assign fill_outstanding = fill_raised_q || (fill_accepted_q && !fill_finished_q);
  assign const_outstanding = const_raised_q || (const_accepted_q && !const_finished_q);

  assign key_valid_o = (load_i && key_need && !key_accepted_q) || (drain_i && key_raised_q);
  assign key_o.slot = entry_i.slot;
  assign key_o.dest = key_dest_q;
  assign key_cancel_o = drain_i && key_outstanding;

  // The pool has a single consumer, so the level cannot drop while valid
  // is held.
  assign fill_valid_o = (load_i && fill_need && !fill_accepted_q &&
                         (entry_i.need <= pool_level_i)) || (drain_i && fill_raised_q);
  assign fill_o.dest = {Window, FillOffset};
  assign fill_o.count = entry_i.need;
  assign fill_cancel_o = drain_i && fill_outstanding;

  assign const_valid_o = (load_i && const_need && !const_accepted_q) || (drain_i && const_raised_q);
  assign const_o.curve = curve;
  assign const_o.dest = region_base(Window, CurveConstReg, words_i);
  assign const_cancel_o = drain_i && const_outstanding;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_raised_q     <= 1'b0;
      key_accepted_q   <= 1'b0;
      key_finished_q   <= 1'b0;
      key_status_q     <= ST_OK;
      fill_raised_q    <= 1'b0;
      fill_accepted_q  <= 1'b0;
      fill_finished_q  <= 1'b0;
      fill_status_q    <= ST_OK;
      const_raised_q   <= 1'b0;
      const_accepted_q <= 1'b0;
      const_finished_q <= 1'b0;
      const_status_q   <= ST_OK;
    end else if (clear_i) begin
      key_raised_q     <= 1'b0;
      key_accepted_q   <= 1'b0;
      key_finished_q   <= 1'b0;
      key_status_q     <= ST_OK;
      fill_raised_q    <= 1'b0;
      fill_accepted_q  <= 1'b0;
      fill_finished_q  <= 1'b0;
      fill_status_q    <= ST_OK;
      const_raised_q   <= 1'b0;
      const_accepted_q <= 1'b0;
      const_finished_q <= 1'b0;
      const_status_q   <= ST_OK;
    end else begin
      key_raised_q <= key_valid_o && !key_ready_i;
      if (key_valid_o && key_ready_i) key_accepted_q <= 1'b1;
      if (key_done_i.valid) begin
        key_finished_q <= 1'b1;
        key_status_q   <= key_done_i.status;
      end

      fill_raised_q <= fill_valid_o && !fill_ready_i;
      if (fill_valid_o && fill_ready_i) fill_accepted_q <= 1'b1;
      if (fill_done_i.valid) begin
        fill_finished_q <= 1'b1;
        fill_status_q   <= fill_done_i.status;
      end

      const_raised_q <= const_valid_o && !const_ready_i;
      if (const_valid_o && const_ready_i) const_accepted_q <= 1'b1;
      if (const_done_i.valid) begin
        const_finished_q <= 1'b1;
        const_status_q   <= const_done_i.status;
      end
    end
  end

  // ===========================================================================
  // Load outcome
  // ===========================================================================

  assign complete_o = (todo == '0) && (pending == '0) && (!key_need || key_finished_q) &&
                      (!fill_need || fill_finished_q) && (!const_need || const_finished_q);
  assign drained_o = (pending == '0) && !dma_busy_i && !key_outstanding && !fill_outstanding &&
                     !const_outstanding;

  // First failing input, then key, then fill. A read error of either half of
  // a pair outranks a value that is too long in the other half.
  status_e [2:0] input_status;

  always_comb begin
    for (int i = 0; i < 3; i++) input_status[i] = ST_OK;
    for (int k = NumParts - 1; k >= 0; k--) begin
      if (parts[k] && (part_status_q[k] != ST_OK) && (input_status[input_of(
              part_t'(k)
          )] != ST_AXI_READ)) begin
        input_status[input_of(part_t'(k))] = part_status_q[k];
      end
    end

    status_o = ST_OK;
    if (const_need && (const_status_q != ST_OK)) status_o = const_status_q;
    if (fill_need && (fill_status_q != ST_OK)) status_o = fill_status_q;
    if (key_need && (key_status_q != ST_OK)) status_o = key_status_q;
    for (int i = 2; i >= 0; i--) begin
      if (input_status[i] != ST_OK) status_o = input_status[i];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(operand_rsp_expected, operand_rsp_i |-> (pending != '0))
  `PRI_ASSERT(key_done_expected, key_done_i.valid |-> key_accepted_q && !key_finished_q)
  `PRI_ASSERT(fill_done_expected, fill_done_i.valid |-> fill_accepted_q && !fill_finished_q)
  `PRI_ASSERT(const_done_expected, const_done_i.valid |-> const_accepted_q && !const_finished_q)
  `PRI_ASSERT(fill_only_with_words,
              (fill_valid_o && !fill_raised_q) |-> entry_i.need <= pool_level_i)
  `PRI_ASSERT(parts_in_pairs, parts[1] |-> parts[0])
  `PRI_ASSERT(
      in0_high_current,
      cmd_valid_o && (next_part == 3'd1) |-> (in0_high_q == entry_i.in0_addr + 64'(half_len)))
  `PRI_ASSERT(
      in2_high_current,
      cmd_valid_o && (next_part == 3'd4) |-> (in2_high_q == entry_i.in2_addr + 64'(half_len)))

endmodule
