// =============================================================================
// pri_ring_validate.sv : static descriptor checks in specified order
// =============================================================================

module pri_ring_validate
  import pri_pkg::*;
  import pri_ring_pkg::*;
(
    // The user tag takes no part in the checks
    /* verilator lint_off UNUSEDSIGNAL */
    input  descriptor_t       desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output status_e           status_o,
    output logic        [5:0] need_o
);

  // The key type is checked against the slot later, in the job controller
  /* verilator lint_off UNUSEDSIGNAL */
  op_info_t                        info;
  /* verilator lint_on UNUSEDSIGNAL */
  size_bits_t                      bits;
  logic       [     2:0]           used;

  logic                            reserved_set;
  logic                            curve_bad;
  logic                            size_bad;
  logic                            misaligned;
  logic                            too_long;
  logic                            result_short;
  logic       [LenW-1:0]           pair_len;
  logic       [LenW-1:0]           result_bytes;
  logic       [     2:0][LenW-1:0] lengths;
  logic       [     2:0][LenW-1:0] limits;

  assign info = op_info(desc_i.opcode);
  assign bits = job_bits(info.uses_curve, desc_i.curve, desc_i.size_bits);
  assign used = info.inputs;

  // ===========================================================================
  // Individual checks
  // ===========================================================================

  // Fields an opcode does not use count as reserved, but only once the
  // opcode is known.
  always_comb begin
    reserved_set = (desc_i.reserved0 != '0) || (desc_i.reserved7 != '0);
    if (info.supported) begin
      if (!info.uses_slot && (desc_i.slot != '0)) reserved_set = 1'b1;
      if (!info.uses_curve && (desc_i.curve != '0)) reserved_set = 1'b1;
      if (!used[0] && ((desc_i.in0_addr != '0) || (desc_i.in0_len != '0))) reserved_set = 1'b1;
      if (!used[1] && ((desc_i.in1_addr != '0) || (desc_i.in1_len != '0))) reserved_set = 1'b1;
      if (!used[2] && ((desc_i.in2_addr != '0) || (desc_i.in2_len != '0))) reserved_set = 1'b1;
      if (!info.result && ((desc_i.result_addr != '0) || (desc_i.result_len != '0))) begin
        reserved_set = 1'b1;
      end
    end
  end

  always_comb begin
    curve_bad = 1'b0;
    if (info.uses_curve) begin
      if (desc_i.opcode == OP_X25519) curve_bad = (desc_i.curve != CURVE_X25519);
      else curve_bad = (desc_i.curve > CURVE_P521);
    end
  end

  assign size_bad = info.uses_curve ? (desc_i.size_bits != '0) :
      ((desc_i.size_bits < info.size_min) || (desc_i.size_bits > info.size_max));

  assign misaligned = (used[0] && (desc_i.in0_addr[3:0] != '0)) ||
                      (used[1] && (desc_i.in1_addr[3:0] != '0)) ||
                      (used[2] && (desc_i.in2_addr[3:0] != '0)) ||
                      (info.result && (desc_i.result_addr[3:0] != '0));

  // A pair is exactly 2F octets, a digest at most 64 and u of X25519 at most 32
  always_comb begin
    pair_len  = LenW'({pair_octets(curve_e'(desc_i.curve)), 1'b0});
    lengths   = {desc_i.in2_len, desc_i.in1_len, desc_i.in0_len};
    limits[0] = LenW'(MaxOperandBytes);
    limits[1] = info.double_in1 ? LenW'(MaxRed) : LenW'(MaxOperandBytes);
    limits[2] = LenW'(MaxOperandBytes);
    too_long  = 1'b0;
    for (int i = 0; i < 3; i++) begin
      if (info.uses_curve) begin
        limits[i] = info.digests[i] ? LenW'(MaxDigest) : LenW'(MaxCurveScalar);
      end
      if (used[i]) begin
        if (info.pairs[i]) too_long = too_long || (lengths[i] != pair_len);
        else too_long = too_long || (lengths[i] > limits[i]);
      end
    end
  end

  assign result_bytes = info.uses_curve ? LenW'(curve_result_octets(
      desc_i.opcode, curve_e'(desc_i.curve)
  )) : bytes_of(
      bits
  );
  assign result_short = info.result && (desc_i.result_len < result_bytes);

  // ===========================================================================
  // First failure wins
  // ===========================================================================

  always_comb begin
    if (reserved_set) status_o = ST_RESERVED_BITS;
    else if (!info.supported) status_o = ST_BAD_OPCODE;
    else if (curve_bad) status_o = ST_BAD_CURVE;
    else if (size_bad) status_o = ST_SIZE_RANGE;
    else if (misaligned) status_o = ST_MISALIGNED;
    else if (too_long) status_o = ST_OPERAND_LONG;
    else if (result_short) status_o = ST_RESULT_LENGTH;
    else status_o = ST_OK;
  end

  assign need_o = (status_o == ST_OK) ? random_words(desc_i.opcode, curve_e'(desc_i.curve)) : '0;

endmodule
