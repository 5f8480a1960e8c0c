// =============================================================================
// malu_read_miter.sv : release and revised ALU read stage side by side
// =============================================================================

// Both stages take the same inputs, and every output is compared from the
// first cycle after a reset. The arrays of entries and addresses are passed
// flat, in the same order to both.
module malu_read_miter
  import pri_pkg::*;
  import pri_malu_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    halt_i,
    input malu_cmd_t                               cmd_i,
    input logic [NumEntries*$bits(malu_cmd_t)-1:0] entry_cmd_i,
    input logic [  NumEntries*$bits(decode_t)-1:0] entry_decode_i,
    input tag_t                                    ahead_i,
    input logic                                    direct_i,
    input logic                                    launch_i,
    input logic                                    launch_entry_i,
    input logic                                    start_i,
    input logic                                    waiting_i,
    input logic                                    next_entry_i,
    input logic                                    alloc_i,
    input opmem_port_gnt_t                         opmem_gnt_i,
    input logic                                    pop_i
);

  localparam int unsigned AddrBits = NumBanks * $bits(opmem_addr_t);

  lanes_t                  gold_request;
  lanes_t                  gate_request;
  logic   [AddrBits-1:0]   gold_addr;
  logic   [AddrBits-1:0]   gate_addr;
  tag_t                    gold_tag;
  tag_t                    gate_tag;
  credit_t                 gold_claimed;
  credit_t                 gate_claimed;
  logic                    gold_busy;
  logic                    gate_busy;
  logic                    gold_busy_next;
  logic                    gate_busy_next;
  logic                    gold_finish;
  logic                    gate_finish;
  logic                    gold_entry;
  logic                    gate_entry;
  logic   [ReadStateW-1:0] gold_state;
  logic   [ReadStateW-1:0] gate_state;
  logic   [ReadStateW-1:0] gold_state_next;
  logic   [ReadStateW-1:0] gate_state_next;

  malu_read_gold u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .halt_i        (halt_i),
      .cmd_i         (cmd_i),
      .entry_cmd_i   (entry_cmd_i),
      .entry_decode_i(entry_decode_i),
      .ahead_i       (ahead_i),
      .direct_i      (direct_i),
      .launch_i      (launch_i),
      .launch_entry_i(launch_entry_i),
      .start_i       (start_i),
      .waiting_i     (waiting_i),
      .next_entry_i  (next_entry_i),
      .alloc_i       (alloc_i),
      .opmem_gnt_i   (opmem_gnt_i),
      .pop_i         (pop_i),
      .request_o     (gold_request),
      .addr_o        (gold_addr),
      .tag_o         (gold_tag),
      .claimed_o     (gold_claimed),
      .busy_o        (gold_busy),
      .busy_next_o   (gold_busy_next),
      .finish_o      (gold_finish),
      .entry_o       (gold_entry),
      .state_o       (gold_state),
      .state_next_o  (gold_state_next)
  );

  malu_read_gate u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .halt_i        (halt_i),
      .cmd_i         (cmd_i),
      .entry_cmd_i   (entry_cmd_i),
      .entry_decode_i(entry_decode_i),
      .ahead_i       (ahead_i),
      .direct_i      (direct_i),
      .launch_i      (launch_i),
      .launch_entry_i(launch_entry_i),
      .start_i       (start_i),
      .waiting_i     (waiting_i),
      .next_entry_i  (next_entry_i),
      .alloc_i       (alloc_i),
      .opmem_gnt_i   (opmem_gnt_i),
      .pop_i         (pop_i),
      .request_o     (gate_request),
      .addr_o        (gate_addr),
      .tag_o         (gate_tag),
      .claimed_o     (gate_claimed),
      .busy_o        (gate_busy),
      .busy_next_o   (gate_busy_next),
      .finish_o      (gate_finish),
      .entry_o       (gate_entry),
      .state_o       (gate_state),
      .state_next_o  (gate_state_next)
  );

  logic reset_seen;

  initial reset_seen = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_seen <= 1'b1;
  end

  always_comb begin
    if (reset_seen && rst_ni) begin
      assert (gold_request == gate_request);
      assert (gold_addr == gate_addr);
      assert (gold_tag == gate_tag);
      assert (gold_claimed == gate_claimed);
      assert (gold_busy == gate_busy);
      assert (gold_busy_next == gate_busy_next);
      assert (gold_finish == gate_finish);
      assert (gold_entry == gate_entry);
      assert (gold_state == gate_state);
      assert (gold_state_next == gate_state_next);
    end
  end

endmodule
