// =============================================================================
// pri_mont_front_read.sv : array operand reader and half loads
// =============================================================================

`include "pri_assert.svh"

module pri_mont_front_read
  import pri_pkg::*;
  import pri_mont_pkg::*;
  import pri_mont_front_pkg::*;
#(
    localparam int unsigned IndexW = $clog2(MaxWords),
    localparam int unsigned RowW   = IndexW - 2
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // launch decision, the view of every command that could launch and the pick
    input  logic                              launch_i,
    input  front_launch_t                     launch_view_i  [NumViews],
    input  logic               [NumViews-1:0] launch_pick_i,
    input  logic                              drop_i,
    input  logic                              port_drop_i,
    output logic                              free_o,
    output logic                              busy_o,
    output logic                              memory_o,
    // slots of the command whose rows are not all requested and granted
    output logic               [         3:0] pending_o,
    // operand-memory port, reads only
    output opmem_port_req_t                   opmem_req_o,
    input  opmem_port_gnt_t                   opmem_gnt_i,
    input  opmem_port_rsp_t                   opmem_rsp_i,
    // result stores and the tags that name them
    output chain_read_t        [         1:0] store_read_o,
    input  chain_row_t         [         1:0] store_row_i,
    output chain_read_t                       malu_read_o,
    input  chain_row_t                        malu_row_i,
    // Stored, running and last tags only
    /* verilator lint_off UNUSEDSIGNAL */
    input  mont_chain_status_t                chain_i,
    input  malu_chain_status_t                malu_chain_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // half loads, one port per half
    output logic               [NumBanks-1:0] load_valid_o   [       2],
    output logic               [         1:0] load_context_o,
    output operand_sel_e                      load_operand_o [       2],
    output logic               [  IndexW-1:0] load_index_o   [       2][NumBanks],
    output word_t                             load_data_o    [       2][NumBanks],
    output logic               [         1:0] start_o,
    output logic                              start_context_o,
    output core_op_e                          start_op_o,
    output word_count_t                       start_words_o,
    output fault_t                            fault_o,
    output logic                              tag_gone_o,
    output logic               [         2:0] state_o,
    output logic               [         2:0] state_n_o
);

  localparam int unsigned ReadLat = OpmemReadLat;
  localparam int unsigned RowAddrW = OpmemAddrW - 2;

  typedef enum logic [2:0] {
    SP_NONE = 3'd0,
    SP_A0   = 3'd1,
    SP_B0   = 3'd2,
    SP_C0   = 3'd3,
    SP_A    = 3'd4,
    SP_B    = 3'd5,
    SP_C    = 3'd6,
    SP_N    = 3'd7
  } step_phase_e;

  typedef struct packed {
    step_phase_e     phase;
    logic [RowW-1:0] row;
  } step_t;

  // What a step delivers, derived from the command
  typedef struct packed {
    logic         memory;
    logic         merged;
    operand_sel_e operand;
    logic [1:0]   halves;
    front_src_t   source;
    front_src_t   source_c;
  } step_info_t;

  // Travels with each memory word to the load port
  typedef struct packed {
    logic            valid;
    operand_sel_e    operand;
    logic [1:0]      halves;
    logic [RowW-1:0] row;
  } read_tag_t;

  // A chained row on its way to one half
  typedef struct packed {
    logic                valid;
    operand_sel_e        operand;
    logic [RowW-1:0]     row;
    logic [NumBanks-1:0] need;
  } path_tag_t;

  // Each function reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  // ===========================================================================
  // Step order
  // ===========================================================================

  function automatic logic [RowW-1:0] last_row(front_launch_t cmd);
    return RowW'((cmd.words - 1'b1) >> 2);
  endfunction

  function automatic logic exception_order(front_launch_t cmd);
    return cmd.op == CO_PRODUCT && cmd.a.kind != RK_MEMORY && cmd.b.kind == RK_MEMORY;
  endfunction

  // B and C share a cycle when both are chained and at most one can name
  // the ALU, which has one row port. Candidates decide it, never the pick.
  function automatic logic merged_pair(front_launch_t cmd);
    return cmd.pair && cmd.b.kind != RK_MEMORY && cmd.c.kind != RK_MEMORY && !(cmd.b.alu && cmd.c.alu);
  endfunction

  function automatic step_t first_step(front_launch_t cmd);
    step_t step;
    step = '{phase: SP_B0, row: '0};
    if (exception_order(cmd)) step = '{phase: SP_A0, row: '0};
    if (cmd.op == CO_NPRIME) step = '{phase: SP_N, row: '0};
    return step;
  endfunction

  // One result and one return, so that coverage counts every arm
  function automatic step_t next_step(front_launch_t cmd, step_t step);
    logic  [RowW-1:0] last;
    logic             split;
    logic             skip_a0;
    step_t            result;
    last    = last_row(cmd);
    split   = cmd.pair && !merged_pair(cmd);
    skip_a0 = exception_order(cmd);
    result  = '{phase: SP_NONE, row: '0};
    unique case (step.phase)
      SP_A0:   result = '{phase: SP_B0, row: '0};
      SP_B0: begin
        if (split) result = '{phase: SP_C0, row: '0};
        else if (!skip_a0) result = '{phase: SP_A, row: '0};
        else if (last != '0) result = '{phase: SP_A, row: RowW'(1)};
      end
      SP_C0: begin
        if (!skip_a0) result = '{phase: SP_A, row: '0};
        else if (last != '0) result = '{phase: SP_A, row: RowW'(1)};
      end
      SP_A: begin
        if (step.row != last) result = '{phase: SP_A, row: step.row + 1'b1};
        else if (last != '0) result = '{phase: SP_B, row: RowW'(1)};
      end
      SP_B: begin
        if (step.row != last) result = '{phase: SP_B, row: step.row + 1'b1};
        else if (split) result = '{phase: SP_C, row: RowW'(1)};
      end
      SP_C: begin
        if (step.row != last) result = '{phase: SP_C, row: step.row + 1'b1};
      end
      SP_N: begin
        if (step.row != last) result = '{phase: SP_N, row: step.row + 1'b1};
      end
      default: result = '{phase: SP_NONE, row: '0};
    endcase
    return result;
  endfunction

  function automatic step_info_t step_info(front_launch_t cmd, step_t step);
    step_info_t info;
    info          = '0;
    info.merged   = merged_pair(cmd);
    info.source_c = cmd.c;
    unique case (step.phase)
      SP_A0, SP_A: begin
        info.operand = OS_A;
        info.halves  = cmd.halves;
        info.source  = cmd.a;
        info.merged  = 1'b0;
      end
      SP_B0, SP_B: begin
        info.operand = OS_B;
        info.halves  = cmd.pair ? 2'b01 : cmd.halves;
        info.source  = cmd.b;
      end
      SP_C0, SP_C: begin
        info.operand = OS_B;
        info.halves  = 2'b10;
        info.source  = cmd.c;
        info.merged  = 1'b0;
      end
      default: begin
        info.operand = OS_N;
        info.halves  = cmd.halves;
        info.source  = cmd.a;
        info.merged  = 1'b0;
      end
    endcase
    if (step.phase == SP_B0 || step.phase == SP_B) info.merged = info.merged && cmd.pair;
    else info.merged = 1'b0;
    info.memory = step.phase != SP_NONE && info.source.kind == RK_MEMORY;
    return info;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Launch
  // ===========================================================================

  // The first steps and the first memory request of every view are formed
  // ahead of the launch register, so the launch cycle only picks them and no
  // step or address logic lies between the pick and the memory port.
  typedef struct packed {
    logic                memory;
    logic [RowAddrW-1:0] addr;
    logic [NumBanks-1:0] need;
  } request_t;

  typedef struct packed {
    step_t    cur;
    step_t    next;
    request_t request;
  } launch_step_t;

  function automatic request_t request_at(front_launch_t cmd, step_t step);
    request_t   request;
    /* verilator lint_off UNUSEDSIGNAL */
    step_info_t info;
    /* verilator lint_on UNUSEDSIGNAL */
    info           = step_info(cmd, step);
    request.memory = step.phase != SP_NONE && info.memory;
    request.addr   = info.source.addr[OpmemAddrW-1:2] + RowAddrW'(step.row);
    request.need   = '1;
    if (step.row == last_row(cmd)) request.need = 4'b1111 >> (2'd3 - 2'(cmd.words - 1'b1));
    return request;
  endfunction

  function automatic launch_step_t launch_step(front_launch_t cmd);
    launch_step_t  launch;
    step_t         first;
    front_launch_t following;
    first = first_step(cmd);
    if (step_info(cmd, first).memory) begin
      launch.cur  = '0;
      launch.next = first;
    end else begin
      launch.cur  = first;
      launch.next = next_step(cmd, first);
    end
    // The first steps reach row 1 at most, so every source's row address and
    // the one after it are added ahead of the step choice.
    following                        = cmd;
    following.a.addr[OpmemAddrW-1:2] = cmd.a.addr[OpmemAddrW-1:2] + 1'b1;
    following.b.addr[OpmemAddrW-1:2] = cmd.b.addr[OpmemAddrW-1:2] + 1'b1;
    following.c.addr[OpmemAddrW-1:2] = cmd.c.addr[OpmemAddrW-1:2] + 1'b1;
    launch.request                   = request_at(cmd, '{phase: launch.next.phase, row: '0});
    launch.request.need              = request_at(cmd, launch.next).need;
    if (launch.next.row != '0) begin
      launch.request.addr = request_at(following, '{phase: launch.next.phase, row: '0}).addr;
    end
    return launch;
  endfunction

  logic                         launch_q;
  front_launch_t                launch_view_q [NumViews];
  launch_step_t                 launch_step_q [NumViews];
  logic          [NumViews-1:0] launch_pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q      <= 1'b0;
      launch_view_q <= '{default: front_launch_t'('0)};
      launch_step_q <= '{default: launch_step_t'('0)};
      launch_pick_q <= '0;
    end else begin
      launch_q      <= launch_i;
      launch_view_q <= launch_view_i;
      launch_pick_q <= launch_pick_i;
      for (int unsigned v = 0; v < NumViews; v++) launch_step_q[v] <= launch_step(launch_view_i[v]);
    end
  end

  front_launch_t launch_cmd;
  launch_step_t  launch_first;

  always_comb begin
    launch_cmd   = '0;
    launch_first = '0;
    for (int unsigned v = 0; v < NumViews; v++) begin
      if (launch_pick_q[v]) begin
        launch_cmd   = launch_cmd | launch_view_q[v];
        launch_first = launch_first | launch_step_q[v];
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  front_launch_t                cmd_q;
  step_t                        cur_q;
  logic                         cur_read_q;
  step_t                        next_q;
  logic          [NumBanks-1:0] issued_q;
  logic                         memory_q;
  (* keep *)logic          [         2:0] phase_n_q;

  // The launch cycle works from the new command before it is registered
  front_launch_t                cmd;
  step_t                        cur;
  logic                         cur_read;
  step_t                        next;
  logic          [NumBanks-1:0] issued;

  always_comb begin
    if (launch_q) begin
      cmd      = launch_cmd;
      cur      = launch_first.cur;
      cur_read = 1'b0;
      next     = launch_first.next;
      issued   = '0;
    end else begin
      cmd      = cmd_q;
      cur      = cur_q;
      cur_read = cur_read_q;
      next     = next_q;
      issued   = issued_q;
    end
  end

  step_info_t cur_info;
  // The source of the next step matters only for its address
  /* verilator lint_off UNUSEDSIGNAL */
  step_info_t next_info;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cur_info  = step_info(cmd, cur);
  assign next_info = step_info(cmd, next);

  // ===========================================================================
  // Chained rows
  // ===========================================================================

  // The current step is read from its store and lands a cycle later. A
  // memory step needs no read here, it was requested a cycle ahead.
  logic                read_now;
  logic [NumBanks-1:0] row_need;
  logic                cur_last;

  assign cur_last = cur.row == last_row(cmd);
  assign read_now = !drop_i && cur.phase != SP_NONE && !cur_read && !cur_info.memory;

  always_comb begin
    row_need = '1;
    if (cur_last) row_need = 4'b1111 >> (2'd3 - 2'(cmd.words - 1'b1));
  end

  front_src_t lane_source[2];

  assign lane_source[0] = cur_info.source;
  assign lane_source[1] = cur_info.source_c;

  always_comb begin
    malu_read_o = '0;
    for (int unsigned l = 0; l < 2; l++) begin
      logic want;
      want = read_now && (l == 0 || cur_info.merged);
      store_read_o[l] = '{
          valid: want && lane_source[l].kind == RK_STORE,
          store: lane_source[l].store,
          row: cur.row
      };
      if (want && lane_source[l].kind == RK_ALU) begin
        malu_read_o = '{valid: 1'b1, store: lane_source[l].store, row: cur.row};
      end
    end
  end

  // The tag is compared at every row, so a result replaced while its rows
  // are still being copied fails the job instead of feeding a wrong word.
  logic [1:0] tag_gone;

  always_comb begin
    for (int unsigned l = 0; l < 2; l++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      front_src_t       source;
      /* verilator lint_on UNUSEDSIGNAL */
      logic       [1:0] slot;
      logic             held;
      source = lane_source[l];
      slot   = source.store;
      if (source.kind == RK_ALU) begin
        held = (malu_chain_i.stored[slot].valid && malu_chain_i.stored[slot].tag == source.tag) ||
            (malu_chain_i.last && malu_chain_i.last_tag == source.tag);
      end else begin
        held = (chain_i.stored[slot].valid && chain_i.stored[slot].tag == source.tag) ||
            (chain_i.last[slot] && chain_i.running[slot].tag == source.tag);
      end
      tag_gone[l] = read_now && (l == 0 || cur_info.merged) && source.check && !held;
    end
  end

  path_tag_t  path_q    [2];
  chain_row_t path_row_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_q <= '{default: path_tag_t'('0)};
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        path_q[h] <= '0;
        if (read_now && cur_info.halves[h]) begin
          path_q[h] <= '{valid: 1'b1, operand: cur_info.operand, row: cur.row, need: row_need};
        end
        if (read_now && cur_info.merged && h == 1) begin
          path_q[h] <= '{valid: 1'b1, operand: OS_B, row: cur.row, need: row_need};
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned h = 0; h < 2; h++) begin
      logic lane;
      lane = h == 1 && cur_info.merged;
      path_row_q[h] <= (lane_source[lane].kind == RK_ALU) ? malu_row_i : store_row_i[lane];
    end
  end

  // ===========================================================================
  // Memory rows
  // ===========================================================================

  logic                request_now;
  logic [RowAddrW-1:0] request_addr;
  logic [NumBanks-1:0] request_need;
  logic [NumBanks-1:0] granted;
  logic                request_done;

  assign request_now = !port_drop_i && memory_o;

  // The request of the next step is registered with it, and at a launch it
  // comes from the pick, so no step or address logic lies ahead of the port.
  request_t request_q;
  request_t request;

  assign request      = launch_q ? launch_first.request : request_q;
  assign request_addr = request.addr;
  assign request_need = request.need;

  always_comb begin
    opmem_req_o = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      opmem_req_o[b].valid = request_now && request_need[b] && !issued[b];
      opmem_req_o[b].addr  = {request_addr, 2'(b)};
      granted[b]           = opmem_req_o[b].valid && opmem_gnt_i[b];
    end
    request_done = !request_now || (request_need & ~issued & ~granted) == '0;
  end

  read_tag_t tag_q[NumBanks][ReadLat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned i = 0; i < ReadLat; i++) tag_q[b][i] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        tag_q[b][0] <= '0;
        if (granted[b] && !drop_i) begin
          tag_q[b][0] <= '{
              valid: 1'b1,
              operand: next_info.operand,
              halves: next_info.halves,
              row: next.row
          };
        end
        for (int unsigned i = 1; i < ReadLat; i++) tag_q[b][i] <= drop_i ? '0 : tag_q[b][i-1];
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  logic  advance;
  logic  active;
  step_t after_next;

  assign active     = cur.phase != SP_NONE || next.phase != SP_NONE;
  assign advance    = request_done;
  assign after_next = next_step(cmd, next);

  request_t request_d;

  always_comb begin
    if (drop_i) request_d = request_at(cmd_q, '0);
    else if (!active || (advance && next.phase == SP_NONE)) request_d = request_at(cmd, '0);
    else if (advance) request_d = request_at(cmd, after_next);
    else request_d = request;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q      <= '0;
      cur_q      <= '0;
      cur_read_q <= 1'b0;
      next_q     <= '0;
      request_q  <= '{memory: 1'b0, addr: '0, need: '1};
      issued_q   <= '0;
      memory_q   <= 1'b0;
      phase_n_q  <= ~3'(SP_NONE);
    end else if (drop_i) begin
      request_q  <= request_d;
      cur_q      <= '0;
      cur_read_q <= 1'b0;
      next_q     <= '0;
      issued_q   <= '0;
      memory_q   <= 1'b0;
      phase_n_q  <= ~3'(SP_NONE);
    end else begin
      cmd_q     <= cmd;
      request_q <= request_d;
      memory_q  <= request_now;
      if (!active) begin
        cur_q     <= '0;
        next_q    <= '0;
        phase_n_q <= ~3'(SP_NONE);
      end else if (advance) begin
        cur_q      <= next;
        cur_read_q <= next_info.memory;
        next_q     <= (next.phase == SP_NONE) ? '0 : after_next;
        issued_q   <= '0;
        phase_n_q  <= ~3'(next.phase);
      end else begin
        cur_q      <= cur;
        cur_read_q <= 1'b1;
        next_q     <= next;
        issued_q   <= issued | granted;
        phase_n_q  <= ~3'(cur.phase);
      end
    end
  end

  // A new command lands its first chained row a cycle after its launch, so
  // the last memory row of the previous one must be requested two cycles
  // before.
  assign free_o   = cur_q.phase == SP_NONE && next_q.phase == SP_NONE && !memory_q && !launch_q;
  // The port's owner is chosen without the halt, which reaches only the
  // valid bits, so that it stays off the multiplexer of the request fields
  assign memory_o = request.memory;

  // The launched command keeps its own slots pending until its last step has
  // been requested and granted
  always_comb begin
    pending_o = '0;
    for (int unsigned h = 0; h < 2; h++) begin
      if (next.phase != SP_NONE && cmd.halves[h]) pending_o[2*h+32'(cmd.context_id)] = 1'b1;
    end
  end

  // ===========================================================================
  // Load ports
  // ===========================================================================

  logic [1:0] chain_land;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      chain_land[h]     = path_q[h].valid && !port_drop_i;
      load_valid_o[h]   = chain_land[h] ? path_q[h].need : '0;
      load_operand_o[h] = path_q[h].operand;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        read_tag_t tag;
        tag                = tag_q[b][ReadLat-1];
        load_index_o[h][b] = {path_q[h].row, 2'(b)};
        load_data_o[h][b]  = path_row_q[h][b].data;
        if (!chain_land[h] && tag.valid && tag.halves[h] && !port_drop_i) begin
          load_valid_o[h][b] = 1'b1;
          load_operand_o[h]  = tag.operand;
          load_index_o[h][b] = {tag.row, 2'(b)};
          load_data_o[h][b]  = opmem_rsp_i[b].rdata;
        end
      end
    end
  end

  // ===========================================================================
  // Start
  // ===========================================================================

  logic        [1:0] start_q;
  logic              start_context_q;
  core_op_e          start_op_q;
  word_count_t       start_words_q;
  logic              context_q;

  // The half counts a context's words from its start, so the start goes out
  // no later than the first row of the command.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q         <= '0;
      start_context_q <= 1'b0;
      start_op_q      <= CO_NPRIME;
      start_words_q   <= '0;
      context_q       <= 1'b0;
    end else begin
      start_q <= '0;
      if (launch_q && !drop_i) begin
        start_q         <= launch_cmd.halves;
        start_context_q <= launch_cmd.context_id;
        start_op_q      <= launch_cmd.op;
        start_words_q   <= launch_cmd.words;
        context_q       <= launch_cmd.context_id;
      end
    end
  end

  assign start_o         = drop_i ? '0 : start_q;
  assign start_context_o = start_context_q;
  assign start_op_o      = start_op_q;
  assign start_words_o   = start_words_q;
  assign load_context_o  = {context_q, context_q};

  // ===========================================================================
  // Faults
  // ===========================================================================

  logic [1:0] parity_bad;

  always_comb begin
    for (int unsigned h = 0; h < 2; h++) begin
      parity_bad[h] = 1'b0;
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (chain_land[h] && path_q[h].need[b] &&
            path_row_q[h][b].parity != ^path_row_q[h][b].data) begin
          parity_bad[h] = 1'b1;
        end
      end
    end
  end

  fault_t fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
    end else begin
      fault_q <= '0;
      if (parity_bad != '0) fault_q <= '{valid: 1'b1, status: ST_OPMEM_PARITY};
      if (tag_gone != '0) fault_q <= '{valid: 1'b1, status: ST_SLOT_OWNER};
    end
  end

  assign fault_o    = fault_q;
  assign tag_gone_o = tag_gone != '0;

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

  assign busy_o    = !free_o || tags_busy || path_q[0].valid || path_q[1].valid || start_q != '0;
  assign state_o   = cur_q.phase;
  assign state_n_o = phase_n_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar b = 0; b < NumBanks; b++) begin : g_return_check
    `PRI_ASSERT(MontReadReturn, tag_q[b][ReadLat-1].valid |-> opmem_rsp_i[b].rvalid)
  end
  for (genvar h = 0; h < 2; h++) begin : g_land_check
    `PRI_ASSERT(MontLandOnce,
                path_q[h].valid |-> !(tag_q[0][ReadLat-1].valid && tag_q[0][ReadLat-1].halves[h]) &&
                !(tag_q[1][ReadLat-1].valid && tag_q[1][ReadLat-1].halves[h]) &&
                !(tag_q[2][ReadLat-1].valid && tag_q[2][ReadLat-1].halves[h]) &&
                !(tag_q[3][ReadLat-1].valid && tag_q[3][ReadLat-1].halves[h]))
  end
  `PRI_ASSERT(MontLaunchPick, $onehot(launch_pick_i))
  // The request at the port, picked at a launch or registered after it, is
  // the one that the command's next step names
  `PRI_ASSERT(MontRequestAhead, request == request_at(cmd, next))
  `PRI_ASSERT(MontLaunchFree,
              launch_q |-> cur_q.phase == SP_NONE && next_q.phase == SP_NONE && !memory_q)

endmodule
