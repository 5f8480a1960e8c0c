// =============================================================================
// tb_pri_key_wipe.sv : key-copy wipe check, bound into pri_key_xfer
// =============================================================================

module tb_pri_key_wipe
  import pri_pkg::*;
#(
    parameter int unsigned FifoDepth = 4
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            done_i,
    input logic            kill_i,
    input logic            last_word_i,
    input word_t           fifo_data_i[FifoDepth],
    input logic  [WordW:0] p2_data_i
);

  // Cycles after the done pulse by which the queue and the read stage must be
  // zero. The copy clears them in the cycle after the one in which it ends.
  localparam int WipeLag = 1;

  int unsigned ends;
  int unsigned kill_on_last;
  int unsigned errors;
  int          since_done = -1;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      since_done = -1;
    end else begin
      if (kill_i && last_word_i) kill_on_last++;
      if (done_i) since_done = 0;
      else if (since_done >= 0) since_done++;
      if (since_done == WipeLag) begin
        since_done = -1;
        ends++;
        if (p2_data_i != '0) begin
          errors++;
          if (errors <= 5) $display("  wipe error at %0t: read stage holds a word", $time);
        end
        for (int i = 0; i < FifoDepth; i++) begin
          if (fifo_data_i[i] != '0) begin
            errors++;
            if (errors <= 5)
              $display("  wipe error at %0t: queue entry %0d holds a word", $time, i);
          end
        end
      end
    end
  end

  // A clear while the copy's last word waits in the queue must have been
  // seen, or the check did not cover the case it was written for
  final begin
    if (errors != 0) begin
      $display("FAIL key_xfer_wipe: %0d key words left after a copy ended", errors);
    end else if (ends == 0 || kill_on_last == 0) begin
      $display("FAIL key_xfer_wipe: %0d copy ends, %0d with a clear on the last word", ends,
               kill_on_last);
    end else begin
      $display("PASS key_xfer_wipe (%0d copy ends, %0d with a clear on the last word)", ends,
               kill_on_last);
    end
  end

endmodule

bind pri_key_xfer tb_pri_key_wipe #(
    .FifoDepth(FifoDepth)
) u_wipe (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .done_i     (xfer_done_o.valid),
    .kill_i     (kill),
    .last_word_i(!fifo_empty && pop_last),
    .fifo_data_i(fifo_data_q),
    .p2_data_i  (p2_data_q)
);
