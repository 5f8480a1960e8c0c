// =============================================================================
// pri_key.sv : key store, load port and slot control
// =============================================================================

`include "pri_assert.svh"

module pri_key
  import pri_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           key_valid_i,
    output logic                           key_ready_o,
    input  logic            [   WordW-1:0] key_data_i,
    input  logic            [ SlotIdW-1:0] key_slot_i,
    input  logic                           key_last_i,
    input  logic            [NumSlots-1:0] slot_clear_i,
    output slot_info_t      [NumSlots-1:0] slot_info_o,
    output logic                           load_error_o,
    input  logic                           xfer_valid_i,
    output logic                           xfer_ready_o,
    input  key_xfer_req_t                  xfer_i,
    output unit_done_t                     xfer_done_o,
    input  logic                           xfer_cancel_i,
    output opmem_port_req_t                opmem_req_o,
    input  opmem_port_gnt_t                opmem_gnt_i,
    input  opmem_port_rsp_t                opmem_rsp_i,
    output logic                           sweep_done_o,
    output state_chk_t                     state_chk_o
);

  typedef enum logic {
    LD_HEADER = 1'b0,
    LD_DATA   = 1'b1
  } load_state_e;

  typedef logic [SlotAddrW-1:0] slot_addr_t;

  localparam size_bits_t ModulusBitsMin = 13'd1024;
  localparam size_bits_t ModulusBitsMax = 13'd4096;

  // ===========================================================================
  // Header check
  // ===========================================================================

  function automatic logic [7:0] expected_words(logic [7:0] key_type, size_bits_t size_bits,
                                                logic [3:0] curve);
    logic [7:0] modulus_words;
    logic [7:0] prime_words;
    modulus_words = 8'(size_bits[SizeBitsW-1:6]) + 8'(|size_bits[5:0]);
    prime_words   = 8'(size_bits[SizeBitsW-1:7]) + 8'(|size_bits[6:0]);
    case (key_type_e'(key_type))
      KEY_RSA_CRT: return (prime_words << 2) + prime_words + modulus_words + 8'd1;
      KEY_DH:      return modulus_words << 1;
      KEY_ECC: begin
        case (curve_e'(curve))
          CURVE_P256:   return 8'd4;
          CURVE_P384:   return 8'd6;
          CURVE_P521:   return 8'd9;
          CURVE_X25519: return 8'd0;
          default:      return 8'd0;
        endcase
      end
      KEY_X25519:  return 8'd4;
      KEY_NONE:    return 8'd0;
      default:     return 8'd0;
    endcase
  endfunction

  function automatic logic header_valid(key_header_t beat);
    logic reserved_clear;
    logic modulus_in_range;
    logic shape;
    reserved_clear = (beat.reserved40 == '0) && (beat.reserved28 == '0) && (beat.reserved21 == '0);
    modulus_in_range = (beat.size_bits >= ModulusBitsMin) &&
        (beat.size_bits <= ModulusBitsMax) && (beat.curve == '0);
    case (key_type_e'(beat.key_type))
      KEY_RSA_CRT, KEY_DH: shape = modulus_in_range;
      KEY_ECC:             shape = (beat.size_bits == '0) && (beat.curve <= 4'(CURVE_P521));
      KEY_X25519:          shape = (beat.size_bits == '0) && (beat.curve == 4'(CURVE_X25519));
      KEY_NONE:            shape = 1'b0;
      default:             shape = 1'b0;
    endcase
    return reserved_clear && shape && (beat.words == expected_words(
        beat.key_type, beat.size_bits, beat.curve
    ));
  endfunction

  // ===========================================================================
  // Load port
  // ===========================================================================

  logic                       beat_valid_q;
  logic                       beat_valid_d;
  word_t                      beat_data_q;
  slot_id_t                   beat_slot_q;
  logic                       beat_last_q;
  logic                       beat_take;
  logic        [NumSlots-1:0] clear_q;
  key_header_t                header;
  load_state_e                load_state_q;
  load_state_e                load_state_d;
  slot_id_t                   load_slot_q;
  logic                       load_ok_q;
  logic                       load_abort_q;
  logic        [         7:0] load_words_q;
  logic        [         7:0] load_count_q;
  key_type_e                  load_type_q;
  size_bits_t                 load_size_q;
  curve_e                     load_curve_q;
  logic                       sweep_done_q;
  logic        [NumSlots-1:0] slot_busy;
  logic                       header_beat;
  logic                       data_beat;
  logic                       load_end;
  logic                       load_good;
  logic        [NumSlots-1:0] header_hit;
  logic        [NumSlots-1:0] parity_clear;
  logic        [NumSlots-1:0] loaded_q;
  logic        [NumSlots-1:0] loaded_d;
  logic        [NumSlots-1:0] clear;
  logic        [NumSlots-1:0] trim;
  logic                       load_write;
  slot_id_t                   end_slot;
  logic                       load_error_q;

  // Port register
  // Beats are registered before they are decoded, so a load runs one cycle
  // behind the port. Clears are delayed by the same cycle for the load
  // decisions, which keeps the outcome of a clear during a load as it is at
  // the port, while the slot itself empties at once.
  assign key_ready_o  = sweep_done_q && (!beat_valid_q || beat_take);
  assign beat_valid_d = key_ready_o ? key_valid_i : beat_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_data_q  <= '0;
      beat_slot_q  <= '0;
      beat_last_q  <= 1'b0;
      clear_q      <= '0;
    end else begin
      clear_q      <= slot_clear_i | parity_clear;
      beat_valid_q <= beat_valid_d;
      if (key_valid_i && key_ready_o) begin
        beat_data_q <= key_data_i;
        beat_slot_q <= key_slot_i;
        beat_last_q <= key_last_i;
      end
    end
  end

  // Decode
  // Data beats that write wait while the target slot is still being
  // zeroized. Beats of a rejected or cancelled load, and beats past the
  // header's count, are only drained.
  assign header = key_header_t'(beat_data_q);
  assign beat_take = beat_valid_q && ((load_state_q == LD_HEADER) || !load_ok_q || load_abort_q ||
                                      (load_count_q >= load_words_q) || !slot_busy[load_slot_q]);
  assign header_beat = beat_take && (load_state_q == LD_HEADER);
  assign data_beat = beat_take && (load_state_q == LD_DATA);
  assign load_end = beat_take && beat_last_q;

  assign load_good = data_beat && load_ok_q && !load_abort_q && !clear_q[load_slot_q] &&
      (load_count_q + 8'd1 == load_words_q);

  assign end_slot = (load_state_q == LD_HEADER) ? beat_slot_q : load_slot_q;

  assign load_write = data_beat && load_ok_q && !load_abort_q && (load_count_q < load_words_q);

  always_comb begin
    header_hit = '0;
    if (header_beat) begin
      header_hit[beat_slot_q] = 1'b1;
    end
  end

  always_comb begin
    load_state_d = load_state_q;
    if (header_beat && !beat_last_q) begin
      load_state_d = LD_DATA;
    end else if (load_end) begin
      load_state_d = LD_HEADER;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_state_q <= LD_HEADER;
      load_slot_q  <= '0;
      load_ok_q    <= 1'b0;
      load_abort_q <= 1'b0;
      load_words_q <= '0;
      load_count_q <= '0;
      load_type_q  <= KEY_NONE;
      load_size_q  <= '0;
      load_curve_q <= CURVE_P256;
      load_error_q <= 1'b0;
    end else begin
      load_state_q <= load_state_d;
      load_error_q <= load_end && !load_good;

      if (header_beat) begin
        load_slot_q  <= beat_slot_q;
        load_ok_q    <= header_valid(header);
        load_abort_q <= 1'b0;
        load_words_q <= header.words;
        load_count_q <= '0;
        load_type_q  <= key_type_e'(header.key_type);
        load_size_q  <= header.size_bits;
        load_curve_q <= curve_e'(header.curve);
      end else if (data_beat && (load_count_q != '1)) begin
        load_count_q <= load_count_q + 8'd1;
      end

      if (load_state_q == LD_DATA && clear_q[load_slot_q]) begin
        load_abort_q <= 1'b1;
      end
    end
  end

  assign load_error_o = load_error_q;

  // ===========================================================================
  // Slot state
  // ===========================================================================

  slot_info_t [NumSlots-1:0] slot_info_q;

  always_comb begin
    loaded_d = loaded_q;
    clear    = slot_clear_i | parity_clear;
    trim     = '0;

    if (load_end && !load_good) begin
      clear[end_slot] = 1'b1;
    end
    if (load_good) begin
      loaded_d[load_slot_q] = 1'b1;
      trim[load_slot_q]     = 1'b1;
    end
    loaded_d &= ~(clear | header_hit);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q    <= '0;
      slot_info_q <= '0;
    end else begin
      loaded_q <= loaded_d;
      for (int unsigned k = 0; k < NumSlots; k++) begin
        if (!loaded_d[k]) begin
          slot_info_q[k] <= '0;
        end else if (load_good && load_slot_q == slot_id_t'(k)) begin
          slot_info_q[k].loaded    <= 1'b1;
          slot_info_q[k].key_type  <= load_type_q;
          slot_info_q[k].size_bits <= load_size_q;
          slot_info_q[k].curve     <= load_curve_q;
        end
      end
    end
  end

  assign slot_info_o = slot_info_q;

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic                               xfer_read;
  slot_id_t                           xfer_read_slot;
  slot_addr_t                         xfer_read_addr;
  logic                               xfer_read_gnt;
  logic       [NumSlots-1:0][WordW:0] slot_rdata;

  for (genvar k = 0; k < NumSlots; k++) begin : g_slot
    pri_key_slot u_slot (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear[k]),
        .trim_i      (trim[k]),
        .trim_from_i (slot_addr_t'(load_words_q)),
        .load_write_i(load_write && (load_slot_q == slot_id_t'(k))),
        .load_addr_i (slot_addr_t'(load_count_q)),
        .load_data_i (beat_data_q),
        .read_i      (xfer_read && (xfer_read_slot == slot_id_t'(k))),
        .read_addr_i (xfer_read_addr),
        .rdata_o     (slot_rdata[k]),
        .busy_o      (slot_busy[k])
    );
  end

  // A load write takes the slot's port ahead of a transfer read
  assign xfer_read_gnt = xfer_read && !(load_write && load_slot_q == xfer_read_slot);

  // Reset sweep
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
    end else if (slot_busy == '0) begin
      sweep_done_q <= 1'b1;
    end
  end

  assign sweep_done_o = sweep_done_q;

  // ===========================================================================
  // Transfer
  // ===========================================================================

  logic [1:0] xfer_state;
  logic [1:0] xfer_state_n;
  logic       parity_hit;

  pri_key_xfer u_xfer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (sweep_done_q),
      .xfer_valid_i  (xfer_valid_i),
      .xfer_ready_o  (xfer_ready_o),
      .xfer_i        (xfer_i),
      .xfer_done_o   (xfer_done_o),
      .xfer_cancel_i (xfer_cancel_i),
      .slot_info_i   (slot_info_q),
      .slot_kill_i   (slot_clear_i | header_hit),
      .read_o        (xfer_read),
      .read_slot_o   (xfer_read_slot),
      .read_addr_o   (xfer_read_addr),
      .read_gnt_i    (xfer_read_gnt),
      .read_data_i   (slot_rdata[xfer_read_slot]),
      .parity_clear_o(parity_hit),
      .opmem_req_o   (opmem_req_o),
      .opmem_gnt_i   (opmem_gnt_i),
      .state_o       (xfer_state),
      .state_n_o     (xfer_state_n)
  );

  always_comb begin
    parity_clear                 = '0;
    parity_clear[xfer_read_slot] = parity_hit;
  end

  // ===========================================================================
  // State copy
  // ===========================================================================

  localparam int unsigned ChkUsedW = NumSlots + 5;

  (* keep *)logic [NumSlots-1:0] loaded_n_q;
  (* keep *)logic                load_state_n_q;
  (* keep *)logic                sweep_done_n_q;
  (* keep *)logic                beat_valid_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_n_q     <= '1;
      load_state_n_q <= ~LD_HEADER;
      sweep_done_n_q <= 1'b1;
      beat_valid_n_q <= 1'b1;
    end else begin
      loaded_n_q     <= ~loaded_d;
      load_state_n_q <= ~load_state_d;
      sweep_done_n_q <= ~(sweep_done_q || (slot_busy == '0));
      beat_valid_n_q <= ~beat_valid_d;
    end
  end

  assign state_chk_o.value = {
    {(StateChkW - ChkUsedW) {1'b0}}, beat_valid_q, sweep_done_q, load_state_q, xfer_state, loaded_q
  };
  assign state_chk_o.value_n = {
    {(StateChkW - ChkUsedW) {1'b1}},
    beat_valid_n_q,
    sweep_done_n_q,
    load_state_n_q,
    xfer_state_n,
    loaded_n_q
  };

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The assertion macros sample rst_ni in disable iff, which Verilator counts
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `PRI_ASSERT_HANDSHAKE(key_port, key_valid_i, key_ready_o, {key_data_i, key_slot_i, key_last_i})
  `PRI_ASSERT_HANDSHAKE(xfer_port, xfer_valid_i, xfer_ready_o, xfer_i)
  `PRI_ASSERT(no_ready_in_sweep, !sweep_done_q |-> !key_ready_o && !xfer_ready_o)
  `PRI_ASSERT(sweep_done_stays, sweep_done_q |=> sweep_done_q)
  `PRI_ASSERT(state_copy_matches, state_chk_o.value == ~state_chk_o.value_n)

  // Load errors
  // Rejected loads can end in consecutive cycles, so the error pulses can
  // touch. Each pulse follows the final beat of exactly one load, which left
  // its slot empty, and a load whose data beats differ in number from the
  // header's words raises its pulse. The beats are counted here apart from
  // load_count_q, up to 256, which is more than any header asks for.
`ifndef PRI_NO_ASSERT
  logic [8:0] beats_q;
  logic [7:0] words_q;
  logic [8:0] end_beats;
  logic [7:0] end_words;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
      words_q <= '0;
    end else if (header_beat) begin
      beats_q <= '0;
      words_q <= header.words;
    end else if (data_beat && !beats_q[8]) begin
      beats_q <= beats_q + 9'd1;
    end
  end

  assign end_beats = (load_state_q == LD_HEADER) ? 9'd0 : (beats_q + 9'(!beats_q[8]));
  assign end_words = (load_state_q == LD_HEADER) ? header.words : words_q;
`endif

  `PRI_ASSERT(load_error_after_end, load_error_o |-> $past(load_end) && !loaded_q[$past(end_slot)])
  `PRI_ASSERT(load_error_on_beat_count,
              (load_end && (end_beats != {1'b0, end_words})) |=> load_error_o)

  // The key store never reads operand memory
  logic [NumBanks-1:0] read_response;

  for (genvar b = 0; b < NumBanks; b++) begin : g_no_read
    assign read_response[b] = opmem_rsp_i[b].rvalid;
  end

  `PRI_ASSERT(no_read_response, read_response == '0)

endmodule
