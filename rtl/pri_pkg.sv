// =============================================================================
// pri_pkg.sv : shared widths, codes and unit interfaces
// =============================================================================

package pri_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned WordW = 64;
  localparam int unsigned NumRings = 8;
  localparam int unsigned RingIdW = 3;
  localparam int unsigned NumSlots = 16;
  localparam int unsigned SlotIdW = 4;
  localparam int unsigned SlotWords = 225;
  localparam int unsigned SlotAddrW = 8;

  localparam int unsigned MaxWords = 64;  // 4,096-bit operands
  localparam int unsigned WordCountW = 7;  // 0..64
  localparam int unsigned SizeBitsW = 13;  // 0..4,096
  localparam int unsigned MinWords = 3;
  localparam int unsigned FieldBitsW = SizeBitsW + 1;  // 0..8,192, twice the largest size

  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankWords = 512;
  localparam int unsigned BankAddrW = 9;
  localparam int unsigned OpmemWords = 2048;
  localparam int unsigned OpmemAddrW = 11;
  localparam int unsigned WindowWords = 1024;
  localparam int unsigned WindowAddrW = 10;
  localparam int unsigned OpmemReadLat = 2;  // grant to read data, in cycles

  localparam int unsigned RingIndexW = 12;  // up to 4,096 entries
  localparam int unsigned RingSizeMin = 2;  // log2 entries
  localparam int unsigned RingSizeMax = 12;

  localparam int unsigned DescBytes = 64;
  localparam int unsigned RecordBytes = 16;
  localparam int unsigned MaxOperandBytes = 512;  // one 4,096-bit field
  localparam int unsigned LenW = 32;  // descriptor length fields

  localparam int unsigned PoolWords = 32;
  localparam int unsigned PoolLevelW = 6;

  localparam int unsigned WidthMin = 2;
  localparam int unsigned WidthMax = 6;

  localparam int unsigned CycleCountW = 32;
  localparam int unsigned StateChkW = 32;

  // AXI4 manager
  localparam int unsigned AxiAddrW = 64;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxiMaxBeats = 16;
  localparam int unsigned AxiReadsOut = 8;
  localparam int unsigned AxiWritesOut = 4;

  // AXI4-Lite subordinate
  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;

  typedef logic [WordW-1:0] word_t;
  typedef logic [OpmemAddrW-1:0] opmem_addr_t;
  typedef logic [WordCountW-1:0] word_count_t;
  typedef logic [SizeBitsW-1:0] size_bits_t;
  typedef logic [FieldBitsW-1:0] field_bits_t;
  typedef logic [RingIdW-1:0] ring_id_t;
  typedef logic [SlotIdW-1:0] slot_id_t;
  typedef logic [RingIndexW-1:0] ring_index_t;

  // ===========================================================================
  // Opcodes, curves, key types
  // ===========================================================================

  typedef enum logic [7:0] {
    OP_RSA_PUB      = 8'h01,
    OP_RSA_CRT      = 8'h02,
    OP_DH           = 8'h03,
    OP_ECDSA_SIGN   = 8'h10,
    OP_ECDSA_VERIFY = 8'h11,
    OP_ECDH         = 8'h12,
    OP_X25519       = 8'h13,
    OP_MOD_MUL      = 8'h20,
    OP_MOD_EXP      = 8'h21,
    OP_MOD_INV      = 8'h22,
    OP_MOD_RED      = 8'h23
  } opcode_e;

  typedef enum logic [3:0] {
    CURVE_P256   = 4'd0,
    CURVE_P384   = 4'd1,
    CURVE_P521   = 4'd2,
    CURVE_X25519 = 4'd3
  } curve_e;

  typedef enum logic [7:0] {
    KEY_NONE    = 8'd0,
    KEY_RSA_CRT = 8'd1,
    KEY_DH      = 8'd2,
    KEY_ECC     = 8'd3,
    KEY_X25519  = 8'd4
  } key_type_e;

  // ===========================================================================
  // Status codes
  // ===========================================================================

  // 0x10..0x3f are input errors, 0x40..0x7f are faults. Faults raise the
  // error interrupt, input errors do not.
  typedef enum logic [7:0] {
    ST_OK          = 8'h00,
    ST_SIG_INVALID = 8'h01,
    ST_SIGN_RETRY  = 8'h02,

    ST_ZERO_MODULUS    = 8'h10,
    ST_EVEN_MODULUS    = 8'h11,
    ST_SIZE_RANGE      = 8'h12,
    ST_OPERAND_RANGE   = 8'h13,
    ST_ZERO_EXPONENT   = 8'h14,
    ST_SCALAR_RANGE    = 8'h15,
    ST_SIG_RANGE       = 8'h16,
    ST_POINT_OFF_CURVE = 8'h17,
    ST_POINT_INFINITY  = 8'h18,
    ST_X25519_ZERO     = 8'h19,
    ST_SLOT_EMPTY      = 8'h1a,
    ST_SLOT_UNGRANTED  = 8'h1b,
    ST_SLOT_TYPE       = 8'h1c,
    ST_RESERVED_BITS   = 8'h1d,
    ST_BAD_OPCODE      = 8'h1e,
    ST_MISALIGNED      = 8'h1f,
    ST_OPERAND_LONG    = 8'h20,
    ST_RESULT_LENGTH   = 8'h21,
    ST_MODULUS_LENGTH  = 8'h22,
    ST_NOT_INVERTIBLE  = 8'h23,
    ST_BAD_CURVE       = 8'h24,

    ST_AXI_READ       = 8'h40,
    ST_AXI_WRITE      = 8'h41,
    ST_OPMEM_PARITY   = 8'h42,
    ST_KEY_PARITY     = 8'h43,
    ST_ENTROPY        = 8'h44,
    ST_ABORTED        = 8'h45,
    ST_WATCHDOG       = 8'h46,
    ST_VERIFY_FAIL    = 8'h47,
    ST_RESULT_RANGE   = 8'h48,
    ST_CURVE_RECHECK  = 8'h49,
    ST_STATE_MISMATCH = 8'h4a,
    ST_SLOT_OWNER     = 8'h4b,
    ST_WINDOW_ADDR    = 8'h4c,
    ST_SECRET_TAG     = 8'h4d
  } status_e;

  function automatic logic status_is_fault(status_e status);
    logic [7:0] code;
    code = status;
    return code inside {[8'h40 : 8'h7f]};
  endfunction

  // ===========================================================================
  // Descriptor and completion record
  // ===========================================================================

  // Descriptor word 0 (little-endian 64-bit words in host memory)
  //   [7:0]   opcode
  //   [11:8]  key slot
  //   [15:12] curve
  //   [28:16] size in bits
  //   [31:29] reserved
  //   [63:32] user tag
  // Word 1 in0 address, word 2 in0 length [31:0] and in1 length [63:32],
  // word 3 in1 address, word 4 in2 address, word 5 in2 length [31:0] and
  // result length [63:32], word 6 result address, word 7 reserved.
  typedef struct packed {
    logic [63:0]     reserved7;
    logic [63:0]     result_addr;
    logic [LenW-1:0] result_len;
    logic [LenW-1:0] in2_len;
    logic [63:0]     in2_addr;
    logic [63:0]     in1_addr;
    logic [LenW-1:0] in1_len;
    logic [LenW-1:0] in0_len;
    logic [63:0]     in0_addr;
    logic [31:0]     tag;
    logic [2:0]      reserved0;
    size_bits_t      size_bits;
    logic [3:0]      curve;
    slot_id_t        slot;
    logic [7:0]      opcode;
  } descriptor_t;

  // Completion record, 16 bytes, little-endian
  //   bytes 0..3   user tag
  //   bytes 4..5   descriptor index
  //   byte  6      status
  //   byte  7      bit 0 phase, bits 7:1 zero
  //   bytes 8..11  compute cycles
  //   byte  12     ring
  //   bytes 13..15 zero
  typedef struct packed {
    logic [23:0] reserved13;
    logic [7:0]  ring;
    logic [31:0] cycles;
    logic [6:0]  reserved7;
    logic        phase;
    logic [7:0]  status;
    logic [15:0] index;
    logic [31:0] tag;
  } record_t;

  // ===========================================================================
  // Operand window layout
  // ===========================================================================

  // Every region is a multiple of four words long and starts on a four-word
  // boundary, so word i of every region sits in bank i mod 4.
  typedef enum logic [4:0] {
    RG_N     = 5'd0,  // modulus (in0)
    RG_A     = 5'd1,  // base, first operand, low half of MOD_RED x (in1)
    RG_B     = 5'd2,  // exponent, second operand, high half of x (in2)
    RG_R2    = 5'd3,  // R^2 mod N
    RG_ACC   = 5'd4,  // accumulator
    RG_TMP   = 5'd5,  // scratch
    RG_RES   = 5'd6,  // result, read by the store stage
    RG_ONE   = 5'd7,  // Montgomery one and scratch
    RG_TABLE = 5'd8   // first entry of the odd-power table
  } region_e;

  localparam int unsigned PublicFixedRegions = 8;

  // Random words of a job, at the top of its window
  localparam int unsigned RandomOffset = WindowWords - PoolWords;

  function automatic word_count_t words_of(size_bits_t bits);
    word_count_t count;
    count = bits[SizeBitsW-1:6] + word_count_t'(|bits[5:0]);
    return (count < word_count_t'(MinWords)) ? word_count_t'(MinWords) : count;
  endfunction

  function automatic word_count_t pad4(word_count_t words);
    return (words + 3) & ~word_count_t'(3);
  endfunction

  function automatic opmem_addr_t region_base(logic window, int unsigned region,
                                              word_count_t words);
    logic [WindowAddrW-1:0] offset;
    offset = WindowAddrW'(region * pad4(words));
    return {window, offset};
  endfunction

  // Prime words of an RSA-CRT key, ceil(ceil(bits / 2) / 64)
  function automatic word_count_t prime_words_of(size_bits_t bits);
    size_bits_t half;
    half = (bits >> 1) + size_bits_t'(bits[0]);
    return half[SizeBitsW-1:6] + word_count_t'(|half[5:0]);
  endfunction

  // Curve operations divide the window into registers of pad4(sn) words.
  // The load stage fills registers 0 to 5 and the constants from register 15
  // up, and the store stage reads registers 3 and 4.
  localparam int unsigned CurveResultReg = 3;
  localparam int unsigned CurveKeyReg = 5;
  localparam int unsigned CurveConstReg = 15;

  function automatic logic is_curve_op(logic [7:0] opcode);
    return opcode inside {OP_ECDSA_SIGN, OP_ECDSA_VERIFY, OP_ECDH, OP_X25519};
  endfunction

  // Window offset of the first key component
  function automatic logic [WindowAddrW-1:0] key_offset(logic [7:0] opcode, size_bits_t bits);
    word_count_t words;
    words = pad4(words_of(bits));
    if (opcode inside {OP_RSA_CRT, OP_DH}) begin
      return WindowAddrW'(words);
    end else if (is_curve_op(opcode)) begin
      return WindowAddrW'(CurveKeyReg * words);
    end
    return WindowAddrW'(int'(RG_TABLE) * words);
  endfunction

  // Window offset of the result region read by the store stage
  function automatic logic [WindowAddrW-1:0] result_offset(logic [7:0] opcode, size_bits_t bits);
    logic [WindowAddrW-1:0] modulus;
    logic [WindowAddrW-1:0] prime;
    modulus = WindowAddrW'(pad4(words_of(bits)));
    prime   = WindowAddrW'(pad4(prime_words_of(bits)));
    if (opcode == OP_RSA_CRT) begin
      return 3 * modulus + 5 * prime + WindowAddrW'(4);
    end else if (opcode == OP_DH) begin
      return 7 * modulus;
    end else if (is_curve_op(opcode)) begin
      return WindowAddrW'(CurveResultReg) * modulus;
    end
    return WindowAddrW'(int'(RG_RES)) * modulus;
  endfunction

  // Largest width whose odd-power table fits beside the fixed regions
  function automatic logic [2:0] max_width(word_count_t words);
    logic [2:0] width;
    width = 3'(WidthMin);
    for (int unsigned candidate = WidthMin; candidate <= WidthMax; candidate++) begin
      if ((PublicFixedRegions + (1 << (candidate - 1))) * pad4(words) <= WindowWords) begin
        width = 3'(candidate);
      end
    end
    return width;
  endfunction

  // Largest width whose table pays for itself on an exponent of this length
  function automatic logic [2:0] exponent_width(size_bits_t bits);
    if (bits <= size_bits_t'(23)) return 3'd2;
    if (bits <= size_bits_t'(79)) return 3'd3;
    if (bits <= size_bits_t'(239)) return 3'd4;
    if (bits <= size_bits_t'(671)) return 3'd5;
    return 3'd6;
  endfunction

  // ===========================================================================
  // Operation table
  // ===========================================================================

  typedef struct packed {
    logic       supported;      // built in this configuration
    logic       uses_slot;
    key_type_e  key_type;
    logic [2:0] inputs;         // which of in0..in2 are read
    logic       result;         // writes a result octet string
    logic       uses_curve;
    size_bits_t size_min;
    size_bits_t size_max;
    logic [5:0] entropy_words;  // random words copied into the window
    logic       double_in1;     // in1 field is twice the size (MOD_RED x)
    logic [2:0] pairs;          // inputs read as two values of F octets
    logic [2:0] digests;        // inputs read as an ECDSA digest
    logic       result_pair;    // result written as two values of F octets
  } op_info_t;

  function automatic op_info_t op_info(logic [7:0] opcode);
    op_info_t info;
    info = '0;
    unique case (opcode)
      OP_RSA_PUB: begin
        info.supported = 1'b1;
        info.inputs    = 3'b111;
        info.result    = 1'b1;
        info.size_min  = 13'd1024;
        info.size_max  = 13'd4096;
      end
      OP_MOD_MUL, OP_MOD_EXP: begin
        info.supported = 1'b1;
        info.inputs    = 3'b111;
        info.result    = 1'b1;
        info.size_min  = 13'd129;
        info.size_max  = 13'd4096;
      end
      OP_MOD_INV, OP_MOD_RED: begin
        info.supported  = 1'b1;
        info.inputs     = 3'b011;
        info.result     = 1'b1;
        info.size_min   = 13'd129;
        info.size_max   = 13'd4096;
        info.double_in1 = (opcode == OP_MOD_RED);
      end
      OP_RSA_CRT: begin
        info.supported     = 1'b1;
        info.uses_slot     = 1'b1;
        info.key_type      = KEY_RSA_CRT;
        info.inputs        = 3'b001;
        info.result        = 1'b1;
        info.size_min      = 13'd1024;
        info.size_max      = 13'd4096;
        info.entropy_words = 6'd2;
      end
      OP_DH: begin
        info.supported     = 1'b1;
        info.uses_slot     = 1'b1;
        info.key_type      = KEY_DH;
        info.inputs        = 3'b001;
        info.result        = 1'b1;
        info.size_min      = 13'd1024;
        info.size_max      = 13'd4096;
        info.entropy_words = 6'd1;
      end
      // ECDSA_SIGN takes sn + 2 random words (random_words below)
      OP_ECDSA_SIGN: begin
        info.supported   = 1'b1;
        info.uses_slot   = 1'b1;
        info.key_type    = KEY_ECC;
        info.inputs      = 3'b001;
        info.digests     = 3'b001;
        info.result      = 1'b1;
        info.result_pair = 1'b1;
        info.uses_curve  = 1'b1;
      end
      OP_ECDSA_VERIFY: begin
        info.supported  = 1'b1;
        info.inputs     = 3'b111;
        info.pairs      = 3'b101;
        info.digests    = 3'b010;
        info.uses_curve = 1'b1;
      end
      OP_ECDH: begin
        info.supported     = 1'b1;
        info.uses_slot     = 1'b1;
        info.key_type      = KEY_ECC;
        info.inputs        = 3'b001;
        info.pairs         = 3'b001;
        info.result        = 1'b1;
        info.uses_curve    = 1'b1;
        info.entropy_words = 6'd1;
      end
      OP_X25519: begin
        info.supported     = 1'b1;
        info.uses_slot     = 1'b1;
        info.key_type      = KEY_X25519;
        info.inputs        = 3'b001;
        info.result        = 1'b1;
        info.uses_curve    = 1'b1;
        info.entropy_words = 6'd4;
      end
      default: info = '0;
    endcase
    return info;
  endfunction

  // ===========================================================================
  // Interface: operand memory
  // ===========================================================================

  // Requesters, highest priority first. The first three are the compute
  // side and may address only the computing window.
  typedef enum logic [2:0] {
    RQ_MONT   = 3'd0,
    RQ_MALU   = 3'd1,
    RQ_RECODE = 3'd2,
    RQ_KEY    = 3'd3,
    RQ_CURVE  = 3'd4,
    RQ_FILL   = 3'd5,
    RQ_DMA    = 3'd6
  } requester_e;

  localparam int unsigned NumRequesters = 7;
  localparam int unsigned NumCompute = 3;

  // One request per lane and cycle. Lane b must address bank b
  // (addr[1:0] == b). Writes by RQ_KEY set the secret tag, every other
  // write clears it. The writes of the array and the ALU carry the parity
  // formed where their result was selected in wparity, which is stored as
  // given. Every other requester's parity is formed from wdata and wparity
  // is unused.
  typedef struct packed {
    logic        valid;
    logic        write;
    opmem_addr_t addr;
    word_t       wdata;
    logic        wparity;
  } opmem_req_t;

  // Read data arrives OpmemReadLat cycles after the grant
  typedef struct packed {
    logic  rvalid;
    word_t rdata;
    logic  parity_error;
    logic  secret;
  } opmem_rsp_t;

  typedef opmem_req_t [NumBanks-1:0] opmem_port_req_t;
  typedef opmem_rsp_t [NumBanks-1:0] opmem_port_rsp_t;
  typedef logic [NumBanks-1:0] opmem_port_gnt_t;

  typedef struct packed {
    logic parity;       // a read found bad parity
    logic window_addr;  // a compute-side request left the computing window
    logic window;       // window of the failing address
  } opmem_fault_t;

  // ===========================================================================
  // Interface: jobs
  // ===========================================================================

  typedef struct packed {
    ring_id_t    ring;
    ring_index_t index;
    logic [31:0] tag;
    opcode_e     opcode;
    curve_e      curve;
    slot_id_t    slot;
    size_bits_t  size_bits;
    word_count_t words;      // s, at least MinWords
    logic [2:0]  width;      // effective window width
    logic        window;
    field_bits_t in0_bits;   // significant bits of each input after load
    field_bits_t in1_bits;
    field_bits_t in2_bits;
  } job_t;

  typedef struct packed {
    logic    valid;
    status_e status;
    logic    range_checked;   // every result compared below its modulus
    logic    range_ok;
    logic    verify_checked;  // verify-after-sign or curve recheck ran
    logic    verify_ok;
  } compute_done_t;

  typedef struct packed {
    logic    valid;
    status_e status;
  } fault_t;

  // Complement-encoded copy of a unit's control state
  typedef struct packed {
    logic [StateChkW-1:0] value;
    logic [StateChkW-1:0] value_n;
  } state_chk_t;

  // Every sequencer has a pair of its own, so no two states share a bit
  typedef enum logic [3:0] {
    SC_RING        = 4'd0,
    SC_MEXP        = 4'd1,
    SC_MONT        = 4'd2,
    SC_MALU        = 4'd3,
    SC_RECODE      = 4'd4,
    SC_KEY         = 4'd5,
    SC_DMA         = 4'd6,
    SC_ECC         = 4'd7,
    SC_MEXP_PRIV   = 4'd8,
    SC_MEXP_LADDER = 4'd9,
    SC_MONT_FRONT  = 4'd10,
    SC_ECC_SLOTS   = 4'd11,
    SC_ECC_PROGRAM = 4'd12,
    SC_ECC_SHAMIR  = 4'd13,
    SC_ECC_WRITER  = 4'd14
  } state_source_e;

  localparam int unsigned NumStateChk = 15;

  // ===========================================================================
  // Interface: pri_mont commands
  // ===========================================================================

  typedef enum logic [1:0] {
    MC_MOD_LOAD = 2'd0,
    MC_MUL      = 2'd1,
    MC_PAIR     = 2'd2,
    MC_CLEAR    = 2'd3
  } mont_op_e;

  typedef enum logic [0:0] {
    OWN_MEXP = 1'b0,
    OWN_ECC  = 1'b1
  } owner_e;

  // ---------------------------------------------------------------------------
  // Chained results
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    CP_SLOT0 = 3'd0,
    CP_SLOT1 = 3'd1,
    CP_SLOT2 = 3'd2,
    CP_SLOT3 = 3'd3,
    CP_ALU   = 3'd4
  } chain_producer_e;

  localparam int unsigned ChainSeqW = 4;
  localparam int unsigned ChainRowW = $clog2(MaxWords / NumBanks);

  typedef logic [ChainSeqW-1:0] chain_seq_t;

  // Names one result: its issuer, where it is produced and the issuer's
  // sequence number
  typedef struct packed {
    owner_e          owner;
    chain_producer_e producer;
    chain_seq_t      seq;
  } chain_tag_t;

  typedef struct packed {
    logic       valid;
    chain_tag_t tag;
  } chain_ref_t;

  // A stored word with the parity formed at its final select
  typedef struct packed {
    logic  parity;
    word_t data;
  } chain_word_t;

  typedef chain_word_t [NumBanks-1:0] chain_row_t;

  // Row request into a result store. store is the slot for the array's
  // stores and the entry for the ALU's.
  typedef struct packed {
    logic                 valid;
    logic [1:0]           store;
    logic [ChainRowW-1:0] row;
  } chain_read_t;

  // Tags of every array slot. last is high in the cycle in which the slot
  // selects the last row of its running product.
  typedef struct packed {
    logic [3:0]       last;
    chain_ref_t [3:0] stored;
    chain_ref_t [3:0] running;
    chain_ref_t [3:0] waiting;
  } mont_chain_status_t;

  // Tags of the ALU. A result of owner o and sequence number q is stored in
  // entry {o, q[0]}.
  typedef struct packed {
    logic             last;
    chain_tag_t       last_tag;
    chain_ref_t [3:0] stored;
    chain_ref_t       running;
    chain_ref_t       waiting;
  } malu_chain_status_t;

  // A slot is {half, context}. s up to 16 runs on any slot, and s from 17
  // to 64 on context 0 of either half.
  //
  // With chain set the source is the stored result of candidate[pick], and
  // the command waits for both candidates. Otherwise it is read from addr,
  // or copied from the last result of half when forward is set and that
  // result was written to addr.
  typedef struct packed {
    logic             chain;
    logic             pick;
    chain_tag_t [1:0] candidate;
    logic             forward;
    logic             half;
    opmem_addr_t      addr;
  } mont_src_t;

  // MC_MOD_LOAD: modulus at src_a into the slot's context, both halves when
  //              both_halves is set (needed before MC_PAIR).
  // MC_MUL:      dest_a = src_a * src_b * R^-1 mod N on the slot.
  // MC_PAIR:     on context slot[0], half 0 computes src_a * src_b into
  //              dest_a and half 1 computes src_a * src_c into dest_b.
  // MC_CLEAR:    zero every context and buffer.
  // Precondition of a product: src_a * src_b < R * N.
  typedef struct packed {
    mont_op_e    op;
    owner_e      owner;
    logic [1:0]  slot;
    logic [1:0]  mod_id;
    logic        both_halves;
    word_count_t words;
    chain_seq_t  seq;
    mont_src_t   src_a;
    mont_src_t   src_b;
    mont_src_t   src_c;
    opmem_addr_t dest_a;
    opmem_addr_t dest_b;
  } mont_cmd_t;

  // ===========================================================================
  // Interface: pri_malu commands
  // ===========================================================================

  typedef enum logic [3:0] {
    MA_LOAD_MOD = 4'd0,  // modulus at src_a into context
    MA_ADD      = 4'd1,  // a + b mod N
    MA_SUB      = 4'd2,  // a - b mod N
    MA_ADD_SUB  = 4'd3,  // a + b - c mod N
    MA_SUB_SUB  = 4'd4,  // a - b - c mod N
    MA_CMP      = 4'd5,  // flags only, a against b, plain integers
    MA_HALVE    = 4'd6,  // a / 2 mod N
    MA_SELECT   = 4'd7,  // select ? b : a, constant time
    MA_ZERO     = 4'd8,  // flags only, a == 0 and a odd
    MA_IMM      = 4'd9,  // word imm_index = imm_value, other words zero
    MA_COPY     = 4'd10  // dest = a
  } malu_op_e;

  // Modular forms take operands below N and return a result below N. A
  // source is read from operand memory at addr, or with chain set copied
  // from the stored result candidate[pick] (forward and half stay zero). The
  // result is tagged {owner, CP_ALU, seq}, and owner is set by the command
  // arbiter.
  typedef struct packed {
    malu_op_e    op;
    owner_e      owner;
    logic        mod_context;
    word_count_t words;
    chain_seq_t  seq;
    mont_src_t   src_a;
    mont_src_t   src_b;
    mont_src_t   src_c;
    opmem_addr_t dest;
    logic        select;
    logic [5:0]  imm_index;
    word_t       imm_value;
  } malu_cmd_t;

  typedef struct packed {
    logic valid;
    logic zero;   // a == 0
    logic odd;    // a[0]
    logic less;   // a < b
    logic equal;  // a == b
  } malu_done_t;

  // ===========================================================================
  // Interface: pri_recode
  // ===========================================================================

  // Exponent scan: binary constant-length-nonzero windows, or canonical
  // signed digits partitioned the same way. Tokens come most significant
  // first. For each token the sequencer squares shift times, then
  // multiplies by x^digit (x^-digit when negative) when digit is nonzero.
  typedef struct packed {
    opmem_addr_t addr;
    size_bits_t  bits;
    logic [2:0]  width;
    logic        signed_digits;
  } scan_req_t;

  typedef struct packed {
    size_bits_t shift;
    logic [5:0] digit;     // odd, below 2^width
    logic       negative;
    logic       last;
  } scan_token_t;

  typedef struct packed {
    opmem_addr_t dest;
    logic [5:0]  count;
  } fill_req_t;

  // Blinding: dest = exponent + random * (modulus - 1) over words + 2 words,
  // the top one zero. A read returns the word at exponent.
  typedef enum logic [0:0] {
    BL_BLIND = 1'b0,
    BL_READ  = 1'b1
  } blind_op_e;

  // A scalar request blinds a secret scalar instead: dest = exponent +
  // (random + constant) * modulus, with the two-word constant c read at
  // constant, over words + 3 words.
  typedef struct packed {
    blind_op_e   op;
    logic        scalar;
    word_count_t words;
    opmem_addr_t exponent;
    opmem_addr_t modulus;
    opmem_addr_t random;
    opmem_addr_t constant;
    opmem_addr_t dest;
  } blind_req_t;

  typedef struct packed {
    logic  valid;
    word_t data;
  } blind_done_t;

  // ===========================================================================
  // Interface: inversion service of pri_mexp for pri_ecc
  // ===========================================================================

  // SV_INV: dest = src^(m - 2) mod m in the Montgomery domain, so a source
  //   x R mod m gives x^-1 R mod m. one holds R mod m and exponent holds
  //   m - 2 as a plain integer of words words, both placed by the curve
  //   constant writer, so the exponent is public. scratch is the first of
  //   SvcScratchRegs registers of pad4(words) words that the service may
  //   overwrite. The service runs on the array slots that the ownership map
  //   gives pri_mexp, with modulus identifier mod_id, and may use the
  //   exponent scan and ALU context 0.
  typedef enum logic [0:0] {SV_INV = 1'b0} svc_op_e;

  localparam int unsigned SvcScratchRegs = 4;

  typedef struct packed {
    svc_op_e     op;
    logic [1:0]  mod_id;
    word_count_t words;
    opmem_addr_t src;
    opmem_addr_t dest;
    opmem_addr_t modulus;
    opmem_addr_t one;
    opmem_addr_t exponent;
    opmem_addr_t scratch;
  } svc_req_t;

  typedef struct packed {
    logic    valid;
    status_e status;
  } svc_done_t;

  // ===========================================================================
  // Curve facts
  // ===========================================================================

  // Words of p, octets of a field element (L) and of one half of a pair
  // input or result (F, L rounded up to 16 octets)
  function automatic word_count_t curve_words(curve_e curve);
    unique case (curve)
      CURVE_P384: return word_count_t'(6);
      CURVE_P521: return word_count_t'(9);
      default:    return word_count_t'(4);
    endcase
  endfunction

  function automatic logic [7:0] curve_octets(curve_e curve);
    unique case (curve)
      CURVE_P384: return 8'd48;
      CURVE_P521: return 8'd66;
      default:    return 8'd32;
    endcase
  endfunction

  function automatic logic [7:0] pair_octets(curve_e curve);
    unique case (curve)
      CURVE_P384: return 8'd48;
      CURVE_P521: return 8'd80;
      default:    return 8'd32;
    endcase
  endfunction

  // Significant bits of p and of n (n is not used for Curve25519)
  function automatic field_bits_t curve_p_bits(curve_e curve);
    unique case (curve)
      CURVE_P384:   return field_bits_t'(384);
      CURVE_P521:   return field_bits_t'(521);
      CURVE_X25519: return field_bits_t'(255);
      default:      return field_bits_t'(256);
    endcase
  endfunction

  function automatic field_bits_t curve_n_bits(curve_e curve);
    unique case (curve)
      CURVE_P384: return field_bits_t'(384);
      CURVE_P521: return field_bits_t'(521);
      default:    return field_bits_t'(256);
    endcase
  endfunction

  // Random words of a job, sn + 2 for ECDSA_SIGN
  function automatic logic [5:0] random_words(logic [7:0] opcode, curve_e curve);
    // Only the random-word count of the table is read
    /* verilator lint_off UNUSEDSIGNAL */
    op_info_t info;
    /* verilator lint_on UNUSEDSIGNAL */
    info = op_info(opcode);
    if (opcode == OP_ECDSA_SIGN) begin
      return 6'(curve_words(curve)) + 6'd2;
    end
    return info.entropy_words;
  endfunction

  // Largest window width of ECDSA_VERIFY, so both point tables fit
  function automatic logic [2:0] curve_max_width(curve_e curve);
    unique case (curve)
      CURVE_P384: return 3'd5;
      CURVE_P521: return 3'd4;
      default:    return 3'd6;
    endcase
  endfunction

  // Result octets of a curve operation: 2F, L or 32
  function automatic logic [7:0] curve_result_octets(logic [7:0] opcode, curve_e curve);
    logic [6:0] half;
    half = 7'(pair_octets(curve));
    if (opcode == OP_ECDSA_SIGN) begin
      return {half, 1'b0};
    end else if (opcode == OP_X25519) begin
      return 8'd32;
    end
    return curve_octets(curve);
  endfunction

  // ===========================================================================
  // Interface: pri_key
  // ===========================================================================

  typedef struct packed {
    logic       loaded;
    key_type_e  key_type;
    size_bits_t size_bits;
    curve_e     curve;
  } slot_info_t;

  // Key-load header beat
  //   [7:0]   key type
  //   [20:8]  size in bits (RSA modulus, DH prime, zero for curves)
  //   [23:21] reserved
  //   [27:24] curve
  //   [31:28] reserved
  //   [39:32] data words that follow
  //   [63:40] reserved
  typedef struct packed {
    logic [23:0] reserved40;
    logic [7:0]  words;
    logic [3:0]  reserved28;
    logic [3:0]  curve;
    logic [2:0]  reserved21;
    size_bits_t  size_bits;
    logic [7:0]  key_type;
  } key_header_t;

  typedef struct packed {
    slot_id_t    slot;
    opmem_addr_t dest;
  } key_xfer_req_t;

  typedef struct packed {
    logic    valid;
    status_e status;
  } unit_done_t;

  // ===========================================================================
  // Interface: pri_dma
  // ===========================================================================

  typedef enum logic [1:0] {
    DK_DESC    = 2'd0,  // 64-byte descriptor to the ring
    DK_OPERAND = 2'd1,  // octet string into operand memory
    DK_RESULT  = 2'd2,  // operand memory out as an octet string
    DK_RECORD  = 2'd3   // 16-byte completion record
  } dma_kind_e;

  // DK_OPERAND: byte_len bytes at host_addr, leading zeros stripped, the
  //   value checked below 2^field_bits, written little-endian to
  //   field_words words from opmem_addr with zero fill.
  // DK_RESULT:  field_words words at opmem_addr scanned for parity and
  //   secret tags, then written as byte_len big-endian bytes.
  typedef struct packed {
    dma_kind_e       kind;
    logic            window;
    ring_id_t        ring;
    logic [63:0]     host_addr;
    logic [LenW-1:0] byte_len;
    field_bits_t     field_bits;
    logic [7:0]      field_words;
    opmem_addr_t     opmem_addr;
    logic [127:0]    record;
  } dma_cmd_t;

  typedef struct packed {
    logic        valid;
    dma_kind_e   kind;
    logic        window;
    ring_id_t    ring;
    status_e     status;
    field_bits_t bits;    // significant bits of an operand
  } dma_rsp_t;

  typedef struct packed {
    logic         valid;
    ring_id_t     ring;
    logic [1:0]   beat;
    logic [127:0] data;
  } desc_beat_t;

  // ===========================================================================
  // Interface: registers and rings
  // ===========================================================================

  typedef struct packed {
    logic [63:0] sq_base;
    logic [63:0] cq_base;
    logic [3:0]  size_log2;
    logic        enable;
    logic [7:0]  weight;
    ring_index_t sq_tail;
    ring_index_t cq_head;
  } ring_cfg_t;

  typedef struct packed {
    logic abort_ring;   // stop the ring and fail its jobs
    logic start;        // CTRL written with ENABLE set
    logic reset_index;  // zero both indices of a disabled, idle ring
  } ring_ctrl_t;

  typedef struct packed {
    ring_index_t sq_head;
    ring_index_t cq_tail;
    logic        stopped;
    logic        busy;
    logic        phase;
  } ring_status_t;

  typedef struct packed {
    logic [31:0]                       watchdog_limit;
    logic [2:0]                        width;
    logic [NumSlots-1:0][NumRings-1:0] grant;
  } global_cfg_t;

  typedef struct packed {
    logic        valid;
    ring_id_t    ring;
    ring_index_t index;
    status_e     status;
    logic        record_failed;
  } err_event_t;

  // ===========================================================================
  // Register map (byte offsets)
  // ===========================================================================

  localparam logic [AxilAddrW-1:0] RegId = 12'h000;
  localparam logic [AxilAddrW-1:0] RegVersion = 12'h004;
  localparam logic [AxilAddrW-1:0] RegStatus = 12'h008;
  localparam logic [AxilAddrW-1:0] RegIrqStatus = 12'h010;
  localparam logic [AxilAddrW-1:0] RegIrqEnable = 12'h014;
  localparam logic [AxilAddrW-1:0] RegWatchdog = 12'h018;
  localparam logic [AxilAddrW-1:0] RegWidth = 12'h01c;
  localparam logic [AxilAddrW-1:0] RegSlotStatus = 12'h020;
  localparam logic [AxilAddrW-1:0] RegSlotClear = 12'h024;
  localparam logic [AxilAddrW-1:0] RegErrInfo = 12'h028;
  localparam logic [AxilAddrW-1:0] RegErrCount = 12'h02c;
  localparam logic [AxilAddrW-1:0] RegKeyStatus = 12'h030;
  localparam logic [AxilAddrW-1:0] RegSlotGrant = 12'h040;  // 16 words
  localparam logic [AxilAddrW-1:0] RegRingBase = 12'h100;  // 8 blocks
  localparam int unsigned RingStride = 'h40;

  localparam logic [5:0] RrSqBaseLo = 6'h00;
  localparam logic [5:0] RrSqBaseHi = 6'h04;
  localparam logic [5:0] RrCqBaseLo = 6'h08;
  localparam logic [5:0] RrCqBaseHi = 6'h0c;
  localparam logic [5:0] RrSize = 6'h10;
  localparam logic [5:0] RrCtrl = 6'h14;
  localparam logic [5:0] RrWeight = 6'h18;
  localparam logic [5:0] RrSqTail = 6'h1c;
  localparam logic [5:0] RrSqHead = 6'h20;
  localparam logic [5:0] RrCqTail = 6'h24;
  localparam logic [5:0] RrCqHead = 6'h28;
  localparam logic [5:0] RrStatus = 6'h2c;

  localparam logic [31:0] IdValue = 32'h5052_4b41;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // ===========================================================================
  // AXI4 and AXI4-Lite channels
  // ===========================================================================

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [3:0]          cache;
    logic [2:0]          prot;
  } axi_ax_t;

  typedef struct packed {
    logic                aw_valid;
    axi_ax_t             aw;
    logic                w_valid;
    logic [AxiDataW-1:0] w_data;
    logic [AxiStrbW-1:0] w_strb;
    logic                w_last;
    logic                b_ready;
    logic                ar_valid;
    axi_ax_t             ar;
    logic                r_ready;
  } axi_req_t;

  typedef struct packed {
    logic                aw_ready;
    logic                w_ready;
    logic                b_valid;
    logic [AxiIdW-1:0]   b_id;
    logic [1:0]          b_resp;
    logic                ar_ready;
    logic                r_valid;
    logic [AxiIdW-1:0]   r_id;
    logic [AxiDataW-1:0] r_data;
    logic [1:0]          r_resp;
    logic                r_last;
  } axi_rsp_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  typedef struct packed {
    logic                 aw_valid;
    logic [AxilAddrW-1:0] aw_addr;
    logic                 w_valid;
    logic [AxilDataW-1:0] w_data;
    logic [3:0]           w_strb;
    logic                 b_ready;
    logic                 ar_valid;
    logic [AxilAddrW-1:0] ar_addr;
    logic                 r_ready;
  } axil_req_t;

  typedef struct packed {
    logic                 aw_ready;
    logic                 w_ready;
    logic                 b_valid;
    logic [1:0]           b_resp;
    logic                 ar_ready;
    logic                 r_valid;
    logic [AxilDataW-1:0] r_data;
    logic [1:0]           r_resp;
  } axil_rsp_t;

endpackage
