// =============================================================================
// pri_ecc_scalar.sv : blind port requests and ladder scalar word
// =============================================================================

module pri_ecc_scalar
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  logic              clk_i,
    // Assertions also read the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              clear_i,
    input  logic              start_i,
    input  uop_e              op_i,
    input  blind_req_t        req_i,
    output logic              busy_o,
    output word_t             read_word_o,
    input  bit_index_t        bit_index_i,
    input  logic              clamp_i,
    output logic              bit_o,
    output logic              blind_valid_o,
    input  logic              blind_ready_i,
    output blind_req_t        blind_req_o,
    input  blind_done_t       blind_done_i,
    output logic        [1:0] state_o,
    output logic        [1:0] state_d_o,
    output word_t             scalar_word_o,
    output word_t             scalar_word_d_o,
    output uop_e              op_o,
    output uop_e              op_d_o,
    output blind_req_t        req_d_o
);

  `include "pri_assert.svh"

  typedef enum logic [1:0] {
    SS_IDLE    = 2'd0,
    SS_REQUEST = 2'd1,
    SS_WAIT    = 2'd2
  } scalar_state_e;

  scalar_state_e state_q;
  scalar_state_e state_d;
  uop_e          op_q;
  uop_e          op_d;
  blind_req_t    req_q;
  blind_req_t    req_d;
  word_t         read_word_q;
  word_t         read_word_d;
  word_t         scalar_word_q;
  word_t         scalar_word_d;
  logic          returned;

  // ===========================================================================
  // Request sequence
  // ===========================================================================

  assign returned = (state_q == SS_WAIT) && blind_done_i.valid;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SS_IDLE: begin
        if (start_i) begin
          state_d = SS_REQUEST;
        end
      end
      SS_REQUEST: begin
        if (blind_ready_i) begin
          state_d = SS_WAIT;
        end
      end
      SS_WAIT: begin
        if (blind_done_i.valid) begin
          state_d = SS_IDLE;
        end
      end
      default: state_d = SS_IDLE;
    endcase
    if (clear_i) begin
      state_d = SS_IDLE;
    end
  end

  assign op_d  = (start_i && (state_q == SS_IDLE)) ? op_i : op_q;
  assign req_d = (start_i && (state_q == SS_IDLE)) ? req_i : req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SS_IDLE;
      op_q    <= UO_READ;
      req_q   <= '0;
    end else begin
      state_q <= state_d;
      op_q    <= op_d;
      req_q   <= req_d;
    end
  end

  assign blind_req_o   = req_q;
  assign blind_valid_o = (state_q == SS_REQUEST) && !clear_i;
  assign busy_o        = (state_q != SS_IDLE);

  // ===========================================================================
  // Read word and scalar word
  // ===========================================================================

  // Both hold key material, so they are cleared at the end of every job
  always_comb begin
    read_word_d   = read_word_q;
    scalar_word_d = scalar_word_q;
    if (returned && (op_q == UO_READ)) begin
      read_word_d = blind_done_i.data;
    end
    if (returned && (op_q == UO_BIT)) begin
      scalar_word_d = blind_done_i.data;
    end
    if (clear_i) begin
      read_word_d   = '0;
      scalar_word_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_word_q   <= '0;
      scalar_word_q <= '0;
    end else begin
      read_word_q   <= read_word_d;
      scalar_word_q <= scalar_word_d;
    end
  end

  assign read_word_o = read_word_q;

  // Clamping of an X25519 scalar: bit 254 set, bits 2 to 0 clear
  always_comb begin
    bit_o = scalar_word_q[bit_index_i[5:0]];
    if (clamp_i) begin
      if (bit_index_i == bit_index_t'(254)) begin
        bit_o = 1'b1;
      end else if (bit_index_i < bit_index_t'(3)) begin
        bit_o = 1'b0;
      end
    end
  end

  assign state_o         = state_q;
  assign state_d_o       = state_d;
  assign scalar_word_o   = scalar_word_q;
  assign scalar_word_d_o = scalar_word_d;
  assign op_o            = op_q;
  assign op_d_o          = op_d;
  assign req_d_o         = req_d;

  logic unused_index;
  assign unused_index = ^bit_index_i[BitIndexW-1:6];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(blind_handshake, blind_valid_o, blind_ready_i, blind_req_o, clk_i,
                        (rst_ni && !clear_i))
  `PRI_ASSERT(start_when_idle, start_i |-> state_q == SS_IDLE)
  `PRI_ASSERT(done_expected, blind_done_i.valid |-> state_q == SS_WAIT)
  `PRI_ASSERT(scalar_op, start_i |-> op_i inside {UO_BLIND, UO_READ, UO_BIT})

endmodule
