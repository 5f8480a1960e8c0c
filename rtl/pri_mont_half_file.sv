// =============================================================================
// pri_mont_half_file.sv : group register file with registered reads
// =============================================================================

`include "pri_assert.svh"

module pri_mont_half_file #(
    parameter  int unsigned Width      = 64,
    parameter  int unsigned Entries    = 32,
    parameter  int unsigned WritePorts = 2,
    parameter  int unsigned ReadPorts  = 1,
    localparam int unsigned EntryW     = $clog2(Entries)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wipe_i,
    input  logic              write_valid_i[WritePorts],
    input  logic [EntryW-1:0] write_entry_i[WritePorts],
    input  logic [ Width-1:0] write_data_i [WritePorts],
    input  logic [EntryW-1:0] read_entry_i [ ReadPorts],
    output logic [ Width-1:0] read_data_o  [ ReadPorts],
    // two neighbouring entries, the first one even
    input  logic [EntryW-1:0] pair_entry_i,
    output logic [ Width-1:0] pair_data_o  [         2]
);

  logic [Width-1:0] entry_q[Entries];

  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      entry_q <= '{default: '0};
    end else begin
      for (int unsigned port = 0; port < WritePorts; port++) begin
        if (write_valid_i[port] && 32'(write_entry_i[port]) < Entries) begin
          entry_q[write_entry_i[port]] <= write_data_i[port];
        end
      end
    end
  end

  // ===========================================================================
  // Registered reads
  // ===========================================================================

  logic [Width-1:0] read_q[ReadPorts];
  logic [Width-1:0] pair_q[        2];

  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      read_q <= '{default: '0};
      pair_q <= '{default: '0};
    end else begin
      for (int unsigned port = 0; port < ReadPorts; port++) begin
        read_q[port] <= (32'(read_entry_i[port]) < Entries) ? entry_q[read_entry_i[port]] : '0;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        pair_q[k] <= (32'(pair_entry_i) + k < Entries) ? entry_q[EntryW'(32'(pair_entry_i)+k)] : '0;
      end
    end
  end

  assign read_data_o = read_q;
  assign pair_data_o = pair_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar port = 0; port < WritePorts; port++) begin : g_write_check
    `PRI_ASSERT(FileWriteInRange, !write_valid_i[port] || 32'(write_entry_i[port]) < Entries)
    for (genvar other = port + 1; other < WritePorts; other++) begin : g_pair
      `PRI_ASSERT(FileWriteDistinct,
                  !(write_valid_i[port] && write_valid_i[other]) ||
                  write_entry_i[port] != write_entry_i[other])
    end
  end

endmodule
