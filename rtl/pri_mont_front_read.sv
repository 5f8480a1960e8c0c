// =============================================================================
// pri_mont_front_read.sv : array operand reader and half loads
// =============================================================================

`include "pri_assert.svh"

module pri_mont_front_read
  import pri_pkg::*;
  import pri_mont_pkg::*;
#(
    localparam int unsigned IndexW = $clog2(MaxWords),
    localparam int unsigned RowW   = IndexW - 2
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           launch_i,
    // The owner, slot table fields and destinations are not the reader's
    /* verilator lint_off UNUSEDSIGNAL */
    input  mont_cmd_t                      cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           wipe_i,
    output logic                           idle_o,
    output logic                           busy_o,
    // operand-memory port, reads only
    input  logic                           port_busy_i,
    output opmem_port_req_t                opmem_req_o,
    input  opmem_port_gnt_t                opmem_gnt_i,
    input  opmem_port_rsp_t                opmem_rsp_i,
    // result buffers
    input  logic            [         1:0] buffer_valid_i,
    input  opmem_addr_t                    buffer_tag_i   [       2],
    input  logic            [         1:0] writing_i,
    output logic            [         1:0] lock_o,
    output logic                           copy_o,
    output logic                           copy_half_o,
    output logic            [    RowW-1:0] copy_row_o,
    input  word_t                          copy_data_i    [       2][NumBanks],
    // half loads
    output logic            [NumBanks-1:0] load_valid_o   [       2],
    output logic                           load_context_o,
    output operand_sel_e                   load_operand_o,
    output logic            [  IndexW-1:0] load_index_o   [NumBanks],
    output word_t                          load_data_o    [NumBanks],
    output logic            [         1:0] start_o,
    output logic                           start_context_o,
    output core_op_e                       start_op_o,
    output word_count_t                    start_words_o,
    output logic            [         2:0] state_o,
    output logic            [         2:0] state_n_o
);

  localparam int unsigned ReadLat = OpmemReadLat;
  localparam int unsigned RowAddrW = OpmemAddrW - 2;

  typedef enum logic [2:0] {
    RP_IDLE    = 3'd0,
    RP_B_FIRST = 3'd1,
    RP_C_FIRST = 3'd2,
    RP_A       = 3'd3,
    RP_B       = 3'd4,
    RP_C       = 3'd5,
    RP_N       = 3'd6
  } read_phase_e;

  // Everything the return side needs travels with each word, because the
  // next command may be accepted while the last words are still returning.
  typedef struct packed {
    logic                valid;
    logic                copy;
    logic                copy_half;
    operand_sel_e        operand;
    logic [1:0]          halves;
    logic                load_context;
    logic [RowW-1:0]     row;
    logic [NumBanks-1:0] need;
  } read_tag_t;

  // ===========================================================================
  // Command registers
  // ===========================================================================

  read_phase_e                 phase_q;
  (* keep *)logic         [         2:0] phase_n_q;

  logic                        pair_q;
  logic                        context_q;
  logic         [    RowW-1:0] last_row_q;
  logic         [NumBanks-1:0] tail_need_q;
  logic         [         1:0] halves_q;
  logic         [         1:0] b_halves_q;
  mont_src_t                   src_a_q;
  mont_src_t                   src_b_q;
  mont_src_t                   src_c_q;
  logic         [         1:0] lock_q;

  logic         [    RowW-1:0] row_q;
  logic         [RowAddrW-1:0] row_addr_q;
  logic         [NumBanks-1:0] issued_q;

  // ===========================================================================
  // Current row
  // ===========================================================================

  logic                        src_forward;
  logic                        src_half;
  operand_sel_e                operand;
  logic         [         1:0] halves;
  logic         [NumBanks-1:0] need;
  logic                        phase_last_row;

  always_comb begin
    unique case (phase_q)
      RP_B_FIRST, RP_B: begin
        src_forward = src_b_q.forward;
        src_half    = src_b_q.half;
        operand     = OS_B;
        halves      = b_halves_q;
      end
      RP_C_FIRST, RP_C: begin
        src_forward = src_c_q.forward;
        src_half    = src_c_q.half;
        operand     = OS_B;
        halves      = 2'b10;
      end
      RP_N: begin
        src_forward = src_a_q.forward;
        src_half    = src_a_q.half;
        operand     = OS_N;
        halves      = halves_q;
      end
      default: begin
        src_forward = src_a_q.forward;
        src_half    = src_a_q.half;
        operand     = OS_A;
        halves      = halves_q;
      end
    endcase
    need           = (row_q == last_row_q) ? tail_need_q : '1;
    phase_last_row = (phase_q == RP_B_FIRST || phase_q == RP_C_FIRST) || row_q == last_row_q;
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  logic                active;
  logic                copy_go;
  logic                read_go;
  logic [NumBanks-1:0] granted;
  logic [NumBanks-1:0] issue;
  logic                row_done;

  assign active  = phase_q != RP_IDLE && !wipe_i;
  assign copy_go = active && src_forward;
  assign read_go = active && !src_forward && !port_busy_i;

  always_comb begin
    opmem_req_o = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      opmem_req_o[b].valid = read_go && need[b] && !issued_q[b];
      opmem_req_o[b].addr  = {row_addr_q, 2'(b)};
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      granted[b] = opmem_req_o[b].valid && opmem_gnt_i[b];
    end
    issue    = copy_go ? need : granted;
    row_done = copy_go || (read_go && (need & ~issued_q & ~granted) == '0);
  end

  assign copy_o      = copy_go;
  assign copy_half_o = src_half;
  assign copy_row_o  = row_q;

  // ===========================================================================
  // Copy or read
  // ===========================================================================

  // A forwarded source is copied only from a valid buffer that holds its
  // address and is not being written. Any other source, forwarded or not, is
  // read from operand memory, which holds the same words.
  function automatic logic buffer_holds(mont_src_t source, logic [1:0] valid, opmem_addr_t tag[2],
                                        logic [1:0] writing);
    return source.forward && valid[source.half] && tag[source.half] == source.addr &&
        !writing[source.half];
  endfunction

  logic copy_a;
  logic copy_b;
  logic copy_c;

  assign copy_a = buffer_holds(cmd_i.src_a, buffer_valid_i, buffer_tag_i, writing_i);
  assign copy_b = cmd_i.op != MC_MOD_LOAD && buffer_holds(
      cmd_i.src_b, buffer_valid_i, buffer_tag_i, writing_i
  );
  assign copy_c = cmd_i.op == MC_PAIR && buffer_holds(
      cmd_i.src_c, buffer_valid_i, buffer_tag_i, writing_i
  );

  // ===========================================================================
  // Sequence
  // ===========================================================================

  read_phase_e                phase_next;
  logic        [RowAddrW-1:0] next_addr;
  word_count_t                last_word;
  read_phase_e                launch_phase;
  logic        [NumBanks-1:0] launch_tail_need;
  logic        [         1:0] launch_halves;
  logic        [         1:0] launch_b_halves;
  logic        [         1:0] launch_lock;
  logic        [RowAddrW-1:0] launch_addr;

  always_comb begin
    last_word = cmd_i.words - 1'b1;
    launch_phase = (cmd_i.op == MC_MOD_LOAD) ? RP_N : RP_B_FIRST;
    launch_tail_need = 4'b1111 >> (2'd3 - last_word[1:0]);
    launch_addr      = (cmd_i.op == MC_MOD_LOAD) ? cmd_i.src_a.addr[OpmemAddrW-1:2] :
        cmd_i.src_b.addr[OpmemAddrW-1:2];
    launch_halves = cmd_i.slot[1] ? 2'b10 : 2'b01;
    launch_b_halves = launch_halves;
    if ((cmd_i.op == MC_MOD_LOAD && cmd_i.both_halves) || cmd_i.op == MC_PAIR) begin
      launch_halves = 2'b11;
    end
    if (cmd_i.op == MC_PAIR) begin
      launch_b_halves = 2'b01;
    end
    launch_lock = '0;
    if (copy_a) launch_lock[cmd_i.src_a.half] = 1'b1;
    if (copy_b) launch_lock[cmd_i.src_b.half] = 1'b1;
    if (copy_c) launch_lock[cmd_i.src_c.half] = 1'b1;
  end

  always_comb begin
    phase_next = RP_IDLE;
    next_addr  = src_a_q.addr[OpmemAddrW-1:2];
    unique case (phase_q)
      RP_B_FIRST: begin
        phase_next = pair_q ? RP_C_FIRST : RP_A;
        if (pair_q) next_addr = src_c_q.addr[OpmemAddrW-1:2];
      end
      RP_C_FIRST: phase_next = RP_A;
      RP_A: begin
        if (last_row_q != '0) begin
          phase_next = RP_B;
          next_addr  = src_b_q.addr[OpmemAddrW-1:2] + 1'b1;
        end
      end
      RP_B: begin
        if (pair_q) begin
          phase_next = RP_C;
          next_addr  = src_c_q.addr[OpmemAddrW-1:2] + 1'b1;
        end
      end
      default:    phase_next = RP_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q     <= RP_IDLE;
      phase_n_q   <= ~RP_IDLE;
      pair_q      <= 1'b0;
      context_q   <= 1'b0;
      last_row_q  <= '0;
      tail_need_q <= '0;
      halves_q    <= '0;
      b_halves_q  <= '0;
      src_a_q     <= '0;
      src_b_q     <= '0;
      src_c_q     <= '0;
      lock_q      <= '0;
      row_q       <= '0;
      row_addr_q  <= '0;
      issued_q    <= '0;
    end else if (wipe_i) begin
      phase_q   <= RP_IDLE;
      phase_n_q <= ~RP_IDLE;
      lock_q    <= '0;
      issued_q  <= '0;
    end else if (launch_i) begin
      phase_q     <= launch_phase;
      phase_n_q   <= ~launch_phase;
      pair_q      <= cmd_i.op == MC_PAIR;
      context_q   <= cmd_i.slot[0];
      last_row_q  <= RowW'(last_word >> 2);
      tail_need_q <= launch_tail_need;
      halves_q    <= launch_halves;
      b_halves_q  <= launch_b_halves;
      src_a_q     <= '{forward: copy_a, half: cmd_i.src_a.half, addr: cmd_i.src_a.addr};
      src_b_q     <= '{forward: copy_b, half: cmd_i.src_b.half, addr: cmd_i.src_b.addr};
      src_c_q     <= '{forward: copy_c, half: cmd_i.src_c.half, addr: cmd_i.src_c.addr};
      lock_q      <= launch_lock;
      row_q       <= '0;
      row_addr_q  <= launch_addr;
      issued_q    <= '0;
    end else if (row_done) begin
      issued_q <= '0;
      if (phase_last_row) begin
        phase_q    <= phase_next;
        phase_n_q  <= ~phase_next;
        row_q      <= (phase_next == RP_B || phase_next == RP_C) ? RowW'(1) : '0;
        row_addr_q <= next_addr;
        if (phase_next == RP_IDLE) lock_q <= '0;
      end else begin
        row_q      <= row_q + 1'b1;
        row_addr_q <= row_addr_q + 1'b1;
      end
    end else begin
      issued_q <= issued_q | granted;
    end
  end

  // ===========================================================================
  // Return pipeline
  // ===========================================================================

  read_tag_t tag_q      [NumBanks] [ReadLat];
  word_t     copy_word_q[NumBanks];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned i = 0; i < ReadLat; i++) tag_q[b][i] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        tag_q[b][0] <= '0;
        if (issue[b] && !wipe_i) begin
          tag_q[b][0] <= '{
              valid: 1'b1,
              copy: src_forward,
              copy_half: src_half,
              operand: operand,
              halves: halves,
              load_context: context_q,
              row: row_q,
              need: need
          };
        end
        for (int unsigned i = 1; i < ReadLat; i++) begin
          tag_q[b][i] <= wipe_i ? '0 : tag_q[b][i-1];
        end
      end
    end
  end

  // Buffer words are read in the issue cycle and registered once, so they
  // return beside the operand-memory words of the same latency.
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      copy_word_q[b] <= copy_data_i[tag_q[b][0].copy_half][b];
    end
  end

  // ===========================================================================
  // Row assembly
  // ===========================================================================

  // A row goes to the half whole, so each half sees its words in index order
  // even when banks were granted in different cycles.
  read_tag_t                arrive_tag;
  logic      [NumBanks-1:0] arrive;
  word_t                    arrive_word  [NumBanks];
  logic      [NumBanks-1:0] hold_valid_q;
  word_t                    hold_word_q  [NumBanks];
  read_tag_t                hold_tag_q;
  read_tag_t                row_tag;
  logic                     emit;

  always_comb begin
    arrive_tag = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      read_tag_t tag;
      tag            = tag_q[b][ReadLat-1];
      arrive[b]      = tag.valid;
      arrive_word[b] = tag.copy ? copy_word_q[b] : opmem_rsp_i[b].rdata;
      if (tag.valid) arrive_tag = tag;
    end
    row_tag = (hold_valid_q != '0) ? hold_tag_q : arrive_tag;
    emit    = arrive != '0 && (row_tag.need & ~(hold_valid_q | arrive)) == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      hold_tag_q   <= '0;
    end else if (wipe_i || emit) begin
      hold_valid_q <= '0;
    end else if (arrive != '0) begin
      hold_valid_q <= hold_valid_q | arrive;
      hold_tag_q   <= row_tag;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (arrive[b]) hold_word_q[b] <= arrive_word[b];
    end
  end

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      load_valid_o[h] = (emit && row_tag.halves[h] && !wipe_i) ? row_tag.need : '0;
    end
    load_context_o = row_tag.load_context;
    load_operand_o = row_tag.operand;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      load_index_o[b] = {row_tag.row, 2'(b)};
      load_data_o[b]  = hold_valid_q[b] ? hold_word_q[b] : arrive_word[b];
    end
  end

  // ===========================================================================
  // Start
  // ===========================================================================

  logic        [1:0] start_q;
  logic              start_context_q;
  core_op_e          start_op_q;
  word_count_t       start_words_q;

  // The half counts a context's words from its start, so the start goes out
  // before the first word of the command returns.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q         <= '0;
      start_context_q <= 1'b0;
      start_op_q      <= CO_NPRIME;
      start_words_q   <= '0;
    end else begin
      start_q <= '0;
      if (launch_i && !wipe_i) begin
        start_q         <= launch_halves;
        start_context_q <= cmd_i.slot[0];
        start_op_q      <= (cmd_i.op == MC_MOD_LOAD) ? CO_NPRIME : CO_PRODUCT;
        start_words_q   <= cmd_i.words;
      end
    end
  end

  assign start_o         = wipe_i ? '0 : start_q;
  assign start_context_o = start_context_q;
  assign start_op_o      = start_op_q;
  assign start_words_o   = start_words_q;

  // ===========================================================================
  // Status
  // ===========================================================================

  logic tags_busy;

  always_comb begin
    tags_busy = 1'b0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      for (int unsigned i = 0; i < ReadLat; i++) tags_busy = tags_busy || tag_q[b][i].valid;
    end
  end

  assign idle_o    = phase_q == RP_IDLE;
  assign busy_o    = phase_q != RP_IDLE || tags_busy || hold_valid_q != '0 || start_q != '0;
  assign lock_o    = lock_q;
  assign state_o   = phase_q;
  assign state_n_o = phase_n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar b = 0; b < NumBanks; b++) begin : g_return_check
    `PRI_ASSERT(MontReadReturn,
                (tag_q[b][ReadLat-1].valid && !tag_q[b][ReadLat-1].copy) |-> opmem_rsp_i[b].rvalid)
  end
  `PRI_ASSERT(MontLaunchIdle, launch_i |-> phase_q == RP_IDLE)
  `PRI_ASSERT(
      MontReadPort,
      (opmem_req_o[0].valid || opmem_req_o[1].valid || opmem_req_o[2].valid || opmem_req_o[3].valid) |-> !port_busy_i)
  `PRI_ASSERT(
      MontRowOrder,
      (hold_valid_q != '0 && arrive != '0) |-> (arrive_tag.row == hold_tag_q.row && arrive_tag.operand == hold_tag_q.operand))

endmodule
