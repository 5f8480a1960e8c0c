// =============================================================================
// pri_ring_fetch.sv : descriptor prefetch for one ring
// =============================================================================

`include "pri_assert.svh"

module pri_ring_fetch
  import pri_pkg::*;
  import pri_ring_pkg::*;
#(
    parameter ring_id_t Ring = '0
) (
    input logic clk_i,
    // Assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic        [63:0] sq_base_i,
    input logic        [ 3:0] size_log2_i,
    input logic               enable_i,
    input ring_index_t        sq_tail_i,
    input logic               stopped_i,
    input logic               abort_i,
    input logic               reset_index_i,
    input ring_index_t        sq_head_i,
    input logic               engine_ready_i,

    // DK_DESC command
    output logic     req_valid_o,
    output dma_cmd_t req_o,
    input  logic     grant_i,

    // Beats and response, already routed to this ring
    input logic            beat_valid_i,
    input logic    [  1:0] beat_i,
    input logic    [127:0] beat_data_i,
    input logic            rsp_valid_i,
    input status_e         rsp_status_i,

    // Head of the prefetch buffer
    input  logic        pop_i,
    output logic        head_valid_o,
    output ring_entry_t head_o,
    output logic        busy_o
);

  fetch_state_e state_d, state_q;
  ring_index_t fetch_index_d, fetch_index_q;
  ring_index_t        inflight_index_q;
  ring_index_t        mask;
  logic        [63:0] addr_q;
  logic discard_d, discard_q;
  logic arrived_d, arrived_q;
  status_e     arrived_status_q;
  descriptor_t desc_q;

  ring_entry_t [PrefetchDepth-1:0] entry_d, entry_q;
  logic [1:0] count_d, count_q;

  logic              flush;
  logic              room;
  logic              fetch_go;
  logic              push;
  ring_entry_t       push_entry;
  status_e           check_status;
  logic        [5:0] check_need;

  // Descriptor address
  // The index adds into bits 17:6. A carry out of them is added to the upper
  // bits in FS_REQUEST, one half a cycle, while the request is held back, so
  // no long carry chain starts at the register inputs.
  localparam int unsigned UpperLsb = RingIndexW + 6;
  localparam int unsigned HalfW = (64 - UpperLsb) / 2;
  localparam int unsigned HighLsb = UpperLsb + HalfW;

  logic [RingIndexW:0] desc_low;
  logic                carry_q;
  logic                carry_high_q;

  assign desc_low = {1'b0, sq_base_i[RingIndexW+5:6]} + {1'b0, inflight_index_q};

  assign mask     = ring_index_t'((1 << size_log2_i) - 1);
  assign flush    = !enable_i || stopped_i || abort_i || reset_index_i;
  assign room     = (32'(count_q) + 32'(arrived_q)) < PrefetchDepth;
  assign fetch_go = !flush && engine_ready_i && room && (fetch_index_q != sq_tail_i);

  // ===========================================================================
  // Fetch sequence
  // ===========================================================================

  always_comb begin
    state_d       = state_q;
    fetch_index_d = fetch_index_q;
    discard_d     = discard_q;
    arrived_d     = 1'b0;

    case (state_q)
      FS_IDLE: if (fetch_go) state_d = FS_ADDR;
      FS_ADDR: state_d = flush ? FS_IDLE : FS_REQUEST;
      FS_REQUEST: begin
        if (grant_i) begin
          state_d       = FS_WAIT;
          discard_d     = flush;
          fetch_index_d = (fetch_index_q + 1'b1) & mask;
        end else if (flush) begin
          state_d = FS_IDLE;
        end
      end
      FS_WAIT: begin
        if (flush) discard_d = 1'b1;
        if (rsp_valid_i) begin
          state_d   = FS_IDLE;
          discard_d = 1'b0;
          arrived_d = !discard_q && !flush;
        end
      end
      default: state_d = FS_IDLE;
    endcase

    if (flush) fetch_index_d = reset_index_i ? '0 : sq_head_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= FS_IDLE;
      fetch_index_q    <= '0;
      inflight_index_q <= '0;
      addr_q           <= '0;
      carry_q          <= 1'b0;
      carry_high_q     <= 1'b0;
      discard_q        <= 1'b0;
      arrived_q        <= 1'b0;
      arrived_status_q <= ST_OK;
    end else begin
      state_q       <= state_d;
      fetch_index_q <= fetch_index_d;
      discard_q     <= discard_d;
      arrived_q     <= arrived_d && !flush;
      if (state_q == FS_IDLE) begin
        inflight_index_q <= fetch_index_q;
      end
      if (state_q == FS_ADDR) begin
        addr_q       <= {sq_base_i[63:UpperLsb], desc_low[RingIndexW-1:0], sq_base_i[5:0]};
        carry_q      <= desc_low[RingIndexW];
        carry_high_q <= 1'b0;
      end
      if (state_q == FS_REQUEST && carry_q) begin
        {carry_high_q, addr_q[HighLsb-1:UpperLsb]} <= {1'b0, addr_q[HighLsb-1:UpperLsb]} + 1'b1;
        carry_q                                    <= 1'b0;
      end
      if (state_q == FS_REQUEST && carry_high_q) begin
        addr_q[63:HighLsb] <= addr_q[63:HighLsb] + 1'b1;
        carry_high_q       <= 1'b0;
      end
      if (rsp_valid_i) begin
        arrived_status_q <= rsp_status_i;
      end
    end
  end

  // Descriptor bytes, beat 0 lowest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= '0;
    end else if (beat_valid_i && (state_q == FS_WAIT)) begin
      case (beat_i)
        2'd0:    desc_q[127:0] <= beat_data_i;
        2'd1:    desc_q[255:128] <= beat_data_i;
        2'd2:    desc_q[383:256] <= beat_data_i;
        default: desc_q[511:384] <= beat_data_i;
      endcase
    end
  end

  always_comb begin
    req_o            = '0;
    req_o.kind       = DK_DESC;
    req_o.ring       = Ring;
    req_o.host_addr  = addr_q;
    req_o.byte_len   = DescBytes;
    req_o.field_bits = '0;
  end

  // The request does not wait on a flush, to keep the control inputs off
  // the arbiter. A read granted in the cycle of a flush is discarded.
  assign req_valid_o = (state_q == FS_REQUEST) && !carry_q && !carry_high_q;
  assign busy_o      = (state_q == FS_WAIT) || arrived_q;

  // ===========================================================================
  // Static checks and prefetch buffer
  // ===========================================================================

  pri_ring_validate u_validate (
      .desc_i  (desc_q),
      .status_o(check_status),
      .need_o  (check_need)
  );

  always_comb begin
    push_entry             = '0;
    push_entry.index       = inflight_index_q;
    push_entry.opcode      = desc_q.opcode;
    push_entry.slot        = desc_q.slot;
    push_entry.curve       = desc_q.curve;
    push_entry.size_bits   = desc_q.size_bits;
    push_entry.in0_addr    = desc_q.in0_addr;
    push_entry.in0_len     = desc_q.in0_len;
    push_entry.in1_addr    = desc_q.in1_addr;
    push_entry.in1_len     = desc_q.in1_len;
    push_entry.in2_addr    = desc_q.in2_addr;
    push_entry.in2_len     = desc_q.in2_len;
    push_entry.result_addr = desc_q.result_addr;
    if (arrived_status_q != ST_OK) begin
      push_entry.status = ST_AXI_READ;
      push_entry.need   = '0;
    end else begin
      push_entry.status = check_status;
      push_entry.need   = check_need;
      push_entry.tag    = desc_q.tag;
    end
  end

  assign push = arrived_q && !flush;

  always_comb begin
    entry_d = entry_q;
    count_d = count_q;
    if (pop_i) begin
      entry_d[0] = entry_q[1];
      count_d    = count_d - 1'b1;
    end
    if (push) begin
      entry_d[count_d[0]] = push_entry;
      count_d             = count_d + 1'b1;
    end
    if (flush) count_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      count_q <= '0;
    end else begin
      entry_q <= entry_d;
      count_q <= count_d;
    end
  end

  assign head_valid_o = (count_q != '0);
  assign head_o       = entry_q[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(pop_needs_entry, pop_i |-> head_valid_o)
  `PRI_ASSERT(count_bound, count_q <= 2'(PrefetchDepth))
  `PRI_ASSERT(no_push_when_full, push |-> (count_q < 2'(PrefetchDepth)) || pop_i)
  `PRI_ASSERT(beat_only_when_waiting, beat_valid_i |-> state_q == FS_WAIT)
  `PRI_ASSERT(rsp_only_when_waiting, rsp_valid_i |-> state_q == FS_WAIT)
  `PRI_ASSERT(grant_needs_request, grant_i |-> req_valid_o)

endmodule
