// =============================================================================
// pri_ring_pkg.sv : job controller types and window layout
// =============================================================================

package pri_ring_pkg;

  import pri_pkg::*;

  // ===========================================================================
  // Prefetched descriptor
  // ===========================================================================

  // Static checks run when the descriptor arrives, so an entry carries its
  // verdict and random-word need instead of the reserved fields.
  typedef struct packed {
    ring_index_t     index;
    status_e         status;
    logic [5:0]      need;
    logic [7:0]      opcode;
    slot_id_t        slot;
    logic [3:0]      curve;
    size_bits_t      size_bits;
    logic [31:0]     tag;
    logic [63:0]     in0_addr;
    logic [LenW-1:0] in0_len;
    logic [63:0]     in1_addr;
    logic [LenW-1:0] in1_len;
    logic [63:0]     in2_addr;
    logic [LenW-1:0] in2_len;
    logic [63:0]     result_addr;
  } ring_entry_t;

  localparam int unsigned PrefetchDepth = 2;

  // ===========================================================================
  // Job controller states
  // ===========================================================================

  typedef enum logic [3:0] {
    JS_IDLE         = 4'd0,
    JS_VALIDATE     = 4'd1,
    JS_LOAD         = 4'd2,
    JS_DRAIN        = 4'd3,
    JS_WAIT_COMPUTE = 4'd4,
    JS_COMPUTE      = 4'd5,
    JS_WAIT_STORE   = 4'd6,
    JS_RESULT       = 4'd7,
    JS_RECORD_ADDR  = 4'd8,
    JS_RECORD       = 4'd9,
    JS_ZEROIZE      = 4'd10,
    JS_RESULT_HIGH  = 4'd11,
    JS_WIPE         = 4'd12,
    JS_WIPE_HIGH    = 4'd13
  } job_state_e;

  typedef enum logic [1:0] {
    FS_IDLE    = 2'd0,
    FS_ADDR    = 2'd1,
    FS_REQUEST = 2'd2,
    FS_WAIT    = 2'd3
  } fetch_state_e;

  // ===========================================================================
  // Window layout of the load stage
  // ===========================================================================

  // Random words go to the last words of the window, clear of every region.
  // The key offset depends on the opcode (key_offset in the package).
  localparam logic [WindowAddrW-1:0] FillOffset = WindowAddrW'(RandomOffset);

  localparam int unsigned MaxRed = 1024;  // MOD_RED x, bytes
  localparam int unsigned MaxDigest = 64;  // ECDSA digest, bytes
  localparam int unsigned MaxCurveScalar = 32;  // u of X25519, bytes

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic size_bits_t curve_bits(logic [3:0] curve);
    case (curve_e'(curve))
      CURVE_P256:   return 13'd256;
      CURVE_P384:   return 13'd384;
      CURVE_P521:   return 13'd521;
      CURVE_X25519: return 13'd255;
      default:      return 13'd0;
    endcase
  endfunction

  // The result offset of the package's result_offset, from the padded
  // modulus and prime sizes
  function automatic logic [WindowAddrW-1:0] result_offset_padded(
      logic [7:0] opcode, logic [WindowAddrW-1:0] modulus, logic [WindowAddrW-1:0] prime);
    if (opcode == OP_RSA_CRT) begin
      return 3 * modulus + 5 * prime + WindowAddrW'(4);
    end else if (opcode == OP_DH) begin
      return 7 * modulus;
    end else if (is_curve_op(opcode)) begin
      return WindowAddrW'(CurveResultReg) * modulus;
    end
    return WindowAddrW'(int'(RG_RES)) * modulus;
  endfunction

  // Effective size of a descriptor: the curve's for curve operations
  function automatic size_bits_t job_bits(logic uses_curve, logic [3:0] curve,
                                          size_bits_t size_bits);
    return uses_curve ? curve_bits(curve) : size_bits;
  endfunction

  function automatic logic [LenW-1:0] bytes_of(size_bits_t bits);
    return LenW'(bits[SizeBitsW-1:3]) + LenW'(|bits[2:0]);
  endfunction

endpackage
