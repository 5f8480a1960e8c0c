// =============================================================================
// pri_dma_pkg.sv : local widths, states and burst helper of pri_dma
// =============================================================================

package pri_dma_pkg;

  import pri_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned BeatBytes = AxiDataW / 8;
  localparam int unsigned MaxBytes = 1024;  // MOD_RED in1 at 4,096 bits
  localparam int unsigned ByteLenW = 11;  // 0..1,024
  localparam int unsigned BeatCountW = 7;  // 0..64 beats
  localparam int unsigned BurstLenW = 5;  // 0..16 beats
  localparam int unsigned PageOffsetW = 12;
  localparam int unsigned PageW = AxiAddrW - PageOffsetW;
  localparam int unsigned PageHalfW = PageW / 2;
  localparam int unsigned WordIndexW = 10;  // signed word index inside a transfer
  localparam int unsigned BufferWords = MaxWords;
  localparam int unsigned BufferIndexW = 6;
  localparam int unsigned BitCountW = FieldBitsW;
  localparam int unsigned BusyCountW = 4;
  localparam int unsigned ReadsOutW = 4;
  localparam int unsigned WritesOutW = 3;
  localparam int unsigned CmdQueueDepth = 2;
  localparam int unsigned ReadBurstDepth = 16;
  localparam int unsigned WriteBurstDepth = 4;
  localparam int unsigned BankQueueDepth = 4;
  localparam int unsigned BeatQueueDepth = 4;
  localparam int unsigned DescBeats = 4;
  localparam int unsigned StateW = 14;

  localparam logic [2:0] AxiSize16 = 3'b100;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCacheBufferable = 4'b0011;

  // ===========================================================================
  // Control states
  // ===========================================================================

  typedef enum logic [1:0] {
    AR_IDLE  = 2'd0,
    AR_SETUP = 2'd1,
    AR_ISSUE = 2'd2
  } ar_state_e;

  typedef enum logic [2:0] {
    RD_IDLE  = 3'd0,
    RD_FILL  = 3'd1,
    RD_DATA  = 3'd2,
    RD_FLUSH = 3'd3,
    RD_RSP   = 3'd4
  } rd_state_e;

  typedef enum logic [1:0] {
    UP_IDLE  = 2'd0,
    UP_SETUP = 2'd1,
    UP_FILL  = 2'd2,
    UP_DATA  = 2'd3
  } unpack_phase_e;

  typedef enum logic [2:0] {
    WR_IDLE = 3'd0,
    WR_SCAN = 3'd1,
    WR_SEND = 3'd2,
    WR_ZERO = 3'd3,
    WR_RSP  = 3'd4
  } wr_state_e;

  // ===========================================================================
  // Internal records
  // ===========================================================================

  // Read command as seen by the data side
  typedef struct packed {
    dma_kind_e           kind;
    logic                window;
    ring_id_t            ring;
    logic [ByteLenW-1:0] byte_len;
    field_bits_t         field_bits;
    logic [7:0]          field_words;
    opmem_addr_t         opmem_addr;
  } read_job_t;

  typedef struct packed {
    logic [AxiAddrW-1:0] host_addr;
    read_job_t           job;
  } read_cmd_t;

  typedef struct packed {
    dma_kind_e           kind;
    logic                window;
    ring_id_t            ring;
    logic [AxiAddrW-1:4] host_addr;
    logic [ByteLenW-1:0] byte_len;
    logic [6:0]          field_words;
    opmem_addr_t         opmem_addr;
    logic [AxiDataW-1:0] record;
  } write_cmd_t;

  // Zero beats marks the end of a command cut short by a cancel
  typedef struct packed {
    logic                 last;
    logic [BurstLenW-1:0] beats;
  } read_burst_t;

  typedef struct packed {
    opmem_addr_t addr;
    word_t       data;
  } bank_entry_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
  } write_beat_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Beats of the next burst: at most 16, never past the 4 KiB page
  function automatic logic [BurstLenW-1:0] burst_beats(logic [PageOffsetW-5:0] beat_offset,
                                                       logic [BeatCountW-1:0] remaining);
    logic [8:0] to_page;
    logic [8:0] beats;
    to_page = 9'd256 - 9'(beat_offset);
    beats   = 9'(remaining);
    if (to_page < beats) beats = to_page;
    if (beats > 9'd16) beats = 9'd16;
    return BurstLenW'(beats);
  endfunction

  function automatic logic [BeatCountW-1:0] beats_of(logic [ByteLenW-1:0] byte_len);
    logic [ByteLenW:0] rounded;
    rounded = {1'b0, byte_len} + (ByteLenW + 1)'(BeatBytes - 1);
    return BeatCountW'(rounded >> 4);
  endfunction

  function automatic logic [ByteLenW-1:0] clamp_len(logic [LenW-1:0] byte_len);
    return (byte_len > LenW'(MaxBytes)) ? ByteLenW'(MaxBytes) : ByteLenW'(byte_len);
  endfunction

  function automatic word_t byte_swap(word_t value);
    word_t swapped;
    for (int unsigned i = 0; i < 8; i++) swapped[8*i+:8] = value[8*(7-i)+:8];
    return swapped;
  endfunction

endpackage
