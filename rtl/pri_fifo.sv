// =============================================================================
// pri_fifo.sv : synchronous FIFO in flops
// =============================================================================

`include "pri_assert.svh"

module pri_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              push_i,
    input  logic [ Width-1:0] data_i,
    input  logic              pop_i,
    output logic [ Width-1:0] data_o,
    output logic              empty_o,
    output logic              full_o,
    output logic [CountW-1:0] count_o
);

  logic [ Width-1:0] storage_q   [Depth];
  logic [  PtrW-1:0] read_ptr_q;
  logic [  PtrW-1:0] read_ptr_d;
  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] write_ptr_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              empty_q;
  logic              push;
  logic              pop;

  assign push    = push_i && !full_o;
  assign pop     = pop_i && !empty_o;
  assign data_o  = storage_q[read_ptr_q];
  assign empty_o = empty_q;
  assign full_o  = (count_q == CountW'(Depth));
  assign count_o = count_q;

  function automatic logic [PtrW-1:0] advance(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_comb begin
    read_ptr_d  = read_ptr_q;
    write_ptr_d = write_ptr_q;
    count_d     = count_q;
    if (clear_i) begin
      read_ptr_d  = '0;
      write_ptr_d = '0;
      count_d     = '0;
    end else begin
      if (push) write_ptr_d = advance(write_ptr_q);
      if (pop) read_ptr_d = advance(read_ptr_q);
      if (push && !pop) count_d = count_q + 1'b1;
      else if (pop && !push) count_d = count_q - 1'b1;
    end
  end

  // Empty has a register of its own, because users select their output by
  // it and a compare of the count would add two levels to that select
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
      empty_q     <= 1'b1;
    end else begin
      read_ptr_q  <= read_ptr_d;
      write_ptr_q <= write_ptr_d;
      count_q     <= count_d;
      empty_q     <= (count_d == '0);
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    if (push && !clear_i) storage_q[write_ptr_q] <= data_i;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(no_push_when_full, !(push_i && full_o && !clear_i))
  `PRI_ASSERT(no_pop_when_empty, !(pop_i && empty_o && !clear_i))
  `PRI_ASSERT(count_in_range, count_q <= CountW'(Depth))
  `PRI_ASSERT(empty_is_count, empty_q == (count_q == '0))

endmodule
