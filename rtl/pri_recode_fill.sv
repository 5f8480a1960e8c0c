// =============================================================================
// pri_recode_fill.sv : copies pool words into a loading window
// =============================================================================

`include "pri_assert.svh"

module pri_recode_fill
  import pri_pkg::*;
  import pri_recode_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       fill_valid_i,
    output logic       fill_ready_o,
    input  fill_req_t  fill_i,
    output unit_done_t fill_done_o,
    input  logic       fill_cancel_i,

    input  logic  head_valid_i,
    input  word_t head_data_i,
    input  logic  head_fail_i,
    output logic  pop_o,

    output opmem_port_req_t opmem_req_o,
    input  opmem_port_gnt_t opmem_gnt_i,

    // Control state for the complement copy
    output logic [FillStateW-1:0] state_q_o,
    output logic [FillStateW-1:0] state_d_o
);

  typedef enum logic [0:0] {
    FILL_IDLE = 1'b0,
    FILL_COPY = 1'b1
  } fill_state_e;

  fill_state_e       state_q;
  fill_state_e       state_d;
  opmem_addr_t       dest_q;
  opmem_addr_t       dest_d;
  logic        [5:0] remain_q;
  logic        [5:0] remain_d;
  logic              health_q;
  logic              health_d;
  unit_done_t        done_q;
  unit_done_t        done_d;

  logic              write_valid;
  logic              granted;
  logic        [1:0] lane;

  // ===========================================================================
  // Write request
  // ===========================================================================

  // Writes stop in the cycle the cancel is seen, not one cycle later
  assign lane = dest_q[1:0];
  assign write_valid = (state_q == FILL_COPY) && (remain_q != '0) && head_valid_i && !fill_cancel_i;
  assign granted = write_valid && opmem_gnt_i[lane];
  assign pop_o = granted;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_lane
    localparam int unsigned Lane = bank;

    assign opmem_req_o[bank].valid   = write_valid && (lane == 2'(Lane));
    assign opmem_req_o[bank].write   = 1'b1;
    assign opmem_req_o[bank].addr    = dest_q;
    assign opmem_req_o[bank].wdata   = head_data_i;
    assign opmem_req_o[bank].wparity = 1'b0;
  end

  // ===========================================================================
  // Control
  // ===========================================================================

  assign fill_ready_o = (state_q == FILL_IDLE);

  always_comb begin
    state_d       = state_q;
    dest_d        = dest_q;
    remain_d      = remain_q;
    health_d      = health_q;
    done_d        = '0;
    done_d.status = ST_OK;

    case (state_q)
      FILL_IDLE: begin
        if (fill_valid_i) begin
          state_d  = FILL_COPY;
          dest_d   = fill_i.dest;
          remain_d = fill_i.count;
          health_d = 1'b0;
        end
      end
      FILL_COPY: begin
        if (fill_cancel_i) begin
          state_d       = FILL_IDLE;
          done_d.valid  = 1'b1;
          done_d.status = ST_ABORTED;
        end else if (remain_q == '0) begin
          state_d       = FILL_IDLE;
          done_d.valid  = 1'b1;
          done_d.status = health_q ? ST_ENTROPY : ST_OK;
        end else if (granted) begin
          dest_d   = dest_q + OpmemAddrW'(1'b1);
          remain_d = remain_q - 6'd1;
          health_d = health_q || head_fail_i;
        end
      end
      default: state_d = FILL_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= FILL_IDLE;
      dest_q   <= '0;
      remain_q <= '0;
      health_q <= 1'b0;
      done_q   <= '0;
    end else begin
      state_q  <= state_d;
      dest_q   <= dest_d;
      remain_q <= remain_d;
      health_q <= health_d;
      done_q   <= done_d;
    end
  end

  assign fill_done_o = done_q;
  assign state_q_o   = {state_q, health_q, remain_q};
  assign state_d_o   = {state_d, health_d, remain_d};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_HANDSHAKE(fill_request, fill_valid_i, fill_ready_o, fill_i)
  `PRI_ASSERT(fill_lane_matches_bank, write_valid |-> (opmem_req_o[lane].addr[1:0] == lane))

endmodule
