// =============================================================================
// pri_mont_half_sums.sv : running sum files with write bypass
// =============================================================================

`include "pri_assert.svh"

module pri_mont_half_sums #(
    parameter  int unsigned Width   = 68,
    parameter  int unsigned Groups  = 2,
    parameter  int unsigned Entries = 36,
    parameter  int unsigned Ports   = 3,
    localparam int unsigned EntryW  = $clog2(Entries)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wipe_i,
    input  logic              write_valid_i[Groups][Ports],
    input  logic [EntryW-1:0] write_entry_i[Groups][Ports],
    input  logic [ Width-1:0] write_data_i [Groups][Ports],
    input  logic [EntryW-1:0] read_entry_i [Groups][Ports],
    // entry read a cycle after its address, with the writes of that cycle
    output logic [ Width-1:0] old_o        [Groups][Ports]
);

  // ===========================================================================
  // Files
  // ===========================================================================

  logic [Width-1:0] read_data[Groups][Ports];

  for (genvar g = 0; g < Groups; g++) begin : g_sum
    logic [EntryW-1:0] pair_entry_unused;
    logic [ Width-1:0] pair_data_unused  [2];

    assign pair_entry_unused = '0;

    pri_mont_half_file #(
        .Width     (Width),
        .Entries   (Entries),
        .WritePorts(Ports),
        .ReadPorts (Ports)
    ) u_file (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .wipe_i       (wipe_i),
        .write_valid_i(write_valid_i[g]),
        .write_entry_i(write_entry_i[g]),
        .write_data_i (write_data_i[g]),
        .read_entry_i (read_entry_i[g]),
        .read_data_o  (read_data[g]),
        .pair_entry_i (pair_entry_unused),
        .pair_data_o  (pair_data_unused)
    );
  end

  // ===========================================================================
  // Bypass
  // ===========================================================================

  // Writes of this cycle and of the last one go around the files, so a row
  // can take columns that retire in the cycle of its own terms.
  logic              write_valid_q[Groups][Ports];
  logic [EntryW-1:0] write_entry_q[Groups][Ports];
  logic [ Width-1:0] write_data_q [Groups][Ports];
  logic [EntryW-1:0] read_entry_q [Groups][Ports];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= '{default: '0};
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        for (int unsigned w = 0; w < Ports; w++) begin
          write_valid_q[g][w] <= !wipe_i && write_valid_i[g][w];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      write_entry_q <= '{default: '0};
      write_data_q  <= '{default: '0};
      read_entry_q  <= '{default: '0};
    end else begin
      write_entry_q <= write_entry_i;
      write_data_q  <= write_data_i;
      read_entry_q  <= read_entry_i;
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        old_o[g][p] = read_data[g][p];
        for (int unsigned w = 0; w < Ports; w++) begin
          if (write_valid_q[g][w] && write_entry_q[g][w] == read_entry_q[g][p]) begin
            old_o[g][p] = write_data_q[g][w];
          end
        end
        for (int unsigned w = 0; w < Ports; w++) begin
          if (write_valid_i[g][w] && write_entry_i[g][w] == read_entry_q[g][p]) begin
            old_o[g][p] = write_data_i[g][w];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Two ports never write one entry in a cycle
  for (genvar g = 0; g < Groups; g++) begin : g_check
    for (genvar w = 1; w < Ports; w++) begin : g_port
      for (genvar v = 0; v < w; v++) begin : g_other
        `PRI_ASSERT(SumsOneWriter,
                    wipe_i || !(write_valid_i[g][w] && write_valid_i[g][v]) ||
                    write_entry_i[g][w] != write_entry_i[g][v])
      end
    end
  end

endmodule
