// =============================================================================
// pri_mont_half_arrive.sv : operand arrival, B digits and inverse seed
// =============================================================================

`include "pri_assert.svh"

module pri_mont_half_arrive
  import pri_mont_pkg::*;
#(
    parameter  int unsigned DigitW      = 64,
    parameter  int unsigned BlockDigits = 4,
    parameter  int unsigned Lanes       = 8,
    parameter  int unsigned MaxDigits   = 64,
    parameter  bit          ContextId   = 1'b0,
    parameter  int unsigned CycleW      = 7,
    localparam int unsigned Groups      = Lanes / BlockDigits,
    localparam int unsigned Entries     = MaxDigits / Groups,
    localparam int unsigned EntryW      = $clog2(Entries),
    localparam int unsigned IndexW      = $clog2(MaxDigits),
    localparam int unsigned WordsW      = $clog2(MaxDigits + 1),
    localparam int unsigned BlockIdxW   = $clog2(MaxDigits / BlockDigits + 1),
    localparam int unsigned BlockW      = DigitW * BlockDigits,
    localparam int unsigned Ports       = 4
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         wipe_i,
    // operation started from idle
    input  logic                         start_i,
    input  core_op_e                     start_op_i,
    input  logic         [   WordsW-1:0] words_i,
    // operand words written to this context
    input  logic                         load_valid_i   [      Ports],
    input  operand_sel_e                 load_operand_i,
    input  logic         [   IndexW-1:0] load_index_i   [      Ports],
    input  logic         [   DigitW-1:0] load_data_i    [      Ports],
    // words that the next A cycles read
    input  logic         [   CycleW-1:0] cycle_i,
    input  logic         [   CycleW-1:0] ahead_i,
    output logic                         a_ready_o,
    output logic                         ahead_a_ready_o,
    output logic                         n_all_ready_o,
    output logic         [   BlockW-1:0] modulus_low_o,
    // digits of B, one block ahead
    input  logic                         b_start_i,
    input  logic                         b_first_i,
    input  logic         [BlockIdxW-1:0] block_i,
    input  logic                         b_release_i,
    output logic         [   EntryW-1:0] b_entry_o,
    input  logic         [   DigitW-1:0] b_data_i       [     Groups],
    output logic         [   DigitW-1:0] b_digits_o     [BlockDigits],
    output logic                         b_ready_o,
    // seed of the Newton steps
    input  logic                         seed_i,
    output logic                         seed_done_o,
    output logic         [   BlockW-1:0] seed_o
);

  localparam int unsigned K = BlockDigits;
  localparam int unsigned CountW = $clog2(MaxDigits / Ports + 1);
  localparam int unsigned EntryBase = ContextId ? Entries / 2 : 0;
  localparam int unsigned ByteW = 8;
  // Wide digits start Newton from a 16-bit inverse built in two more cycles
  localparam int unsigned SeedW = (DigitW >= 16) ? 16 : ByteW;
  localparam int unsigned SeedBits = (BlockW < SeedW) ? BlockW : SeedW;
  localparam int unsigned SeedCycles = (SeedW > ByteW) ? 3 : 1;
  localparam int unsigned ReadsPerBlock = K / Groups;
  localparam int unsigned ReadW = $clog2(ReadsPerBlock + 1);

  localparam logic [ByteW-1:0] Two = 2;
  localparam logic [ByteW-1:0] Three = 3;

  // Inverse modulo 2^8 of an odd byte: 5-bit seed, one Newton step
  function automatic logic [ByteW-1:0] inverse_seed(logic [ByteW-1:0] value);
    logic [ByteW-1:0] x;
    x = (value * Three) ^ Two;
    x = x * (Two - value * x);
    return x;
  endfunction

  // ===========================================================================
  // Arrival counts, one per port and operand
  // ===========================================================================

  logic [CountW-1:0] count_q     [3][Ports];
  logic              n_low_ready;

  function automatic logic [1:0] operand_slot(operand_sel_e operand);
    return (operand == OS_A) ? 2'd0 : (operand == OS_B) ? 2'd1 : 2'd2;
  endfunction

  function automatic logic arrived(logic [1:0] operand, int unsigned index);
    return 32'(count_q[operand][index%Ports]) > index / Ports;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '{default: '0};
    end else if (wipe_i || start_i) begin
      count_q <= '{default: '0};
      if (!wipe_i) begin
        for (int unsigned p = 0; p < Ports; p++) begin
          count_q[operand_slot(load_operand_i)][p] <= CountW'(load_valid_i[p]);
        end
      end
    end else begin
      for (int unsigned p = 0; p < Ports; p++) begin
        if (load_valid_i[p]) begin
          count_q[operand_slot(load_operand_i)][p] <= count_q[operand_slot(load_operand_i)][p] +
              1'b1;
        end
      end
    end
  end

  // Low block of N for the Newton steps
  logic [BlockW-1:0] modulus_low_q;

  always_ff @(posedge clk_i) begin
    if (wipe_i || (start_i && start_op_i == CO_NPRIME)) begin
      modulus_low_q <= '0;
    end
    if (!wipe_i && load_operand_i == OS_N) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        if (load_valid_i[p] && 32'(load_index_i[p]) < K) begin
          modulus_low_q[DigitW*load_index_i[p][$clog2(K)-1:0]+:DigitW] <= load_data_i[p];
        end
      end
    end
  end

  always_comb begin
    a_ready_o       = 1'b1;
    ahead_a_ready_o = 1'b1;
    n_low_ready     = 1'b1;
    n_all_ready_o   = 1'b1;
    for (int unsigned g = 0; g < Groups; g++) begin
      int unsigned index;
      int unsigned ahead_index;
      index       = Groups * 32'(cycle_i) + g;
      ahead_index = Groups * 32'(ahead_i) + g;
      if (index < 32'(words_i) && !arrived(0, index)) a_ready_o = 1'b0;
      if (ahead_index < 32'(words_i) && !arrived(0, ahead_index)) ahead_a_ready_o = 1'b0;
    end
    for (int unsigned k = 0; k < K; k++) begin
      if (k < 32'(words_i) && !arrived(2, k)) n_low_ready = 1'b0;
    end
    for (int unsigned p = 0; p < Ports; p++) begin
      if (32'(count_q[2][p]) < (32'(words_i) + Ports - 1 - p) / Ports) n_all_ready_o = 1'b0;
    end
  end

  assign modulus_low_o = modulus_low_q;

  // ===========================================================================
  // Digits of B, one block ahead
  // ===========================================================================

  logic [   DigitW-1:0] b_digits_q       [K];
  logic                 b_ready_q;
  logic                 b_fetch_q;
  logic [BlockIdxW-1:0] b_block_q;
  logic [    ReadW-1:0] b_read_q;
  logic                 b_capture_q;
  logic [    ReadW-1:0] b_capture_read_q;
  logic                 b_read_ok;

  always_comb begin
    b_read_ok = b_fetch_q && 32'(b_read_q) < ReadsPerBlock;
    for (int unsigned g = 0; g < Groups; g++) begin
      int unsigned index;
      index = K * 32'(b_block_q) + Groups * 32'(b_read_q) + g;
      if (index < 32'(words_i) && !arrived(1, index)) b_read_ok = 1'b0;
    end
    b_entry_o = EntryW'(EntryBase + ReadsPerBlock * 32'(b_block_q) + 32'(b_read_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q        <= 1'b0;
      b_fetch_q        <= 1'b0;
      b_block_q        <= '0;
      b_read_q         <= '0;
      b_capture_q      <= 1'b0;
      b_capture_read_q <= '0;
    end else if (wipe_i) begin
      b_ready_q        <= 1'b0;
      b_fetch_q        <= 1'b0;
      b_block_q        <= '0;
      b_read_q         <= '0;
      b_capture_q      <= 1'b0;
      b_capture_read_q <= '0;
    end else begin
      b_capture_q      <= b_read_ok;
      b_capture_read_q <= b_read_q;
      if (b_read_ok) b_read_q <= b_read_q + 1'b1;
      if (b_capture_q && 32'(b_capture_read_q) == ReadsPerBlock - 1) begin
        b_ready_q <= 1'b1;
        b_fetch_q <= 1'b0;
      end
      if (b_release_i) b_ready_q <= 1'b0;
      if (b_start_i) begin
        b_fetch_q <= 1'b1;
        b_read_q  <= '0;
        b_block_q <= b_first_i ? '0 : block_i + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wipe_i) begin
      b_digits_q <= '{default: '0};
    end else if (b_capture_q) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        int unsigned digit;
        digit = Groups * 32'(b_capture_read_q) + g;
        b_digits_q[digit%K] <= (K * 32'(b_block_q) + digit < 32'(words_i)) ? b_data_i[g] : '0;
      end
    end
  end

  assign b_digits_o = b_digits_q;
  assign b_ready_o  = b_ready_q;

  // ===========================================================================
  // Seed: inverse of the low byte, then one 16-bit step for wide digits
  // ===========================================================================

  logic [      1:0] seed_step_q;
  logic [ByteW-1:0] seed_byte_q;
  logic [SeedW-1:0] seed_product_q;

  always_ff @(posedge clk_i) begin
    if (wipe_i || !seed_i) begin
      seed_step_q    <= '0;
      seed_byte_q    <= '0;
      seed_product_q <= '0;
    end else if (n_low_ready) begin
      seed_step_q    <= seed_step_q + 1'b1;
      seed_byte_q    <= (seed_step_q == '0) ? inverse_seed(modulus_low_q[ByteW-1:0]) : seed_byte_q;
      seed_product_q <= SeedW'(modulus_low_q[SeedW-1:0] * SeedW'(seed_byte_q));
    end
  end

  assign seed_done_o = n_low_ready && 32'(seed_step_q) == SeedCycles - 1;

  always_comb begin
    logic [SeedW-1:0] negated;
    if (SeedW > ByteW) begin
      // -x16 = x8 * (n * x8 - 2) modulo 2^16
      negated = SeedW'(SeedW'(seed_byte_q) * (seed_product_q - SeedW'(2)));
    end else begin
      negated = SeedW'(-inverse_seed(modulus_low_q[ByteW-1:0]));
    end
    seed_o               = '1;
    seed_o[SeedBits-1:0] = negated[SeedBits-1:0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT(ArriveReadBound, 32'(b_read_q) <= ReadsPerBlock)
  `PRI_ASSERT(ArriveReleaseReady, wipe_i || !b_release_i || b_ready_q)

endmodule
