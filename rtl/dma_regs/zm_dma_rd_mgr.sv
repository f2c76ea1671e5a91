// ============================================================================
// zm_dma_rd_mgr.sv : AXI read manager with reorder buffer
// ============================================================================

module zm_dma_rd_mgr
  import zm_pkg::*;
  import zm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Clients
    input  logic     [NumRdClients-1:0] req_valid,
    output logic     [NumRdClients-1:0] req_ready,
    input  rd_req_t                     req_data  [NumRdClients],
    output logic     [NumRdClients-1:0] data_valid,
    input  logic     [NumRdClients-1:0] data_ready,
    output rd_data_t                    data_data [NumRdClients],
    output logic     [NumRdClients-1:0] data_last,

    // Control and status
    input  logic     block,
    output logic     idle,
    output logic     drained,
    output logic     err_valid,
    output axi_err_t err_info,

    // AXI read channels
    output logic                    m_axi_arvalid,
    input  logic                    m_axi_arready,
    output logic [  AxiIdWidth-1:0] m_axi_arid,
    output logic [AxiAddrWidth-1:0] m_axi_araddr,
    output logic [             7:0] m_axi_arlen,
    output logic [             2:0] m_axi_arsize,
    output logic [             1:0] m_axi_arburst,
    output logic [             3:0] m_axi_arcache,
    output logic [             2:0] m_axi_arprot,
    input  logic                    m_axi_rvalid,
    output logic                    m_axi_rready,
    input  logic [  AxiIdWidth-1:0] m_axi_rid,
    input  logic [AxiDataWidth-1:0] m_axi_rdata,
    input  logic [             1:0] m_axi_rresp,
    input  logic                    m_axi_rlast
);

  localparam int unsigned Clients = NumRdClients;
  // Four output entries keep one beat per cycle into one client across the
  // three-cycle loop from the pick through the RAM read to the FIFO count
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned OutWidth = $bits(rd_data_t) + 2;
  localparam int unsigned RobDepth = RobSlots * MaxBurstBeats;
  localparam int unsigned RobAddr = $clog2(RobDepth);
  localparam int unsigned BeatWidth = $clog2(MaxBurstBeats);
  localparam int unsigned CountWidth = $clog2(RobSlots + 1);
  // Reorder slots held at most by Gram reloads, and kept for downlink channel reads
  localparam int unsigned ReloadSlots = 8;
  localparam int unsigned DownlinkReserve = 8;
  localparam int unsigned Reload = int'(RD_SPILL);
  localparam int unsigned Downlink = int'(RD_DL_CHAN);

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [BeatWidth-1:0] beat_t;

  // ==========================================================================
  // Burst splitters
  // ==========================================================================
  logic [      Clients-1:0] offer;
  logic [      Clients-1:0] ar_grant;
  logic [BeatAddrWidth-1:0] offer_addr  [Clients];
  logic [              4:0] offer_beats [Clients];
  logic [      Clients-1:0] offer_last;
  logic [     TagWidth-1:0] offer_tag   [Clients];
  logic [      Clients-1:0] split_done;
  logic [              4:0] split_bursts[Clients];
  logic [      Clients-1:0] split_cut;

  for (genvar c = 0; c < Clients; c++) begin : g_split
    zm_dma_split #(
        .TAG_WIDTH(TagWidth)
    ) u_split (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_valid  (req_valid[c]),
        .req_ready  (req_ready[c]),
        .req_addr   (req_data[c].addr),
        .req_beats  (req_data[c].beats),
        .req_tag    (req_data[c].tag),
        .cut        (1'b0),
        .burst_valid(offer[c]),
        .burst_grant(ar_grant[c]),
        .burst_addr (offer_addr[c]),
        .burst_beats(offer_beats[c]),
        .burst_last (offer_last[c]),
        .burst_tag  (offer_tag[c]),
        .done_valid (split_done[c]),
        .done_bursts(split_bursts[c]),
        .done_cut   (split_cut[c])
    );
  end

  // ==========================================================================
  // Slot table
  // ==========================================================================
  logic  [     RobSlots-1:0] free_q;
  logic  [              2:0] slot_client  [RobSlots];
  logic  [     TagWidth-1:0] slot_tag     [RobSlots];
  beat_t                     slot_len     [RobSlots];
  logic  [     RobSlots-1:0] slot_last;
  logic  [BeatAddrWidth-1:0] slot_addr    [RobSlots];
  beat_t                     slot_recv    [RobSlots];
  logic  [     RobSlots-1:0] slot_done_q;
  logic  [     RobSlots-1:0] slot_err_q;
  logic  [     RobSlots-1:0] slot_local_q;

  slot_t                     alloc_slot;
  logic                      grant_load;
  logic                      ar_load;
  logic                      local_load;
  logic  [              2:0] grant_index;
  logic  [     RobSlots-1:0] alloc_mask;
  logic  [     RobSlots-1:0] local_mask;
  logic  [     RobSlots-1:0] release_mask;

  // Lowest free slot
  always_comb begin
    alloc_slot = '0;
    for (int s = RobSlots - 1; s >= 0; s--) begin
      if (free_q[s]) begin
        alloc_slot = slot_t'(s);
      end
    end
  end

  // ==========================================================================
  // Slot shares
  // ==========================================================================
  // A slot is held from the AR load until the pick of its last beat. Every
  // client but the downlink channel leaves its unused reserve free.
  logic [CountWidth-1:0] free_count_q;
  logic [CountWidth-1:0] held_q        [Clients];
  logic [CountWidth-1:0] dl_reserve;
  logic [   Clients-1:0] may_take;
  logic                  slot_release;
  logic [           2:0] release_index;

  // The reduced client sets of the proofs have no downlink channel client
  if (Downlink < Clients) begin : g_dl_reserve
    assign dl_reserve = (held_q[Downlink] >= CountWidth'(DownlinkReserve))
                      ? '0 : CountWidth'(DownlinkReserve) - held_q[Downlink];
  end else begin : g_no_dl_reserve
    assign dl_reserve = '0;
  end

  for (genvar c = 0; c < Clients; c++) begin : g_share
    if (c == Downlink) begin : g_downlink
      assign may_take[c] = (free_count_q != '0);
    end else if (c == Reload) begin : g_reload
      assign may_take[c] = (free_count_q > dl_reserve) && (held_q[c] < CountWidth'(ReloadSlots));
    end else begin : g_other
      assign may_take[c] = (free_count_q > dl_reserve);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held_q[c] <= '0;
      end else if (ar_grant[c] != (slot_release && release_index == 3'(c))) begin
        held_q[c] <= ar_grant[c] ? held_q[c] + 1'b1 : held_q[c] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count_q <= CountWidth'(RobSlots);
    end else if (grant_load != slot_release) begin
      free_count_q <= grant_load ? free_count_q - 1'b1 : free_count_q + 1'b1;
    end
  end

  // ==========================================================================
  // AR arbitration and issue
  // ==========================================================================
  logic [Clients-1:0] ar_last_q;
  logic               ar_valid_q;

  function automatic logic [Clients-1:0] round_robin(logic [Clients-1:0] request,
                                                     logic [Clients-1:0] last);
    logic [Clients-1:0] above;
    logic [Clients-1:0] masked;
    above  = ~((last << 1) - Clients'(1));
    masked = request & above;
    if (masked != '0) begin
      return masked & (~masked + Clients'(1));
    end
    return request & (~request + Clients'(1));
  endfunction

  // While blocked, every burst is answered locally instead of being issued,
  // so that an accepted request is answered in full without a read that
  // would land after the flush
  assign grant_load = rst_n && ((offer & may_take) != '0) && (block || !ar_valid_q || m_axi_arready);
  assign ar_load = grant_load && !block;
  assign local_load = grant_load && block;
  assign ar_grant = grant_load ? round_robin(offer & may_take, ar_last_q) : '0;

  always_comb begin
    grant_index = '0;
    for (int c = 0; c < Clients; c++) begin
      if (ar_grant[c]) begin
        grant_index = 3'(c);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_last_q  <= '0;
    end else begin
      if (grant_load) begin
        ar_last_q <= ar_grant;
      end
      if (ar_load) begin
        ar_valid_q <= 1'b1;
      end else if (m_axi_arready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      m_axi_arid   <= AxiIdWidth'(alloc_slot);
      m_axi_araddr <= {offer_addr[grant_index], 6'd0};
      m_axi_arlen  <= 8'(offer_beats[grant_index] - 5'd1);
    end
  end

  assign m_axi_arvalid = rst_n && ar_valid_q;
  assign m_axi_arsize = 3'd6;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;

  assign alloc_mask = grant_load ? (RobSlots'(1) << alloc_slot) : '0;
  assign local_mask = local_load ? alloc_mask : '0;

  // ==========================================================================
  // Client order queues
  // ==========================================================================
  logic  [Clients-1:0] order_valid;
  logic  [Clients-1:0] order_pop;
  slot_t               order_head  [Clients];

  for (genvar c = 0; c < Clients; c++) begin : g_order
    logic                          order_in_ready;
    logic [$clog2(RobSlots+1)-1:0] order_count;

    zm_fifo #(
        .WIDTH(SlotWidth),
        .DEPTH(RobSlots)
    ) u_order (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ar_grant[c]),
        .in_ready (order_in_ready),
        .in_data  (alloc_slot),
        .out_valid(order_valid[c]),
        .out_ready(order_pop[c]),
        .out_data (order_head[c]),
        .count    (order_count)
    );

    logic unused_order;
    assign unused_order = ^{order_in_ready, order_count, split_done[c], split_bursts[c],
                            split_cut[c]};
  end

  // ==========================================================================
  // R capture
  // ==========================================================================
  logic                     r_valid_q;
  logic  [  AxiIdWidth-1:0] r_id_q;
  logic  [AxiDataWidth-1:0] r_data_q;
  logic  [             1:0] r_resp_q;
  logic                     r_last_q;
  slot_t                    r_slot;
  logic  [    RobSlots-1:0] r_done_mask;

  assign m_axi_rready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      r_id_q   <= m_axi_rid;
      r_data_q <= m_axi_rdata;
      r_resp_q <= m_axi_rresp;
      r_last_q <= m_axi_rlast;
    end
  end

  assign r_slot          = r_id_q[SlotWidth-1:0];
  assign r_done_mask     = (r_valid_q && r_last_q) ? (RobSlots'(1) << r_slot) : '0;

  assign err_valid       = r_valid_q && r_resp_q[1];
  assign err_info.write  = 1'b0;
  assign err_info.source = slot_client[r_slot];
  assign err_info.resp   = r_resp_q;
  assign err_info.addr   = {slot_addr[r_slot], 6'd0};

  // ==========================================================================
  // Reorder RAM
  // ==========================================================================
  logic                    rob_rd_en;
  logic [     RobAddr-1:0] rob_rd_addr;
  logic [AxiDataWidth-1:0] rob_rd_data;

  zm_ram_1r1w #(
      .DEPTH(RobDepth),
      .WIDTH(AxiDataWidth)
  ) u_rob (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (r_valid_q),
      .wr_addr({r_slot, slot_recv[r_slot]}),
      .wr_data(r_data_q),
      .rd_en  (rob_rd_en),
      .rd_addr(rob_rd_addr),
      .rd_data(rob_rd_data)
  );

  // ==========================================================================
  // Read-out arbitration
  // ==========================================================================
  logic  [      Clients-1:0] out_ready_credit;
  logic  [      Clients-1:0] eligible;
  logic  [      Clients-1:0] pick;
  logic                      pick_any;
  logic  [      Clients-1:0] pick_last_q;
  logic  [              2:0] pick_index;
  slot_t                     pick_slot;
  beat_t                     sent_q           [Clients];
  logic                      pick_end;
  logic  [OutCountWidth-1:0] out_count        [Clients];

  logic                      p_valid_q;
  logic  [      RobAddr-1:0] p_addr_q;
  logic  [              2:0] p_client_q;
  logic  [     TagWidth-1:0] p_tag_q;
  logic                      p_last_q;
  logic                      p_err_q;
  logic                      p_local_q;

  logic                      d_valid_q;
  logic  [              2:0] d_client_q;
  logic  [     TagWidth-1:0] d_tag_q;
  logic                      d_last_q;
  logic                      d_err_q;
  logic                      d_local_q;

  // Room for the beats in flight
  for (genvar c = 0; c < Clients; c++) begin : g_elig
    logic [1:0] inflight;
    assign inflight = 2'(p_valid_q && (p_client_q == 3'(c)))
                    + 2'(d_valid_q && (d_client_q == 3'(c)));
    assign out_ready_credit[c] = (OutCountWidth'(out_count[c]) + OutCountWidth'(inflight))
                               < OutCountWidth'(OutDepth);
    assign eligible[c] = order_valid[c] && slot_done_q[order_head[c]] && out_ready_credit[c];
  end

  assign pick     = round_robin(eligible, pick_last_q);
  assign pick_any = (pick != '0);

  always_comb begin
    pick_index = '0;
    for (int c = 0; c < Clients; c++) begin
      if (pick[c]) begin
        pick_index = 3'(c);
      end
    end
  end

  assign pick_slot     = order_head[pick_index];
  assign pick_end      = (sent_q[pick_index] == slot_len[pick_slot]);
  assign order_pop     = pick_any && pick_end ? pick : '0;
  assign release_mask  = (pick_any && pick_end) ? (RobSlots'(1) << pick_slot) : '0;
  assign slot_release  = pick_any && pick_end;
  assign release_index = pick_index;

  // ==========================================================================
  // Pick, RAM read and return stages
  // ==========================================================================
  // The reorder RAM is read from a registered address in the cycle after the
  // pick, because the address fans out to every register-file macro. A slot
  // freed by its last pick cannot be written again before that read, since
  // its next burst is not even issued on AR by then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_last_q <= '0;
      p_valid_q   <= 1'b0;
      d_valid_q   <= 1'b0;
      for (int c = 0; c < Clients; c++) begin
        sent_q[c] <= '0;
      end
    end else begin
      p_valid_q <= pick_any;
      d_valid_q <= p_valid_q;
      if (pick_any) begin
        pick_last_q        <= pick;
        sent_q[pick_index] <= pick_end ? '0 : sent_q[pick_index] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_any) begin
      p_addr_q   <= {pick_slot, sent_q[pick_index]};
      p_client_q <= pick_index;
      p_tag_q    <= slot_tag[pick_slot];
      p_last_q   <= pick_end && slot_last[pick_slot];
      p_err_q    <= slot_err_q[pick_slot];
      p_local_q  <= slot_local_q[pick_slot];
    end
    if (p_valid_q) begin
      d_client_q <= p_client_q;
      d_tag_q    <= p_tag_q;
      d_last_q   <= p_last_q;
      d_err_q    <= p_err_q;
      d_local_q  <= p_local_q;
    end
  end

  assign rob_rd_en   = p_valid_q;
  assign rob_rd_addr = p_addr_q;

  // ==========================================================================
  // Slot state updates
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q       <= '1;
      slot_done_q  <= '0;
      slot_err_q   <= '0;
      slot_local_q <= '0;
      for (int s = 0; s < RobSlots; s++) begin
        slot_recv[s] <= '0;
      end
    end else begin
      free_q      <= (free_q & ~alloc_mask) | release_mask;
      slot_done_q <= (slot_done_q & ~alloc_mask) | r_done_mask | local_mask;
      if (r_valid_q) begin
        slot_recv[r_slot] <= slot_recv[r_slot] + 1'b1;
        if (r_resp_q[1]) begin
          slot_err_q[r_slot] <= 1'b1;
        end
      end
      if (grant_load) begin
        slot_recv[alloc_slot]    <= '0;
        slot_err_q[alloc_slot]   <= local_load;
        slot_local_q[alloc_slot] <= local_load;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_load) begin
      slot_client[alloc_slot] <= grant_index;
      slot_tag[alloc_slot]    <= offer_tag[grant_index];
      slot_len[alloc_slot]    <= beat_t'(offer_beats[grant_index] - 5'd1);
      slot_last[alloc_slot]   <= offer_last[grant_index];
      slot_addr[alloc_slot]   <= offer_addr[grant_index];
    end
  end

  // ==========================================================================
  // Outstanding bursts
  // ==========================================================================
  logic [CountWidth-1:0] outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ar_load != (r_valid_q && r_last_q)) begin
      outstanding_q <= ar_load ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  assign idle = (outstanding_q == '0);

  // ==========================================================================
  // Local answers
  // ==========================================================================
  // Drained once no splitter holds a request and every beat answered locally
  // has been taken by its client
  localparam int unsigned LocalCountWidth = $clog2(RobDepth + 1);

  logic [        Clients-1:0] local_take;
  logic [LocalCountWidth-1:0] local_beats_q;
  logic [LocalCountWidth-1:0] local_added;
  logic [LocalCountWidth-1:0] local_taken;

  assign local_added = local_load ? LocalCountWidth'(offer_beats[grant_index]) : '0;

  always_comb begin
    local_taken = '0;
    for (int c = 0; c < Clients; c++) begin
      local_taken = local_taken + LocalCountWidth'(local_take[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      local_beats_q <= '0;
    end else begin
      local_beats_q <= local_beats_q + local_added - local_taken;
    end
  end

  assign drained = (req_ready == {Clients{1'b1}}) && (local_beats_q == '0);

  logic unused_rd;
  assign unused_rd = ^r_id_q[AxiIdWidth-1:SlotWidth];

  // ==========================================================================
  // Client output queues
  // ==========================================================================
  for (genvar c = 0; c < Clients; c++) begin : g_out
    logic                    push;
    logic                    in_ready;
    logic     [OutWidth-1:0] out_word;
    rd_data_t                beat;

    assign push       = d_valid_q && (d_client_q == 3'(c));
    assign beat.data  = d_local_q ? '0 : rob_rd_data;
    assign beat.error = d_err_q;
    assign beat.tag   = d_tag_q;

    zm_fifo #(
        .WIDTH(OutWidth),
        .DEPTH(OutDepth)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push),
        .in_ready (in_ready),
        .in_data  ({d_local_q, d_last_q, beat}),
        .out_valid(data_valid[c]),
        .out_ready(data_ready[c]),
        .out_data (out_word),
        .count    (out_count[c])
    );

    assign data_data[c]  = out_word[OutWidth-3:0];
    assign data_last[c]  = out_word[OutWidth-2];
    assign local_take[c] = data_valid[c] && data_ready[c] && out_word[OutWidth-1];

    logic unused_out;
    assign unused_out = in_ready;
  end

endmodule
