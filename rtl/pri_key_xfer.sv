// =============================================================================
// pri_key_xfer.sv : key copy from a slot into operand memory
// =============================================================================

`include "pri_assert.svh"

module pri_key_xfer
  import pri_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            enable_i,
    input  logic                            xfer_valid_i,
    output logic                            xfer_ready_o,
    input  key_xfer_req_t                   xfer_i,
    output unit_done_t                      xfer_done_o,
    input  logic                            xfer_cancel_i,
    input  slot_info_t      [ NumSlots-1:0] slot_info_i,
    input  logic            [ NumSlots-1:0] slot_kill_i,
    output logic                            read_o,
    output slot_id_t                        read_slot_o,
    output logic            [SlotAddrW-1:0] read_addr_o,
    input  logic                            read_gnt_i,
    input  logic            [      WordW:0] read_data_i,
    output logic                            parity_clear_o,
    output opmem_port_req_t                 opmem_req_o,
    input  opmem_port_gnt_t                 opmem_gnt_i,
    output logic            [          1:0] state_o,
    output logic            [          1:0] state_n_o
);

  typedef enum logic [1:0] {
    XF_IDLE = 2'd0,
    XF_COPY = 2'd1,
    XF_DONE = 2'd2
  } xfer_state_e;

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrW = 2;
  localparam int unsigned CreditW = 3;
  localparam int unsigned ComponentW = 3;
  localparam int unsigned RsaComponents = 7;
  localparam int unsigned DhComponents = 2;

  // ===========================================================================
  // Component plan
  // ===========================================================================

  // RSA-CRT is p, q, dp, dq, qinv (sp words each), N (sn words) and e (one
  // word). DH is p then x (sn words each). Curve keys are one scalar.
  function automatic word_count_t component_words(key_type_e key_type, logic [ComponentW-1:0] index,
                                                  word_count_t prime_words,
                                                  word_count_t modulus_words, curve_e curve);
    word_count_t words;
    unique case (key_type)
      KEY_RSA_CRT: begin
        if (index == ComponentW'(RsaComponents - 1)) begin
          words = word_count_t'(1'b1);
        end else if (index == ComponentW'(RsaComponents - 2)) begin
          words = modulus_words;
        end else begin
          words = prime_words;
        end
      end
      KEY_DH:               words = modulus_words;
      KEY_ECC: begin
        unique case (curve)
          CURVE_P384:               words = word_count_t'(6);
          CURVE_P521:               words = word_count_t'(9);
          CURVE_P256, CURVE_X25519: words = word_count_t'(4);
        endcase
      end
      KEY_X25519, KEY_NONE: words = word_count_t'(4);
    endcase
    return words;
  endfunction

  function automatic logic [ComponentW-1:0] last_component(key_type_e key_type);
    logic [ComponentW-1:0] index;
    unique case (key_type)
      KEY_RSA_CRT:                   index = ComponentW'(RsaComponents - 1);
      KEY_DH:                        index = ComponentW'(DhComponents - 1);
      KEY_ECC, KEY_X25519, KEY_NONE: index = '0;
    endcase
    return index;
  endfunction

  // ===========================================================================
  // Control
  // ===========================================================================

  xfer_state_e                  state_q;
  xfer_state_e                  state_d;
  status_e                      status_q;
  status_e                      status_d;
  slot_id_t                     slot_q;
  key_type_e                    key_type_q;
  curve_e                       curve_q;
  word_count_t                  prime_words_q;
  word_count_t                  modulus_words_q;
  logic        [ComponentW-1:0] component_q;
  word_count_t                  word_index_q;
  opmem_addr_t                  component_base_q;
  logic        [ SlotAddrW-1:0] read_addr_q;
  logic                         reads_done_q;

  slot_info_t                   accept_info;
  size_bits_t                   accept_size;
  word_count_t                  length;
  logic                         last_word;
  logic        [ComponentW-1:0] final_component;
  logic                         kill;
  logic                         parity_bad;
  logic                         finish;
  logic                         pop;
  logic                         pop_last;
  logic        [   CreditW-1:0] in_flight;
  logic                         fifo_empty;
  logic                         p1_valid_q;
  logic                         p1_last_q;
  opmem_addr_t                  p1_dest_q;
  logic                         p2_valid_q;
  logic                         p2_last_q;
  opmem_addr_t                  p2_dest_q;
  logic        [       WordW:0] p2_data_q;
  logic                         copying;

  assign accept_info = slot_info_i[xfer_i.slot];
  assign accept_size = accept_info.size_bits;

  assign length = component_words(key_type_q, component_q, prime_words_q, modulus_words_q, curve_q);
  assign final_component = last_component(key_type_q);
  assign last_word = (component_q == final_component) &&
      (word_index_q == length - word_count_t'(1'b1));

  assign xfer_ready_o = enable_i && (state_q == XF_IDLE);
  assign read_o = (state_q == XF_COPY) && !reads_done_q && (in_flight < CreditW'(FifoDepth));
  assign read_slot_o = slot_q;
  assign read_addr_o = read_addr_q;

  assign kill = slot_kill_i[slot_q];
  assign parity_bad = p2_valid_q && (^p2_data_q);
  assign finish = kill || parity_bad || xfer_cancel_i || (pop && pop_last);
  assign parity_clear_o = (state_q == XF_COPY) && parity_bad && !kill;

  always_comb begin
    state_d  = state_q;
    status_d = status_q;
    case (state_q)
      XF_IDLE: begin
        if (xfer_valid_i && xfer_ready_o) begin
          if (!accept_info.loaded || slot_kill_i[xfer_i.slot]) begin
            state_d  = XF_DONE;
            status_d = ST_SLOT_EMPTY;
          end else begin
            state_d = XF_COPY;
          end
        end
      end
      XF_COPY: begin
        // A clear or reload in the cycle of the last write still fails the
        // copy, so ST_OK never reports a slot that has already changed. The
        // status of an end is taken in every cycle of the copy, and only the
        // state waits for the last write's grant. The status is read only
        // with the done pulse.
        if (kill) begin
          status_d = ST_SLOT_EMPTY;
        end else if (parity_bad) begin
          status_d = ST_KEY_PARITY;
        end else if (xfer_cancel_i) begin
          status_d = ST_ABORTED;
        end else begin
          status_d = ST_OK;
        end
        if (finish) state_d = XF_DONE;
      end
      XF_DONE: state_d = XF_IDLE;
      default: state_d = XF_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= XF_IDLE;
      status_q         <= ST_OK;
      slot_q           <= '0;
      key_type_q       <= KEY_NONE;
      curve_q          <= CURVE_P256;
      prime_words_q    <= '0;
      modulus_words_q  <= '0;
      component_q      <= '0;
      word_index_q     <= '0;
      component_base_q <= '0;
      read_addr_q      <= '0;
      reads_done_q     <= 1'b0;
    end else begin
      state_q  <= state_d;
      status_q <= status_d;

      // Plan
      if (state_q == XF_IDLE && xfer_valid_i && xfer_ready_o) begin
        slot_q <= xfer_i.slot;
        key_type_q <= accept_info.key_type;
        curve_q <= accept_info.curve;
        prime_words_q    <= word_count_t'(accept_size[SizeBitsW-1:7]) +
            word_count_t'(|accept_size[6:0]);
        modulus_words_q  <= word_count_t'(accept_size[SizeBitsW-1:6]) +
            word_count_t'(|accept_size[5:0]);
        component_q <= '0;
        word_index_q <= '0;
        component_base_q <= xfer_i.dest;
        read_addr_q <= '0;
        reads_done_q <= 1'b0;
      end

      // Read issue
      if (read_o && read_gnt_i) begin
        read_addr_q <= read_addr_q + SlotAddrW'(1'b1);
        if (last_word) begin
          reads_done_q <= 1'b1;
        end else if (word_index_q == length - word_count_t'(1'b1)) begin
          component_q      <= component_q + ComponentW'(1'b1);
          word_index_q     <= '0;
          component_base_q <= component_base_q + opmem_addr_t'(pad4(length));
        end else begin
          word_index_q <= word_index_q + word_count_t'(1'b1);
        end
      end
    end
  end

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  // Stage 1 is the SRAM cycle, stage 2 holds the registered slot word. Slot
  // words in flight are dropped when the copy ends and cleared in the cycle
  // after, which keeps the end of the copy off the wide clear nets.

  assign copying = (state_q == XF_COPY) && !finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_last_q  <= 1'b0;
      p1_dest_q  <= '0;
      p2_valid_q <= 1'b0;
      p2_last_q  <= 1'b0;
      p2_dest_q  <= '0;
    end else begin
      p1_valid_q <= copying && read_o && read_gnt_i;
      p1_last_q  <= last_word;
      p1_dest_q  <= component_base_q + opmem_addr_t'(word_index_q);
      p2_valid_q <= copying && p1_valid_q;
      p2_last_q  <= p1_last_q;
      p2_dest_q  <= p1_dest_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == XF_COPY) && p1_valid_q) begin
      p2_data_q <= read_data_i;
    end else begin
      p2_data_q <= '0;
    end
  end

  // ===========================================================================
  // Write queue
  // ===========================================================================

  // Credits cover the two read stages, so a granted read always finds room
  // when it reaches the queue. A word that arrives as the copy ends is still
  // pushed, which keeps the operand-memory grant off the enables of the
  // queue words. The queue is cleared in the next cycle and never written
  // out, because the state has left XF_COPY.
  word_t                       fifo_data_q  [FifoDepth];
  opmem_addr_t                 fifo_dest_q  [FifoDepth];
  logic        [FifoDepth-1:0] fifo_last_q;
  logic        [ FifoPtrW-1:0] fifo_head_q;
  logic        [ FifoPtrW-1:0] fifo_tail_q;
  logic        [  CreditW-1:0] fifo_count_q;
  logic                        push;
  opmem_addr_t                 head_dest;

  assign fifo_empty = (fifo_count_q == '0);
  assign head_dest  = fifo_dest_q[fifo_head_q];
  assign pop_last   = fifo_last_q[fifo_head_q];
  assign pop        = !fifo_empty && opmem_gnt_i[head_dest[1:0]];
  assign push       = (state_q == XF_COPY) && p2_valid_q;
  assign in_flight  = fifo_count_q + CreditW'(p1_valid_q) + CreditW'(p2_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
      fifo_last_q  <= '0;
      for (int unsigned i = 0; i < FifoDepth; i++) begin
        fifo_dest_q[i] <= '0;
      end
    end else if (state_q != XF_COPY) begin
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
      fifo_count_q <= '0;
      fifo_last_q  <= '0;
    end else begin
      if (push) begin
        fifo_dest_q[fifo_tail_q] <= p2_dest_q;
        fifo_last_q[fifo_tail_q] <= p2_last_q;
        fifo_tail_q              <= fifo_tail_q + FifoPtrW'(1'b1);
      end
      if (pop) begin
        fifo_head_q <= fifo_head_q + FifoPtrW'(1'b1);
      end
      fifo_count_q <= fifo_count_q + CreditW'(push) - CreditW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < FifoDepth; i++) begin
      if (state_q != XF_COPY) begin
        fifo_data_q[i] <= '0;
      end else if (push && (fifo_tail_q == FifoPtrW'(i))) begin
        fifo_data_q[i] <= p2_data_q[WordW-1:0];
      end
    end
  end

  // ===========================================================================
  // Operand-memory writes
  // ===========================================================================

  // A kill holds back the write of its own cycle. A reload header reaches
  // the kill one cycle after the port takes it, so no word is written after it.
  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      opmem_req_o[b].valid = (state_q == XF_COPY) && !fifo_empty && !kill &&
          (head_dest[1:0] == 2'(b));
      opmem_req_o[b].write = 1'b1;
      opmem_req_o[b].addr = head_dest;
      opmem_req_o[b].wdata = opmem_req_o[b].valid ? fifo_data_q[fifo_head_q] : '0;
      opmem_req_o[b].wparity = 1'b0;
    end
  end

  assign xfer_done_o.valid  = (state_q == XF_DONE);
  assign xfer_done_o.status = status_q;

  // ===========================================================================
  // State copy
  // ===========================================================================

  (* keep *) logic [1:0] state_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_n_q <= ~XF_IDLE;
    end else begin
      state_n_q <= ~state_d;
    end
  end

  assign state_o   = state_q;
  assign state_n_o = state_n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The assertion macros sample rst_ni in disable iff, which Verilator counts
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `PRI_ASSERT(no_overflow, !(push && !pop && fifo_count_q == CreditW'(FifoDepth)))
  logic [NumBanks-1:0] lane_valid;

  for (genvar b = 0; b < NumBanks; b++) begin : g_lane_valid
    assign lane_valid[b] = opmem_req_o[b].valid;
  end

  `PRI_ASSERT(writes_only_when_copying, |lane_valid |-> (state_q == XF_COPY))
  `PRI_ASSERT(one_lane_at_a_time, $onehot0(lane_valid))
  `PRI_ASSERT(done_is_a_pulse, xfer_done_o.valid |=> !xfer_done_o.valid)

endmodule
