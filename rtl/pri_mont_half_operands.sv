// =============================================================================
// pri_mont_half_operands.sv : operand files of the half engine
// =============================================================================

`include "pri_assert.svh"

module pri_mont_half_operands
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW    = 64,
    parameter  int unsigned Groups    = 2,
    parameter  int unsigned MaxDigits = 64,
    localparam int unsigned Entries   = MaxDigits / Groups,
    localparam int unsigned EntryW    = $clog2(Entries),
    localparam int unsigned IndexW    = $clog2(MaxDigits),
    localparam int unsigned Ports     = 4
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      wipe_i,
    // operand words, registered
    input  logic                      load_valid_i      [ Ports],
    input  logic                      load_context_i,
    input  operand_sel_e              load_operand_i,
    input  logic         [IndexW-1:0] load_index_i      [ Ports],
    input  logic         [DigitW-1:0] load_data_i       [ Ports],
    // sum and difference of the final subtraction
    input  logic                      final_valid_i     [Groups],
    input  logic         [EntryW-1:0] final_entry_i     [Groups],
    input  logic         [DigitW-1:0] final_sum_i       [Groups],
    input  logic         [DigitW-1:0] final_difference_i[Groups],
    // reads, one of each for each context
    input  logic         [EntryW-1:0] a_entry_i         [     2],
    input  logic         [EntryW-1:0] a_ahead_entry_i   [     2],
    input  logic         [EntryW-1:0] n_entry_i         [     2],
    input  logic         [EntryW-1:0] b_entry_i         [     2],
    input  logic         [EntryW-1:0] final_n_entry_i   [Groups],
    output logic         [DigitW-1:0] a_data_o          [     2][Groups],
    output logic         [DigitW-1:0] a_ahead_data_o    [     2][Groups],
    output logic         [DigitW-1:0] n_data_o          [     2][Groups],
    output logic         [DigitW-1:0] b_data_o          [     2][Groups],
    output logic         [DigitW-1:0] final_n_o         [Groups],
    // result pairs
    input  logic         [EntryW-1:0] pair_entry_i,
    output logic         [DigitW-1:0] a_pair_data_o     [Groups][     2],
    output logic         [DigitW-1:0] b_pair_data_o     [Groups][     2]
);

  localparam int unsigned LoadPorts = Ports / Groups;

  function automatic logic [EntryW-1:0] operand_entry(logic context_id, logic [IndexW-1:0] index);
    return EntryW'((context_id ? Entries / 2 : 0) + 32'(index) / Groups);
  endfunction

  // ===========================================================================
  // Operand files: A (and D), B (and T), N
  // ===========================================================================

  localparam int unsigned AWrites = LoadPorts + 1;

  logic              a_write_valid[Groups][  AWrites];
  logic [EntryW-1:0] a_write_entry[Groups][  AWrites];
  logic [DigitW-1:0] a_write_data [Groups][  AWrites];
  logic              b_write_valid[Groups][  AWrites];
  logic [EntryW-1:0] b_write_entry[Groups][  AWrites];
  logic [DigitW-1:0] b_write_data [Groups][  AWrites];
  logic              n_write_valid[Groups][LoadPorts];
  logic [EntryW-1:0] n_write_entry[Groups][LoadPorts];
  logic [DigitW-1:0] n_write_data [Groups][LoadPorts];

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      for (int unsigned port = 0; port < LoadPorts; port++) begin
        logic [1:0] p;
        logic       valid;
        p                      = 2'(port * Groups + g);
        valid                  = load_valid_i[p];
        a_write_valid[g][port] = valid && load_operand_i == OS_A;
        b_write_valid[g][port] = valid && load_operand_i == OS_B;
        n_write_valid[g][port] = valid && load_operand_i == OS_N;
        a_write_entry[g][port] = operand_entry(load_context_i, load_index_i[p]);
        b_write_entry[g][port] = a_write_entry[g][port];
        n_write_entry[g][port] = a_write_entry[g][port];
        a_write_data[g][port]  = load_data_i[p];
        b_write_data[g][port]  = load_data_i[p];
        n_write_data[g][port]  = load_data_i[p];
      end
      a_write_valid[g][LoadPorts] = final_valid_i[g];
      a_write_entry[g][LoadPorts] = final_entry_i[g];
      a_write_data[g][LoadPorts]  = final_difference_i[g];
      b_write_valid[g][LoadPorts] = final_valid_i[g];
      b_write_entry[g][LoadPorts] = final_entry_i[g];
      b_write_data[g][LoadPorts]  = final_sum_i[g];
    end
  end

  logic [EntryW-1:0] a_read_entry [Groups][4];
  logic [DigitW-1:0] a_read_data  [Groups][4];
  logic [EntryW-1:0] b_read_entry [Groups][2];
  logic [DigitW-1:0] b_read_data  [Groups][2];
  logic [EntryW-1:0] n_read_entry [Groups][3];
  logic [DigitW-1:0] n_read_data  [Groups][3];
  logic [DigitW-1:0] n_pair_unused[Groups][2];

  for (genvar g = 0; g < Groups; g++) begin : g_group
    assign a_read_entry[g][0] = a_entry_i[0];
    assign a_read_entry[g][1] = a_entry_i[1];
    assign a_read_entry[g][2] = a_ahead_entry_i[0];
    assign a_read_entry[g][3] = a_ahead_entry_i[1];
    assign b_read_entry[g][0] = b_entry_i[0];
    assign b_read_entry[g][1] = b_entry_i[1];
    assign n_read_entry[g][0] = n_entry_i[0];
    assign n_read_entry[g][1] = n_entry_i[1];
    assign n_read_entry[g][2] = final_n_entry_i[g];

    pri_mont_half_file #(
        .Width     (DigitW),
        .Entries   (Entries),
        .WritePorts(AWrites),
        .ReadPorts (4)
    ) u_a_file (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .wipe_i       (wipe_i),
        .write_valid_i(a_write_valid[g]),
        .write_entry_i(a_write_entry[g]),
        .write_data_i (a_write_data[g]),
        .read_entry_i (a_read_entry[g]),
        .read_data_o  (a_read_data[g]),
        .pair_entry_i (pair_entry_i),
        .pair_data_o  (a_pair_data_o[g])
    );

    pri_mont_half_file #(
        .Width     (DigitW),
        .Entries   (Entries),
        .WritePorts(AWrites),
        .ReadPorts (2)
    ) u_b_file (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .wipe_i       (wipe_i),
        .write_valid_i(b_write_valid[g]),
        .write_entry_i(b_write_entry[g]),
        .write_data_i (b_write_data[g]),
        .read_entry_i (b_read_entry[g]),
        .read_data_o  (b_read_data[g]),
        .pair_entry_i (pair_entry_i),
        .pair_data_o  (b_pair_data_o[g])
    );

    pri_mont_half_file #(
        .Width     (DigitW),
        .Entries   (Entries),
        .WritePorts(LoadPorts),
        .ReadPorts (3)
    ) u_n_file (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .wipe_i       (wipe_i),
        .write_valid_i(n_write_valid[g]),
        .write_entry_i(n_write_entry[g]),
        .write_data_i (n_write_data[g]),
        .read_entry_i (n_read_entry[g]),
        .read_data_o  (n_read_data[g]),
        .pair_entry_i (pair_entry_i),
        .pair_data_o  (n_pair_unused[g])
    );
  end

  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      for (int unsigned c = 0; c < 2; c++) begin
        a_data_o[c][g]       = a_read_data[g][c];
        a_ahead_data_o[c][g] = a_read_data[g][2+c];
        n_data_o[c][g]       = n_read_data[g][c];
        b_data_o[c][g]       = b_read_data[g][c];
      end
      final_n_o[g] = n_read_data[g][2];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic load_any;
  assign load_any = load_valid_i[0] || load_valid_i[1] || load_valid_i[2] || load_valid_i[3];

  `PRI_ASSERT(
      OperandsKnownFile,
      !load_any || load_operand_i == OS_A || load_operand_i == OS_B || load_operand_i == OS_N)

endmodule
