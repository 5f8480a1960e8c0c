// =============================================================================
// pri_mexp_addr.sv : operand addresses and commands of the public sequencer
// =============================================================================

module pri_mexp_addr
  import pri_pkg::*;
  import pri_mexp_pkg::*;
(
    input  logic              clk_i,
    // Read only by the assertions' disable condition
    input  logic              rst_ni,
    input  logic              track_job_i,
    input  job_t              job_i,
    input  logic              load_svc_i,
    input  svc_req_t          svc_req_i,
    input  phase_e            phase_i,
    input  logic              prepare_i,
    input  logic              wait_i,
    input  logic              step_done_i,
    input  size_bits_t        count_i,
    input  logic              first_i,
    input  logic              acc_in_acc_i,
    input  logic              svc_i,
    input  logic              token_take_i,
    input  logic        [5:0] token_digit_i,
    input  malu_done_t        malu_done_i,
    input  logic              last_valid_i,
    input  opmem_addr_t       last_dest_i,
    input  logic              chain_a_i,
    input  logic              chain_b_i,
    input  chain_tag_t        chain_tag_i,
    output unit_e             unit_o,
    output malu_cmd_t         malu_cmd_o,
    output mont_cmd_t         mont_cmd_o,
    output scan_req_t         scan_req_o,
    output opcode_e           opcode_o,
    output word_count_t       words_o,
    output size_bits_t        size_bits_o,
    output size_bits_t        in0_bits_o,
    output logic        [2:0] width_o
);

  `include "pri_assert.svh"

  // Service windows of three bits whatever the WIDTH register holds, so
  // x^2, x^3, x^5 and x^7 fill the four scratch registers
  localparam logic [2:0] SvcWidth = 3'd3;

  opmem_addr_t svc_stride;

  assign svc_stride = opmem_addr_t'(pad4(svc_req_i.words));

  // ===========================================================================
  // Job registers
  // ===========================================================================

  opcode_e           opcode_q;
  word_count_t       words_q;
  size_bits_t        size_bits_q;
  size_bits_t        in0_bits_q;
  size_bits_t        in2_bits_q;
  logic        [2:0] width_q;
  size_bits_t        exp_bits_q;
  opmem_addr_t       table_addr_q;
  opmem_addr_t       digit_addr_q;
  opmem_addr_t       acc_addr_q;
  opmem_addr_t       stride_q;
  logic        [1:0] svc_mod_id_q;
  opmem_addr_t       svc_next_q;

  // Window width limited by the exponent length
  // RSA_PUB and MOD_EXP take the limit of input 2 as the job starts. MOD_INV
  // takes its limit in PH_INV_LENGTH, once it is known whether N - 2 is one
  // bit shorter than N, which moves the limit at 240 and 672 bits. Both
  // candidate widths come from registers, so the compare only selects one.
  logic              inv_length_done;
  size_bits_t        top_bit;
  logic        [2:0] exp_limit;
  logic        [2:0] job_limit;
  logic        [2:0] full_limit;
  logic        [2:0] short_limit;
  logic        [2:0] job_width;
  logic        [2:0] full_width;
  logic        [2:0] short_width;

  assign inv_length_done = (phase_i == PH_INV_LENGTH) && wait_i && malu_done_i.valid;
  assign top_bit = in0_bits_q - size_bits_t'(1);

  assign exp_limit = exponent_width(size_bits_t'(job_i.in2_bits));
  assign job_limit = (job_i.opcode inside {OP_RSA_PUB, OP_MOD_EXP}) ? exp_limit : 3'(WidthMax);

  assign full_limit = exponent_width(in0_bits_q);
  assign short_limit = exponent_width(top_bit);

  assign job_width = (job_limit < job_i.width) ? job_limit : job_i.width;
  assign full_width = (full_limit < width_q) ? full_limit : width_q;
  assign short_width = (short_limit < width_q) ? short_limit : width_q;

  // While the sequencer is idle the job registers follow the job port, so
  // they hold the job in the cycle after its start and the start decode
  // stays off their data
  always_ff @(posedge clk_i) begin
    if (load_svc_i) begin
      opcode_q     <= OP_MOD_EXP;
      words_q      <= svc_req_i.words;
      width_q      <= SvcWidth;
      stride_q     <= svc_stride;
      svc_mod_id_q <= svc_req_i.mod_id;
    end else if (track_job_i) begin
      opcode_q    <= job_i.opcode;
      words_q     <= job_i.words;
      size_bits_q <= job_i.size_bits;
      in0_bits_q  <= size_bits_t'(job_i.in0_bits);
      in2_bits_q  <= size_bits_t'(job_i.in2_bits);
      width_q     <= job_width;
      stride_q    <= opmem_addr_t'(pad4(job_i.words));
    end else if (inv_length_done) begin
      width_q <= malu_done_i.less ? short_width : full_width;
    end
  end

  assign opcode_o    = opcode_q;
  assign words_o     = words_q;
  assign size_bits_o = size_bits_q;
  assign in0_bits_o  = in0_bits_q;
  assign width_o     = width_q;

  // ===========================================================================
  // Regions
  // ===========================================================================

  opmem_addr_t addr_n;
  opmem_addr_t addr_a;
  opmem_addr_t addr_b;
  opmem_addr_t addr_r2;
  opmem_addr_t addr_acc;
  opmem_addr_t addr_tmp;
  opmem_addr_t addr_res;
  opmem_addr_t addr_one;
  opmem_addr_t addr_table;
  opmem_addr_t addr_high;
  opmem_addr_t acc_other;

  // Region bases are fixed for the job, so they are computed while idle
  always_ff @(posedge clk_i) begin
    if (track_job_i && !load_svc_i) begin
      addr_n     <= region_base(job_i.window, int'(RG_N), job_i.words);
      addr_a     <= region_base(job_i.window, int'(RG_A), job_i.words);
      addr_b     <= region_base(job_i.window, int'(RG_B), job_i.words);
      addr_r2    <= region_base(job_i.window, int'(RG_R2), job_i.words);
      addr_acc   <= region_base(job_i.window, int'(RG_ACC), job_i.words);
      addr_tmp   <= region_base(job_i.window, int'(RG_TMP), job_i.words);
      addr_res   <= region_base(job_i.window, int'(RG_RES), job_i.words);
      addr_one   <= region_base(job_i.window, int'(RG_ONE), job_i.words);
      addr_table <= region_base(job_i.window, int'(RG_TABLE), job_i.words);

      // High half of the MOD_RED input, which starts on a four-word boundary
      // only when s is a multiple of four
      addr_high  <= region_base(job_i.window, int'(RG_A), job_i.words) + opmem_addr_t'(job_i.words);
    end

    // Service: src is table entry x and is only read, x^2 goes to the first
    // scratch register and x^3, x^5 and x^7 to the next three
    if (load_svc_i) begin
      addr_n     <= svc_req_i.modulus;
      addr_a     <= svc_req_i.src;
      addr_b     <= svc_req_i.exponent;
      addr_r2    <= svc_req_i.one;
      addr_one   <= svc_req_i.one;
      addr_res   <= svc_req_i.dest;
      addr_table <= svc_req_i.src;
      addr_acc   <= svc_req_i.dest;
      addr_tmp   <= svc_req_i.scratch;
    end
  end

  // Squarings and products alternate between RG_ACC and RG_TMP so that no
  // product writes a region it reads. The service accumulates in dest, which
  // the array allows because every result word waits for all operand words.
  assign acc_other = svc_i ? addr_res : (acc_in_acc_i ? addr_tmp : addr_acc);

  // ===========================================================================
  // Commands
  // ===========================================================================

  malu_cmd_t alu_cmd;
  mont_cmd_t mul_cmd;

  pri_mexp_cmd u_cmd (
      .phase_i     (phase_i),
      .count_even_i(count_i[0] == 1'b0),
      .words_i     (words_q),
      .top_bit_i   (top_bit),
      .addr_n_i    (addr_n),
      .addr_a_i    (addr_a),
      .addr_b_i    (addr_b),
      .addr_r2_i   (addr_r2),
      .addr_acc_i  (addr_acc),
      .addr_tmp_i  (addr_tmp),
      .addr_res_i  (addr_res),
      .addr_one_i  (addr_one),
      .addr_table_i(addr_table),
      .addr_high_i (addr_high),
      .table_addr_i(table_addr_q),
      .stride_i    (stride_q),
      .acc_addr_i  (acc_addr_q),
      .acc_other_i (acc_other),
      .digit_addr_i(digit_addr_q),
      .last_valid_i(last_valid_i),
      .last_dest_i (last_dest_i),
      .addr_range_i(addr_n),
      .chain_a_i   (chain_a_i),
      .chain_b_i   (chain_b_i),
      .chain_tag_i (chain_tag_i),
      .unit_o      (unit_o),
      .alu_cmd_o   (alu_cmd),
      .mul_cmd_o   (mul_cmd)
  );

  // Command registers
  // The command of a phase is built in the cycle after the phase is entered
  // and offered from registers, so the array and ALU inputs start at flops.
  always_ff @(posedge clk_i) begin
    if (prepare_i) begin
      malu_cmd_o <= alu_cmd;
      mont_cmd_o <= mul_cmd;
      if (svc_i) begin
        mont_cmd_o.mod_id <= svc_mod_id_q;
      end
      if (svc_i && (phase_i == PH_TABLE_NEXT)) begin
        mont_cmd_o.dest_a <= svc_next_q;
      end
    end
  end

  // ===========================================================================
  // Exponent scan
  // ===========================================================================

  // The service scans every word of m - 2. The scanner gives the first
  // window a shift of zero, so leading zero bits cost no squaring.
  always_comb begin
    scan_req_o.addr          = addr_b;
    scan_req_o.bits          = in2_bits_q;
    scan_req_o.width         = width_q;
    scan_req_o.signed_digits = 1'b0;
    if (svc_i) begin
      scan_req_o.bits = size_bits_t'({words_q, 6'd0});
    end else if (opcode_q == OP_MOD_INV) begin
      scan_req_o.bits = exp_bits_q;
    end
  end

  // Exponent length of MOD_INV: N - 2 is one bit shorter than N only when
  // N = 2^(bitlen - 1) + 1
  always_ff @(posedge clk_i) begin
    if (inv_length_done) begin
      exp_bits_q <= malu_done_i.less ? top_bit : in0_bits_q;
    end
  end

  // ===========================================================================
  // Table and accumulator addresses
  // ===========================================================================

  // Table entry x^d sits at RG_TABLE + (d - 1) / 2 strides. The entry
  // addresses are kept as the table is built so a token needs no multiply.
  table_index_t token_index;
  opmem_addr_t  token_addr;
  opmem_addr_t  entry_addr_q[1 << TableW];
  opmem_addr_t  next_entry;

  assign token_index = table_index_t'(token_digit_i >> 1);

  // The service's entries after x are the scratch registers from the second
  assign next_entry  = svc_i ? svc_next_q : table_addr_q + stride_q;

  always_ff @(posedge clk_i) begin
    if ((phase_i == PH_TABLE_SQUARE) && wait_i && step_done_i) begin
      table_addr_q    <= addr_table;
      entry_addr_q[0] <= addr_table;
    end else if ((phase_i == PH_TABLE_NEXT) && wait_i && step_done_i) begin
      table_addr_q                                            <= next_entry;
      entry_addr_q[table_index_t'(count_i)+table_index_t'(1)] <= next_entry;
    end
    if (load_svc_i) begin
      svc_next_q <= svc_req_i.scratch + svc_stride;
    end else if ((phase_i == PH_TABLE_NEXT) && wait_i && step_done_i) begin
      svc_next_q <= svc_next_q + stride_q;
    end
    if (token_take_i) begin
      digit_addr_q <= token_addr;
      if (first_i) begin
        acc_addr_q <= token_addr;
      end
    end else if (((phase_i == PH_SQUARE) || (phase_i == PH_MULTIPLY)) && wait_i && step_done_i) begin
      acc_addr_q <= acc_other;
    end
  end

  // Table entry of a token
  assign token_addr = entry_addr_q[token_index];

  // Fields that the addresses do not need
  logic unused_inputs;
  assign unused_inputs = ^{job_i.ring, job_i.index, job_i.tag, job_i.curve, job_i.slot,
                           job_i.in1_bits, job_i.in0_bits[SizeBitsW], job_i.in2_bits[SizeBitsW],
                           svc_req_i.op, malu_done_i.zero, malu_done_i.odd, malu_done_i.equal,
                           count_i[SizeBitsW-1:TableW]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `PRI_ASSERT_KNOWN(load_known, track_job_i || load_svc_i)
  `PRI_ASSERT(svc_load_idle, load_svc_i |-> track_job_i)

  // The table and the scanner take one width, within the exponent's limit
  `PRI_ASSERT(width_by_exponent,
              (phase_i == PH_TABLE_ENTER) && !svc_i |-> width_q <= exponent_width(scan_req_o.bits))

  // Service products write only dest and the four scratch registers
  opmem_addr_t svc_dest;

  assign svc_dest = (phase_i == PH_TABLE_NEXT) ? svc_next_q : mul_cmd.dest_a;

  `PRI_ASSERT(
      svc_writes_own,
      prepare_i && svc_i && (unit_o == UNIT_MONT) && (mul_cmd.op == MC_MUL) |-> (svc_dest == addr_res) || ((svc_dest >= addr_tmp) && (svc_dest < addr_tmp + (stride_q << 2))))

endmodule
