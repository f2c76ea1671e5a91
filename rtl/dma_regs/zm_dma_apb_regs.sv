// ============================================================================
// zm_dma_apb_regs.sv : APB register file, interrupts and flush control
// ============================================================================

module zm_dma_apb_regs
  import zm_pkg::*;
  import zm_dma_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // APB4 subordinate
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [ApbAddrWidth-1:0] apb_paddr,
    input  logic [ApbDataWidth-1:0] apb_pwdata,
    input  logic [             3:0] apb_pstrb,
    output logic                    apb_pready,
    output logic [ApbDataWidth-1:0] apb_prdata,
    output logic                    apb_pslverr,
    output logic                    irq,

    // Scheduler control
    output logic                enable,
    output logic                abort_all,
    output logic                abort_tag_valid,
    output logic [TagWidth-1:0] abort_tag,
    output logic                flush_req,
    input  logic                flush_done,
    input  logic                sched_idle,

    // Flush gating of the AXI paths
    output logic flush_active,
    output logic flush_drain,
    input  logic rd_idle,
    input  logic rd_drained,
    input  logic wr_idle,
    input  logic cpl_idle,

    // Rings
    output ring_view_t       ring         [3],
    input  logic       [2:0] ring_head_inc,
    input  logic       [2:0] ring_halt_set,

    // Settings
    output logic [AxiAddrWidth-1:0] spill_base,
    output logic [            15:0] resid_bound,
    output logic [            15:0] pivot_min,
    output logic [             3:0] dl_share,

    // Events
    input logic        ev_cpl_written,
    input logic        ev_slot_drop,
    input logic        ev_input_err,
    input logic        ev_dl_err,
    input logic        ev_ul_job_done,
    input logic        ev_dl_job_done,
    input logic        ev_in_stall,
    input logic        slot_cycles_valid,
    input logic [31:0] slot_cycles,

    // AXI error reports
    input logic     rd_err_valid,
    input axi_err_t rd_err_info,
    input logic     wr_err_valid,
    input axi_err_t wr_err_info
);

  localparam logic [15:0] ResidBoundReset = 16'h0100;
  localparam logic [15:0] PivotMinReset = 16'h0010;
  localparam logic [3:0] DlShareReset = 4'd4;
  localparam logic [NumIntBits-1:0] RingErrBits =
    NumIntBits'((1 << IntUlRingErr) | (1 << IntDlRingErr) | (1 << IntCplRingErr));

  typedef enum logic [1:0] {
    FLUSH_IDLE  = 2'd0,
    FLUSH_DRAIN = 2'd1,
    FLUSH_WAIT  = 2'd2
  } flush_state_e;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  // Read data is taken in every cycle of a transfer and PREADY follows one
  // cycle later, which gives zero wait states except for a setup phase that
  // fell inside reset.
  logic                    captured_q;
  logic                    access;
  logic                    write;
  logic [ApbDataWidth-1:0] read_value;
  logic [ApbDataWidth-1:0] prdata_q;
  logic [             3:0] strb;

  assign apb_pready  = rst_n && captured_q;
  assign apb_pslverr = 1'b0;
  assign apb_prdata  = prdata_q;
  assign access      = apb_psel && apb_penable && apb_pready;
  assign write       = access && apb_pwrite;
  assign strb        = apb_pstrb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      captured_q <= 1'b0;
    end else begin
      captured_q <= apb_psel && !access;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_psel) begin
      prdata_q <= read_value;
    end
  end

  function automatic logic hit(logic [ApbAddrWidth-1:2] offset);
    return write && (apb_paddr[ApbAddrWidth-1:2] == offset);
  endfunction

  // ==========================================================================
  // Control
  // ==========================================================================
  logic                enable_q;
  logic         [ 7:0] tag_q;
  logic                abort_all_q;
  logic                abort_tag_valid_q;
  logic         [ 7:0] abort_tag_q;
  flush_state_e        flush_state_q;
  logic                sched_done_q;
  logic                flush_start;
  logic                flush_end;
  logic         [15:0] ctrl_data;

  assign ctrl_data = apb_pwdata[15:0];
  assign flush_start = hit(
      RegCtrl[ApbAddrWidth-1:2]
  ) && strb[0] && ctrl_data[1] && (flush_state_q == FLUSH_IDLE);
  assign flush_end   = (flush_state_q == FLUSH_WAIT) && (sched_done_q || flush_done)
                       && cpl_idle && wr_idle && rd_drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q          <= 1'b0;
      tag_q             <= '0;
      abort_all_q       <= 1'b0;
      abort_tag_valid_q <= 1'b0;
      abort_tag_q       <= '0;
    end else begin
      abort_all_q       <= 1'b0;
      abort_tag_valid_q <= 1'b0;
      if (hit(RegCtrl[ApbAddrWidth-1:2])) begin
        if (strb[0]) begin
          enable_q <= ctrl_data[0];
        end
        if (strb[1]) begin
          tag_q <= ctrl_data[15:8];
        end
        if (strb[0] && (flush_state_q == FLUSH_IDLE)) begin
          abort_all_q       <= ctrl_data[2];
          abort_tag_valid_q <= ctrl_data[3];
          abort_tag_q       <= strb[1] ? ctrl_data[15:8] : tag_q;
        end
      end
    end
  end

  assign enable          = enable_q;
  assign abort_all       = abort_all_q;
  assign abort_tag_valid = abort_tag_valid_q;
  assign abort_tag       = abort_tag_q;

  // ==========================================================================
  // Flush sequence
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_state_q <= FLUSH_IDLE;
      sched_done_q  <= 1'b0;
    end else begin
      case (flush_state_q)
        FLUSH_IDLE: begin
          sched_done_q <= 1'b0;
          if (flush_start) begin
            flush_state_q <= FLUSH_DRAIN;
          end
        end
        FLUSH_DRAIN: begin
          sched_done_q <= sched_done_q || flush_done;
          if (rd_idle && wr_idle) begin
            flush_state_q <= FLUSH_WAIT;
          end
        end
        default: begin
          sched_done_q <= sched_done_q || flush_done;
          if (flush_end) begin
            flush_state_q <= FLUSH_IDLE;
          end
        end
      endcase
    end
  end

  assign flush_active = (flush_state_q != FLUSH_IDLE);
  assign flush_drain  = (flush_state_q == FLUSH_DRAIN);
  assign flush_req    = flush_active;

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  logic [NumIntBits-1:0] int_status_q;
  logic [NumIntBits-1:0] int_enable_q;
  logic [NumIntBits-1:0] int_set;
  logic [NumIntBits-1:0] int_clear;
  logic [NumIntBits-1:0] int_next;
  logic                  irq_q;

  always_comb begin
    int_set                = '0;
    int_set[IntCompletion] = ev_cpl_written;
    int_set[IntUlRingErr]  = ring_halt_set[RingUl];
    int_set[IntDlRingErr]  = ring_halt_set[RingDl];
    int_set[IntCplRingErr] = ring_halt_set[RingCpl];
    int_set[IntSlotDrop]   = ev_slot_drop;
    int_set[IntInputErr]   = ev_input_err;
    int_set[IntDlErr]      = ev_dl_err;
    int_set[IntFlushDone]  = flush_end;
  end

  assign int_clear = (hit(
      RegIntStatus[ApbAddrWidth-1:2]
  ) && strb[0]) ? apb_pwdata[NumIntBits-1:0] : '0;
  assign int_next = (int_status_q & ~int_clear) | int_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      int_status_q <= int_next;
      if (hit(RegIntEnable[ApbAddrWidth-1:2]) && strb[0]) begin
        int_enable_q <= apb_pwdata[NumIntBits-1:0];
      end
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  assign irq = rst_n && irq_q;

  // ==========================================================================
  // Error capture
  // ==========================================================================
  logic            err_held_q;
  logic     [ 8:0] err_detail_q;
  logic     [63:0] err_addr_q;
  logic            err_take;
  axi_err_t        err_pick;
  logic            err_release;

  assign err_pick    = rd_err_valid ? rd_err_info : wr_err_info;
  assign err_take    = (rd_err_valid || wr_err_valid) && !err_held_q;
  // Any write to INT_STATUS that leaves no ring error standing re-arms capture
  assign err_release = hit(RegIntStatus[ApbAddrWidth-1:2]) && ((int_next & RingErrBits) == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_held_q   <= 1'b0;
      err_detail_q <= '0;
      err_addr_q   <= '0;
    end else begin
      if (err_take) begin
        err_held_q   <= 1'b1;
        err_detail_q <= {err_pick.write, 3'b000, err_pick.source, err_pick.resp};
        err_addr_q   <= err_pick.addr;
      end else if (err_release) begin
        err_held_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Ring registers
  // ==========================================================================
  logic [31:6] base_lo_q [3];
  logic [31:0] base_hi_q [3];
  logic [31:0] size_q    [3];
  logic [15:0] head_q    [3];
  logic [15:0] tail_q    [3];
  logic [15:0] mask_q    [3];
  logic [ 2:0] size_ok_q;

  for (genvar r = 0; r < 3; r++) begin : g_ring
    localparam logic [ApbAddrWidth-1:0] Base = ApbAddrWidth'(RegUlRingBaseLo + 12'h20 * r);
    localparam logic [ApbAddrWidth-1:0] BaseHi = Base + 12'h004;
    localparam logic [ApbAddrWidth-1:0] Size = Base + 12'h008;
    localparam logic [ApbAddrWidth-1:0] Tail = Base + 12'h010;

    logic [31:0] lo_merged;
    logic [31:0] tail_merged;
    logic [31:0] size_next;
    logic        pow2;

    // SIZE, its mask and its check change in the same cycle, so a ring never
    // sees a new size with an old check
    assign lo_merged = merge({base_lo_q[r], 6'd0}, apb_pwdata, strb);
    assign tail_merged = merge({16'd0, tail_q[r]}, apb_pwdata, strb);
    assign size_next = hit(Size[ApbAddrWidth-1:2]) ? merge(size_q[r], apb_pwdata, strb) : size_q[r];
    assign pow2 = ((size_next & (size_next - 32'd1)) == '0);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        base_lo_q[r] <= '0;
        base_hi_q[r] <= '0;
        size_q[r]    <= '0;
        head_q[r]    <= '0;
        tail_q[r]    <= '0;
        mask_q[r]    <= '0;
        size_ok_q[r] <= 1'b0;
      end else begin
        if (hit(Base[ApbAddrWidth-1:2])) begin
          base_lo_q[r] <= lo_merged[31:6];
        end
        if (hit(BaseHi[ApbAddrWidth-1:2])) begin
          base_hi_q[r] <= merge(base_hi_q[r], apb_pwdata, strb);
        end
        if (hit(Tail[ApbAddrWidth-1:2])) begin
          tail_q[r] <= tail_merged[15:0];
        end
        if (ring_head_inc[r]) begin
          head_q[r] <= head_q[r] + 1'b1;
        end
        size_q[r]    <= size_next;
        mask_q[r]    <= size_next[15:0] - 16'd1;
        size_ok_q[r] <= pow2 && (size_next >= 32'd2) && (size_next <= 32'h0001_0000);
      end
    end

    assign ring[r].base    = {base_hi_q[r], base_lo_q[r]};
    assign ring[r].mask    = mask_q[r];
    assign ring[r].size_ok = size_ok_q[r];
    assign ring[r].head    = head_q[r];
    assign ring[r].tail    = tail_q[r];
    assign ring[r].halted  = int_status_q[IntUlRingErr + r];

    logic unused_ring;
    assign unused_ring = ^{lo_merged[5:0], tail_merged[31:16]};
  end

  // ==========================================================================
  // Settings
  // ==========================================================================
  logic [31:6] spill_lo_q;
  logic [31:0] spill_hi_q;
  logic [15:0] resid_bound_q;
  logic [15:0] pivot_min_q;
  logic [ 3:0] dl_share_q;
  logic [31:0] spill_lo_merged;
  logic [31:0] resid_merged;
  logic [31:0] pivot_merged;

  assign spill_lo_merged = merge({spill_lo_q, 6'd0}, apb_pwdata, strb);
  assign resid_merged    = merge({16'd0, resid_bound_q}, apb_pwdata, strb);
  assign pivot_merged    = merge({16'd0, pivot_min_q}, apb_pwdata, strb);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spill_lo_q    <= '0;
      spill_hi_q    <= '0;
      resid_bound_q <= ResidBoundReset;
      pivot_min_q   <= PivotMinReset;
      dl_share_q    <= DlShareReset;
    end else begin
      if (hit(RegSpillBaseLo[ApbAddrWidth-1:2])) begin
        spill_lo_q <= spill_lo_merged[31:6];
      end
      if (hit(RegSpillBaseHi[ApbAddrWidth-1:2])) begin
        spill_hi_q <= merge(spill_hi_q, apb_pwdata, strb);
      end
      if (hit(RegResidBound[ApbAddrWidth-1:2])) begin
        resid_bound_q <= resid_merged[15:0];
      end
      if (hit(RegPivotMin[ApbAddrWidth-1:2])) begin
        pivot_min_q <= pivot_merged[15:0];
      end
      if (hit(RegDlShare[ApbAddrWidth-1:2]) && strb[0]) begin
        dl_share_q <= apb_pwdata[3:0];
      end
    end
  end

  assign spill_base = {spill_hi_q, spill_lo_q, 6'd0};

  logic unused_settings;
  assign unused_settings = ^{spill_lo_merged[5:0], resid_merged[31:16], pivot_merged[31:16],
                             apb_paddr[1:0], ctrl_data[7:4]};
  assign resid_bound = resid_bound_q;
  assign pivot_min = pivot_min_q;
  assign dl_share = dl_share_q;

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic [31:0] cnt_slot_cycles_q;
  logic [31:0] cnt_in_stall_q;
  logic [31:0] cnt_drop_slots_q;
  logic [31:0] cnt_ul_jobs_q;
  logic [31:0] cnt_dl_jobs_q;

  function automatic logic [31:0] bump(logic [31:0] value, logic event_in);
    return (event_in && (value != '1)) ? value + 32'd1 : value;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_slot_cycles_q <= '0;
      cnt_in_stall_q    <= '0;
      cnt_drop_slots_q  <= '0;
      cnt_ul_jobs_q     <= '0;
      cnt_dl_jobs_q     <= '0;
    end else begin
      if (slot_cycles_valid) begin
        cnt_slot_cycles_q <= slot_cycles;
      end
      cnt_in_stall_q   <= bump(cnt_in_stall_q, ev_in_stall);
      cnt_drop_slots_q <= bump(cnt_drop_slots_q, ev_slot_drop);
      cnt_ul_jobs_q    <= bump(cnt_ul_jobs_q, ev_ul_job_done);
      cnt_dl_jobs_q    <= bump(cnt_dl_jobs_q, ev_dl_job_done);
    end
  end

  // ==========================================================================
  // Read multiplexer
  // ==========================================================================
  always_comb begin
    read_value = '0;
    case (apb_paddr[ApbAddrWidth-1:2])
      RegId[ApbAddrWidth-1:2]: read_value = IdValue;
      RegVersion[ApbAddrWidth-1:2]: read_value = {8'(NUM_LAYER), 8'(NUM_ANT), VersionValue};
      RegCtrl[ApbAddrWidth-1:2]: read_value = {16'd0, tag_q, 6'd0, flush_active, enable_q};
      RegStatus[ApbAddrWidth-1:2]:
      read_value = {
        27'd0,
        sched_idle,
        flush_active,
        int_status_q[IntCplRingErr],
        int_status_q[IntDlRingErr],
        int_status_q[IntUlRingErr]
      };
      RegIntStatus[ApbAddrWidth-1:2]: read_value = 32'(int_status_q);
      RegIntEnable[ApbAddrWidth-1:2]: read_value = 32'(int_enable_q);
      RegErrDetail[ApbAddrWidth-1:2]: read_value = {err_held_q, 22'd0, err_detail_q};
      RegErrAddrLo[ApbAddrWidth-1:2]: read_value = err_addr_q[31:0];
      RegErrAddrHi[ApbAddrWidth-1:2]: read_value = err_addr_q[63:32];
      RegUlRingBaseLo[ApbAddrWidth-1:2]: read_value = {base_lo_q[RingUl], 6'd0};
      RegUlRingBaseHi[ApbAddrWidth-1:2]: read_value = base_hi_q[RingUl];
      RegUlRingSize[ApbAddrWidth-1:2]: read_value = size_q[RingUl];
      RegUlRingHead[ApbAddrWidth-1:2]: read_value = 32'(head_q[RingUl]);
      RegUlRingTail[ApbAddrWidth-1:2]: read_value = 32'(tail_q[RingUl]);
      RegDlRingBaseLo[ApbAddrWidth-1:2]: read_value = {base_lo_q[RingDl], 6'd0};
      RegDlRingBaseHi[ApbAddrWidth-1:2]: read_value = base_hi_q[RingDl];
      RegDlRingSize[ApbAddrWidth-1:2]: read_value = size_q[RingDl];
      RegDlRingHead[ApbAddrWidth-1:2]: read_value = 32'(head_q[RingDl]);
      RegDlRingTail[ApbAddrWidth-1:2]: read_value = 32'(tail_q[RingDl]);
      RegCplRingBaseLo[ApbAddrWidth-1:2]: read_value = {base_lo_q[RingCpl], 6'd0};
      RegCplRingBaseHi[ApbAddrWidth-1:2]: read_value = base_hi_q[RingCpl];
      RegCplRingSize[ApbAddrWidth-1:2]: read_value = size_q[RingCpl];
      RegCplRingHead[ApbAddrWidth-1:2]: read_value = 32'(head_q[RingCpl]);
      RegCplRingTail[ApbAddrWidth-1:2]: read_value = 32'(tail_q[RingCpl]);
      RegSpillBaseLo[ApbAddrWidth-1:2]: read_value = {spill_lo_q, 6'd0};
      RegSpillBaseHi[ApbAddrWidth-1:2]: read_value = spill_hi_q;
      RegResidBound[ApbAddrWidth-1:2]: read_value = 32'(resid_bound_q);
      RegPivotMin[ApbAddrWidth-1:2]: read_value = 32'(pivot_min_q);
      RegDlShare[ApbAddrWidth-1:2]: read_value = 32'(dl_share_q);
      RegCntSlotCycles[ApbAddrWidth-1:2]: read_value = cnt_slot_cycles_q;
      RegCntInStall[ApbAddrWidth-1:2]: read_value = cnt_in_stall_q;
      RegCntDropSlots[ApbAddrWidth-1:2]: read_value = cnt_drop_slots_q;
      RegCntUlJobs[ApbAddrWidth-1:2]: read_value = cnt_ul_jobs_q;
      RegCntDlJobs[ApbAddrWidth-1:2]: read_value = cnt_dl_jobs_q;
      default: read_value = '0;
    endcase
  end

endmodule
