// ============================================================================
// zm_dma_wr_mgr.sv : AXI write manager for two sources
// ============================================================================

module zm_dma_wr_mgr
  import zm_pkg::*;
  import zm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sources, 0 completion records, 1 spill
    input  logic     [1:0] req_valid,
    output logic     [1:0] req_ready,
    input  wr_req_t        req_data  [2],
    input  logic     [1:0] data_valid,
    output logic     [1:0] data_ready,
    input  wr_data_t       data_data [2],
    output logic     [1:0] rsp_valid,
    input  logic     [1:0] rsp_ready,
    output logic     [1:0] rsp_error,

    // Control and status
    input  logic     [1:0] block,
    input  logic           discard,
    output logic           idle,
    output logic           err_valid,
    output axi_err_t       err_info,

    // AXI write channels
    output logic                    m_axi_awvalid,
    input  logic                    m_axi_awready,
    output logic [  AxiIdWidth-1:0] m_axi_awid,
    output logic [AxiAddrWidth-1:0] m_axi_awaddr,
    output logic [             7:0] m_axi_awlen,
    output logic [             2:0] m_axi_awsize,
    output logic [             1:0] m_axi_awburst,
    output logic [             3:0] m_axi_awcache,
    output logic [             2:0] m_axi_awprot,
    output logic                    m_axi_wvalid,
    input  logic                    m_axi_wready,
    output logic [AxiDataWidth-1:0] m_axi_wdata,
    output logic [AxiStrbWidth-1:0] m_axi_wstrb,
    output logic                    m_axi_wlast,
    input  logic                    m_axi_bvalid,
    output logic                    m_axi_bready,
    input  logic [  AxiIdWidth-1:0] m_axi_bid,
    input  logic [             1:0] m_axi_bresp
);

  localparam int unsigned Sources = 2;
  localparam int unsigned Spill = 1;
  localparam int unsigned RecDepth = 4;
  localparam int unsigned BurstCount = $clog2(MaxWrBursts + 1);

  typedef struct packed {
    logic       source;
    logic [3:0] len;
  } wq_entry_t;

  typedef struct packed {
    logic                     source;
    logic [BeatAddrWidth-1:0] addr;
  } bq_entry_t;

  typedef struct packed {
    logic [4:0] bursts;
    logic       cut;
  } rec_t;

  // ==========================================================================
  // Burst splitters
  // ==========================================================================
  logic [      Sources-1:0] offer;
  logic [      Sources-1:0] aw_grant;
  logic [BeatAddrWidth-1:0] offer_addr      [Sources];
  logic [              4:0] offer_beats     [Sources];
  logic [      Sources-1:0] split_done;
  logic [              4:0] split_bursts    [Sources];
  logic [      Sources-1:0] split_cut;
  logic [      Sources-1:0] rec_in_ready;
  logic [      Sources-1:0] split_req_valid;
  logic [      Sources-1:0] split_req_ready;
  logic [      Sources-1:0] cut;

  assign cut = {discard, 1'b0};

  for (genvar s = 0; s < Sources; s++) begin : g_split
    logic       offer_last;
    logic [0:0] offer_tag;

    // A request is taken only while its record has room
    assign split_req_valid[s] = req_valid[s] && rec_in_ready[s];
    assign req_ready[s]       = split_req_ready[s] && rec_in_ready[s];

    zm_dma_split #(
        .TAG_WIDTH(1)
    ) u_split (
        .clk        (clk),
        .rst_n      (rst_n),
        .req_valid  (split_req_valid[s]),
        .req_ready  (split_req_ready[s]),
        .req_addr   (req_data[s].addr),
        .req_beats  (req_data[s].beats),
        .req_tag    (1'b0),
        .cut        (cut[s]),
        .burst_valid(offer[s]),
        .burst_grant(aw_grant[s]),
        .burst_addr (offer_addr[s]),
        .burst_beats(offer_beats[s]),
        .burst_last (offer_last),
        .burst_tag  (offer_tag),
        .done_valid (split_done[s]),
        .done_bursts(split_bursts[s]),
        .done_cut   (split_cut[s])
    );

    logic unused_split;
    assign unused_split = ^{offer_last, offer_tag};
  end

  // ==========================================================================
  // AW arbitration and issue
  // ==========================================================================
  logic               aw_valid_q;
  logic               aw_last_q;
  logic               aw_load;
  logic               grant_source;
  logic [Sources-1:0] request;
  logic               bq_in_ready;
  logic               wq_in_ready;

  assign request = offer & ~block;
  assign aw_load = rst_n && (!aw_valid_q || m_axi_awready) && bq_in_ready && wq_in_ready
                   && (request != '0);

  // Alternate when both sources offer
  always_comb begin
    if (request == 2'b11) begin
      grant_source = !aw_last_q;
    end else begin
      grant_source = request[1];
    end
  end

  assign aw_grant = aw_load ? (grant_source ? 2'b10 : 2'b01) : 2'b00;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_last_q  <= 1'b0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_last_q  <= grant_source;
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      m_axi_awaddr <= {offer_addr[grant_source], 6'd0};
      m_axi_awlen  <= 8'(offer_beats[grant_source] - 5'd1);
    end
  end

  assign m_axi_awvalid = rst_n && aw_valid_q;
  assign m_axi_awid    = '0;
  assign m_axi_awsize  = 3'd6;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;

  // ==========================================================================
  // W and B order queues
  // ==========================================================================
  wq_entry_t                  wq_in;
  wq_entry_t                  wq_head;
  logic                       wq_valid;
  logic                       wq_pop;
  bq_entry_t                  bq_in;
  bq_entry_t                  bq_head;
  logic                       bq_valid;
  logic                       bq_pop;
  logic      [BurstCount-1:0] wq_count;
  logic      [BurstCount-1:0] bq_count;

  assign wq_in.source = grant_source;
  assign wq_in.len    = 4'(offer_beats[grant_source] - 5'd1);
  assign bq_in.source = grant_source;
  assign bq_in.addr   = offer_addr[grant_source];

  zm_fifo #(
      .WIDTH($bits(wq_entry_t)),
      .DEPTH(MaxWrBursts)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_load),
      .in_ready (wq_in_ready),
      .in_data  (wq_in),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_head),
      .count    (wq_count)
  );

  zm_fifo #(
      .WIDTH($bits(bq_entry_t)),
      .DEPTH(MaxWrBursts)
  ) u_bq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_load),
      .in_ready (bq_in_ready),
      .in_data  (bq_in),
      .out_valid(bq_valid),
      .out_ready(bq_pop),
      .out_data (bq_head),
      .count    (bq_count)
  );

  // ==========================================================================
  // W beats
  // ==========================================================================
  logic       w_valid_q;
  logic [3:0] w_beat_q;
  logic       w_filler;
  logic       w_available;
  logic       w_load;
  logic       w_end;

  // Spill beats of a flushed source go out with WSTRB low instead of waiting
  assign w_filler    = discard && (wq_head.source == 1'(Spill));
  assign w_available = w_filler || data_valid[wq_head.source];
  assign w_load      = rst_n && wq_valid && w_available && (!w_valid_q || m_axi_wready);
  assign w_end       = (w_beat_q == wq_head.len);
  assign wq_pop      = w_load && w_end;

  always_comb begin
    data_ready = '0;
    if (w_load && !w_filler) begin
      data_ready[wq_head.source] = 1'b1;
    end
    if (discard) begin
      data_ready[Spill] = rst_n;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
        w_beat_q  <= w_end ? '0 : w_beat_q + 1'b1;
      end else if (m_axi_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      m_axi_wdata <= w_filler ? '0 : data_data[wq_head.source].data;
      m_axi_wstrb <= w_filler ? '0 : data_data[wq_head.source].strb;
      m_axi_wlast <= w_end;
    end
  end

  assign m_axi_wvalid = rst_n && w_valid_q;

  // ==========================================================================
  // Per-source request records and responses
  // ==========================================================================
  logic [Sources-1:0] pending;
  logic [Sources-1:0] b_for;
  logic               b_take;

  for (genvar s = 0; s < Sources; s++) begin : g_rsp
    rec_t       rec_in;
    rec_t       rec_head;
    logic       rec_valid;
    logic       rec_pop;
    logic [2:0] rec_count;
    logic [4:0] b_count_q;
    logic       err_acc_q;

    assign rec_in.bursts = split_bursts[s];
    assign rec_in.cut    = split_cut[s];

    zm_fifo #(
        .WIDTH($bits(rec_t)),
        .DEPTH(RecDepth)
    ) u_rec (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (split_done[s]),
        .in_ready (rec_in_ready[s]),
        .in_data  (rec_in),
        .out_valid(rec_valid),
        .out_ready(rec_pop),
        .out_data (rec_head),
        .count    (rec_count)
    );

    assign pending[s]   = rec_valid && (b_count_q == rec_head.bursts);
    assign rsp_valid[s] = pending[s];
    // Every spill response given during a flush reports an error, because
    // the request may have lost data to the WSTRB-low filler
    assign rsp_error[s] = err_acc_q || rec_head.cut || cut[s];
    assign rec_pop      = pending[s] && rsp_ready[s];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        b_count_q <= '0;
        err_acc_q <= 1'b0;
      end else if (rec_pop) begin
        b_count_q <= '0;
        err_acc_q <= 1'b0;
      end else if (b_take && b_for[s]) begin
        b_count_q <= b_count_q + 1'b1;
        err_acc_q <= err_acc_q || m_axi_bresp[1];
      end
    end

    logic unused_rec;
    assign unused_rec = ^rec_count;
  end

  // ==========================================================================
  // B responses
  // ==========================================================================
  // B is held off while the source's previous request still waits for its
  // response to be taken, so the burst counter never runs into the next one
  assign b_for           = bq_head.source ? 2'b10 : 2'b01;
  assign m_axi_bready    = rst_n && bq_valid && !pending[bq_head.source];
  assign b_take          = m_axi_bvalid && m_axi_bready;
  assign bq_pop          = b_take;

  assign err_valid       = b_take && m_axi_bresp[1];
  assign err_info.write  = 1'b1;
  assign err_info.source = 3'(WriteSource);
  assign err_info.resp   = m_axi_bresp;
  assign err_info.addr   = {bq_head.addr, 6'd0};

  assign idle            = !aw_valid_q && !bq_valid;

  logic unused_wr;
  assign unused_wr = ^{m_axi_bid, wq_count, bq_count};

endmodule
