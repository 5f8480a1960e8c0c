// =============================================================================
// pri_key_slot.sv : one key slot with its zeroize engine
// =============================================================================

`include "pri_assert.svh"

module pri_key_slot
  import pri_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  trim_i,
    input  logic  [SlotAddrW-1:0] trim_from_i,
    input  logic                  load_write_i,
    input  logic  [SlotAddrW-1:0] load_addr_i,
    input  word_t                 load_data_i,
    input  logic                  read_i,
    input  logic  [SlotAddrW-1:0] read_addr_i,
    output logic  [      WordW:0] rdata_o,
    output logic                  busy_o
);

  localparam logic [SlotAddrW-1:0] LastWord = SlotAddrW'(SlotWords - 1);

  // ===========================================================================
  // Zeroize engine
  // ===========================================================================

  // The engine starts from word 0 after reset, so the reset sweep needs no
  // separate state. A trim clears the words above a shorter new key.
  logic                 busy_q;
  logic                 busy_d;
  logic [SlotAddrW-1:0] zero_addr_q;
  logic [SlotAddrW-1:0] zero_addr_d;
  logic                 zero_write;

  assign zero_write = busy_q && !load_write_i && !read_i;

  always_comb begin
    busy_d      = busy_q;
    zero_addr_d = zero_addr_q;

    if (zero_write) begin
      if (zero_addr_q == LastWord) begin
        busy_d = 1'b0;
      end else begin
        zero_addr_d = zero_addr_q + SlotAddrW'(1'b1);
      end
    end

    if (clear_i) begin
      busy_d      = 1'b1;
      zero_addr_d = '0;
    end else if (trim_i && (trim_from_i <= LastWord)) begin
      busy_d      = 1'b1;
      zero_addr_d = trim_from_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q      <= 1'b1;
      zero_addr_q <= '0;
    end else begin
      busy_q      <= busy_d;
      zero_addr_q <= zero_addr_d;
    end
  end

  assign busy_o = busy_q;

  // ===========================================================================
  // Port mux
  // ===========================================================================

  // Loads write first, then transfer reads, then the zeroize engine. A read
  // only meets the engine during a trim, which never touches the key words.
  logic                 ram_req;
  logic                 ram_write;
  logic [SlotAddrW-1:0] ram_addr;
  logic [      WordW:0] ram_wdata;

  always_comb begin
    ram_req   = load_write_i || read_i || busy_q;
    ram_write = load_write_i || !read_i;
    ram_addr  = zero_addr_q;
    ram_wdata = '0;
    if (load_write_i) begin
      ram_addr  = load_addr_i;
      ram_wdata = {^load_data_i, load_data_i};
    end else if (read_i) begin
      ram_addr = read_addr_i;
    end
  end

  pri_ram_1p #(
      .Depth(SlotWords),
      .Width(WordW + 1)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .write_i(ram_write),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(rdata_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The assertion macros sample rst_ni in disable iff, which Verilator counts
  // as a synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `PRI_ASSERT(write_in_range, load_write_i |-> (load_addr_i <= LastWord))
  `PRI_ASSERT(read_in_range, read_i |-> (read_addr_i <= LastWord))
  `PRI_ASSERT(no_write_during_clear, load_write_i |-> !busy_q)

endmodule
