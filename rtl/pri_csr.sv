// =============================================================================
// pri_csr.sv : register file, error log and interrupts
// =============================================================================

`include "pri_assert.svh"

module pri_csr
  import pri_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset through disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  axil_req_t axil_req_i,
    output axil_rsp_t axil_rsp_o,

    // Rings
    output ring_cfg_t    [NumRings-1:0] ring_cfg_o,
    output ring_ctrl_t   [NumRings-1:0] ring_ctrl_o,
    input  ring_status_t [NumRings-1:0] ring_status_i,
    input  logic         [NumRings-1:0] ring_event_i,
    input  err_event_t                  err_event_i,
    output global_cfg_t                 global_cfg_o,

    // Key slots
    output logic       [NumSlots-1:0] slot_clear_o,
    input  slot_info_t [NumSlots-1:0] slot_info_i,
    input  logic                      key_load_error_i,

    input logic guard_alarm_i,
    input logic engine_ready_i,

    output logic [NumRings-1:0] irq_ring_o,
    output logic                irq_error_o
);

  localparam int unsigned IrqW = 11;
  localparam int unsigned IrqJobFault = 8;
  localparam int unsigned IrqKeyLoad = 9;
  localparam int unsigned IrqAlarm = 10;

  localparam logic [AxilAddrW-1:0] RingEnd = RegRingBase + AxilAddrW'(NumRings * RingStride);
  localparam logic [AxilAddrW-1:0] GrantEnd = RegSlotGrant + AxilAddrW'(4 * NumSlots);

  // ===========================================================================
  // Bus front end
  // ===========================================================================

  logic                 write;
  logic [AxilAddrW-1:0] write_addr;
  logic [AxilDataW-1:0] write_data;
  logic [          3:0] write_strb;
  logic                 write_error;
  logic                 read;
  logic [AxilAddrW-1:0] read_addr;
  logic [AxilDataW-1:0] read_data;
  logic                 read_error;

  pri_csr_axil u_axil (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .axil_req_i   (axil_req_i),
      .axil_rsp_o   (axil_rsp_o),
      .write_o      (write),
      .write_addr_o (write_addr),
      .write_data_o (write_data),
      .write_strb_o (write_strb),
      .write_error_i(write_error),
      .read_o       (read),
      .read_addr_o  (read_addr),
      .read_data_i  (read_data),
      .read_error_i (read_error)
  );

  // ===========================================================================
  // Address decode
  // ===========================================================================

  typedef struct packed {
    logic       mapped;
    logic       ring_reg;
    ring_id_t   ring;
    logic [5:0] offset;
  } decode_t;

  function automatic decode_t decode(logic [AxilAddrW-1:0] addr);
    decode_t       result;
    logic    [8:0] ring_offset;
    result      = '0;
    ring_offset = 9'(addr - RegRingBase);
    if (addr[1:0] != 2'b00) begin
      result.mapped = 1'b0;
    end else if ((addr >= RegRingBase) && (addr < RingEnd)) begin
      result.ring_reg = 1'b1;
      result.ring     = ring_offset[8:6];
      result.offset   = ring_offset[5:0];
      result.mapped   = (ring_offset[5:0] <= RrStatus);
    end else if ((addr >= RegSlotGrant) && (addr < GrantEnd)) begin
      result.mapped = 1'b1;
    end else begin
      result.mapped = addr inside {RegId, RegVersion, RegStatus, RegIrqStatus, RegIrqEnable,
                                   RegWatchdog, RegWidth, RegSlotStatus, RegSlotClear,
                                   RegErrInfo, RegErrCount, RegKeyStatus};
    end
    return result;
  endfunction

  decode_t wdec;
  decode_t rdec;
  logic    write_ok;

  assign wdec        = decode(write_addr);
  assign rdec        = decode(read_addr);
  assign write_error = !wdec.mapped || (write_strb != 4'hf);
  assign read_error  = !rdec.mapped;
  assign write_ok    = write && !write_error;

  logic global_write;

  assign global_write = write_ok && !wdec.ring_reg;

  // ===========================================================================
  // Global registers
  // ===========================================================================

  logic [    IrqW-1:0]               irq_status_q;
  logic [    IrqW-1:0]               irq_enable_q;
  logic [    IrqW-1:0]               irq_set;
  logic [        31:0]               watchdog_q;
  logic [         2:0]               width_q;
  logic [        31:0]               err_info_q;
  logic [        31:0]               err_count_q;
  logic [         7:0]               key_count_q;
  logic                              alarm_q;
  logic [NumSlots-1:0][NumRings-1:0] grant_q;
  logic [NumSlots-1:0]               slot_clear_q;

  always_comb begin
    irq_set = '0;
    irq_set[NumRings-1:0] = ring_event_i;
    irq_set[IrqJobFault] = err_event_i.valid &&
        (status_is_fault(err_event_i.status) || err_event_i.record_failed);
    irq_set[IrqKeyLoad] = key_load_error_i;
    irq_set[IrqAlarm] = guard_alarm_i && !alarm_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      watchdog_q   <= '0;
      width_q      <= 3'd6;
      err_info_q   <= '0;
      err_count_q  <= '0;
      key_count_q  <= '0;
      alarm_q      <= 1'b0;
      grant_q      <= '0;
      slot_clear_q <= '0;
    end else begin
      alarm_q      <= guard_alarm_i;
      slot_clear_q <= '0;

      // A hardware set wins over a software clear in the same cycle
      if (global_write && (write_addr == RegIrqStatus)) begin
        irq_status_q <= (irq_status_q & ~write_data[IrqW-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end

      if (global_write && (write_addr == RegIrqEnable)) irq_enable_q <= write_data[IrqW-1:0];
      if (global_write && (write_addr == RegWatchdog)) watchdog_q <= write_data;
      if (global_write && (write_addr == RegWidth)) width_q <= write_data[2:0];
      if (global_write && (write_addr == RegSlotClear)) slot_clear_q <= write_data[NumSlots-1:0];

      if (err_event_i.valid) begin
        err_info_q <= {
          1'b1,
          3'b000,
          err_event_i.index,
          4'b0000,
          err_event_i.record_failed,
          err_event_i.ring,
          err_event_i.status
        };
      end

      // Any write clears a counter. An event in the same cycle is counted
      // after the clear.
      if (global_write && (write_addr == RegErrCount)) begin
        err_count_q <= 32'(err_event_i.valid);
      end else if (err_event_i.valid && (err_count_q != '1)) begin
        err_count_q <= err_count_q + 1'b1;
      end

      if (global_write && (write_addr == RegKeyStatus)) begin
        key_count_q <= 8'(key_load_error_i);
      end else if (key_load_error_i && (key_count_q != '1)) begin
        key_count_q <= key_count_q + 1'b1;
      end

      for (int unsigned k = 0; k < NumSlots; k++) begin
        if (global_write && (write_addr == RegSlotGrant + AxilAddrW'(4 * k))) begin
          grant_q[k] <= write_data[NumRings-1:0];
        end
      end
    end
  end

  assign global_cfg_o.watchdog_limit = watchdog_q;
  assign global_cfg_o.width          = width_q;
  assign global_cfg_o.grant          = grant_q;
  assign slot_clear_o                = slot_clear_q;

  // ===========================================================================
  // Ring registers
  // ===========================================================================

  logic        [NumRings-1:0][63:6] sq_base_q;
  logic        [NumRings-1:0][63:6] cq_base_q;
  logic        [NumRings-1:0][ 3:0] size_q;
  logic        [NumRings-1:0]       enable_q;
  logic        [NumRings-1:0][ 7:0] weight_q;
  ring_index_t [NumRings-1:0]       sq_tail_q;
  ring_index_t [NumRings-1:0]       cq_head_q;
  ring_ctrl_t  [NumRings-1:0]       ctrl_q;
  ring_index_t [NumRings-1:0]       mask;

  logic        [         3:0]       size_clamped;

  always_comb begin
    if (write_data < RingSizeMin) size_clamped = 4'(RingSizeMin);
    else if (write_data > RingSizeMax) size_clamped = 4'(RingSizeMax);
    else size_clamped = write_data[3:0];
  end

  for (genvar r = 0; r < NumRings; r++) begin : g_ring
    logic reset_index_ok;
    logic ring_write;

    assign ring_write = write_ok && wdec.ring_reg && (wdec.ring == ring_id_t'(r));

    assign mask[r] = ring_index_t'((1 << size_q[r]) - 1);

    // RESET_INDEX acts only on a ring that stays disabled and is idle
    assign reset_index_ok = write_data[2] && !write_data[0] && !enable_q[r] &&
                            !ring_status_i[r].busy;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_base_q[r] <= '0;
        cq_base_q[r] <= '0;
        size_q[r]    <= 4'(RingSizeMin);
        enable_q[r]  <= 1'b0;
        weight_q[r]  <= 8'd1;
        sq_tail_q[r] <= '0;
        cq_head_q[r] <= '0;
        ctrl_q[r]    <= '0;
      end else begin
        ctrl_q[r] <= '0;

        if (ring_write && (wdec.offset == RrSqBaseLo)) sq_base_q[r][31:6] <= write_data[31:6];
        if (ring_write && (wdec.offset == RrSqBaseHi)) sq_base_q[r][63:32] <= write_data;
        if (ring_write && (wdec.offset == RrCqBaseLo)) cq_base_q[r][31:6] <= write_data[31:6];
        if (ring_write && (wdec.offset == RrCqBaseHi)) cq_base_q[r][63:32] <= write_data;
        if (ring_write && (wdec.offset == RrSize) && !enable_q[r]) size_q[r] <= size_clamped;
        if (ring_write && (wdec.offset == RrWeight)) weight_q[r] <= write_data[7:0];
        if (ring_write && (wdec.offset == RrSqTail)) begin
          sq_tail_q[r] <= write_data[RingIndexW-1:0] & mask[r];
        end
        if (ring_write && (wdec.offset == RrCqHead)) begin
          cq_head_q[r] <= write_data[RingIndexW-1:0] & mask[r];
        end

        if (ring_write && (wdec.offset == RrCtrl)) begin
          enable_q[r]           <= write_data[0];
          ctrl_q[r].start       <= write_data[0];
          ctrl_q[r].abort_ring  <= write_data[1];
          ctrl_q[r].reset_index <= reset_index_ok;
          if (reset_index_ok) begin
            sq_tail_q[r] <= '0;
            cq_head_q[r] <= '0;
          end
        end
      end
    end

    assign ring_cfg_o[r].sq_base   = {sq_base_q[r], 6'd0};
    assign ring_cfg_o[r].cq_base   = {cq_base_q[r], 6'd0};
    assign ring_cfg_o[r].size_log2 = size_q[r];
    assign ring_cfg_o[r].enable    = enable_q[r];
    assign ring_cfg_o[r].weight    = weight_q[r];
    assign ring_cfg_o[r].sq_tail   = sq_tail_q[r];
    assign ring_cfg_o[r].cq_head   = cq_head_q[r];
    assign ring_ctrl_o[r]          = ctrl_q[r];
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [NumSlots-1:0] slot_loaded;

  always_comb begin
    for (int unsigned k = 0; k < NumSlots; k++) slot_loaded[k] = slot_info_i[k].loaded;
  end

  always_comb begin
    read_data = '0;
    if (rdec.ring_reg) begin
      case (rdec.offset)
        RrSqBaseLo: read_data = {sq_base_q[rdec.ring][31:6], 6'd0};
        RrSqBaseHi: read_data = sq_base_q[rdec.ring][63:32];
        RrCqBaseLo: read_data = {cq_base_q[rdec.ring][31:6], 6'd0};
        RrCqBaseHi: read_data = cq_base_q[rdec.ring][63:32];
        RrSize:     read_data = 32'(size_q[rdec.ring]);
        RrCtrl:     read_data = 32'(enable_q[rdec.ring]);
        RrWeight:   read_data = 32'(weight_q[rdec.ring]);
        RrSqTail:   read_data = 32'(sq_tail_q[rdec.ring]);
        RrSqHead:   read_data = 32'(ring_status_i[rdec.ring].sq_head);
        RrCqTail:   read_data = 32'(ring_status_i[rdec.ring].cq_tail);
        RrCqHead:   read_data = 32'(cq_head_q[rdec.ring]);
        RrStatus: begin
          read_data = {
            28'd0,
            ring_status_i[rdec.ring].phase,
            ring_status_i[rdec.ring].busy,
            ring_status_i[rdec.ring].stopped,
            enable_q[rdec.ring]
          };
        end
        default:    read_data = '0;
      endcase
    end else if ((read_addr >= RegSlotGrant) && (read_addr < GrantEnd)) begin
      read_data = 32'(grant_q[read_addr[5:2]]);
    end else begin
      case (read_addr)
        RegId:         read_data = IdValue;
        RegVersion:    read_data = VersionValue;
        RegStatus:     read_data = {30'd0, guard_alarm_i, engine_ready_i};
        RegIrqStatus:  read_data = 32'(irq_status_q);
        RegIrqEnable:  read_data = 32'(irq_enable_q);
        RegWatchdog:   read_data = watchdog_q;
        RegWidth:      read_data = 32'(width_q);
        RegSlotStatus: read_data = 32'(slot_loaded);
        RegErrInfo:    read_data = err_info_q;
        RegErrCount:   read_data = err_count_q;
        RegKeyStatus:  read_data = 32'(key_count_q);
        default:       read_data = '0;
      endcase
    end
    if (!rdec.mapped || !read) read_data = '0;
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [IrqW-1:0] irq_active;

  assign irq_active  = irq_status_q & irq_enable_q;
  assign irq_ring_o  = irq_active[NumRings-1:0];
  assign irq_error_o = |irq_active[IrqAlarm:IrqJobFault];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar i = 0; i < IrqW; i++) begin : g_irq_assert
    `PRI_ASSERT(irq_set_wins, irq_set[i] |=> irq_status_q[i])
  end
  `PRI_ASSERT(no_change_on_error, (write && write_error) |=> $stable(ring_cfg_o) && $stable
                                  (global_cfg_o))

endmodule
