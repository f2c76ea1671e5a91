// ============================================================================
// zm_dma_regs.sv : registers, descriptor rings and AXI4 manager
// ============================================================================

module zm_dma_regs
  import zm_pkg::*;
  import zm_dma_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // APB4 registers
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [ApbAddrWidth-1:0] apb_paddr,
    input  logic [ApbDataWidth-1:0] apb_pwdata,
    input  logic [             3:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic                    apb_pready,
    output logic [ApbDataWidth-1:0] apb_prdata,
    output logic                    apb_pslverr,
    output logic                    irq,

    // AXI4 manager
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
    input  logic [             1:0] m_axi_bresp,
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
    input  logic                    m_axi_rlast,

    // Descriptors and completions
           zm_stream_if.source ul_desc,
           zm_stream_if.source dl_desc,
           zm_stream_if.sink   cpl,
    output logic               cpl_room,

    // Read clients
    zm_stream_if.sink   chan_req,
    zm_stream_if.source chan_data,
    zm_stream_if.sink   noise_req,
    zm_stream_if.source noise_data,
    zm_stream_if.sink   spill_rd_req,
    zm_stream_if.source spill_rd_data,
    zm_stream_if.sink   dl_chan_req,
    zm_stream_if.source dl_chan_data,

    // Spill writes
    zm_stream_if.sink   spill_wr_req,
    zm_stream_if.sink   spill_wr_data,
    zm_stream_if.source spill_wr_rsp,

    // Scheduler control and status
    output logic                enable,
    output logic                abort_all,
    output logic                abort_tag_valid,
    output logic [TagWidth-1:0] abort_tag,
    output logic                flush_req,
    input  logic                flush_done,
    input  logic                sched_idle,

    // Settings
    output logic [AxiAddrWidth-1:0] spill_base,
    output logic [            15:0] resid_bound,
    output logic [            15:0] pivot_min,
    output logic [             3:0] dl_share,

    // Events and counters
    input logic        ev_slot_drop,
    input logic        ev_input_err,
    input logic        ev_dl_err,
    input logic        ev_ul_job_done,
    input logic        ev_dl_job_done,
    input logic        ev_in_stall,
    input logic        slot_cycles_valid,
    input logic [31:0] slot_cycles
);

  // ==========================================================================
  // Registers
  // ==========================================================================
  ring_view_t       ring          [3];
  logic       [2:0] ring_head_inc;
  logic       [2:0] ring_halt_set;
  logic             flush_active;
  logic             flush_drain;
  logic             rd_idle;
  logic             rd_drained;
  logic             wr_idle;
  logic             cpl_idle;
  logic             cpl_written;
  logic             rd_err_valid;
  axi_err_t         rd_err_info;
  logic             wr_err_valid;
  axi_err_t         wr_err_info;

  zm_dma_apb_regs #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pready       (apb_pready),
      .apb_prdata       (apb_prdata),
      .apb_pslverr      (apb_pslverr),
      .irq              (irq),
      .enable           (enable),
      .abort_all        (abort_all),
      .abort_tag_valid  (abort_tag_valid),
      .abort_tag        (abort_tag),
      .flush_req        (flush_req),
      .flush_done       (flush_done),
      .sched_idle       (sched_idle),
      .flush_active     (flush_active),
      .flush_drain      (flush_drain),
      .rd_idle          (rd_idle),
      .rd_drained       (rd_drained),
      .wr_idle          (wr_idle),
      .cpl_idle         (cpl_idle),
      .ring             (ring),
      .ring_head_inc    (ring_head_inc),
      .ring_halt_set    (ring_halt_set),
      .spill_base       (spill_base),
      .resid_bound      (resid_bound),
      .pivot_min        (pivot_min),
      .dl_share         (dl_share),
      .ev_cpl_written   (cpl_written),
      .ev_slot_drop     (ev_slot_drop),
      .ev_input_err     (ev_input_err),
      .ev_dl_err        (ev_dl_err),
      .ev_ul_job_done   (ev_ul_job_done),
      .ev_dl_job_done   (ev_dl_job_done),
      .ev_in_stall      (ev_in_stall),
      .slot_cycles_valid(slot_cycles_valid),
      .slot_cycles      (slot_cycles),
      .rd_err_valid     (rd_err_valid),
      .rd_err_info      (rd_err_info),
      .wr_err_valid     (wr_err_valid),
      .wr_err_info      (wr_err_info)
  );

  // ==========================================================================
  // Read client wiring
  // ==========================================================================
  logic     [NumRdClients-1:0] rd_req_valid;
  logic     [NumRdClients-1:0] rd_req_ready;
  rd_req_t                     rd_req_data   [NumRdClients];
  logic     [NumRdClients-1:0] rd_data_valid;
  logic     [NumRdClients-1:0] rd_data_ready;
  rd_data_t                    rd_data_data  [NumRdClients];
  logic     [NumRdClients-1:0] rd_data_last;

  assign rd_req_valid[RD_CHANNEL]  = chan_req.valid;
  assign rd_req_data[RD_CHANNEL]   = chan_req.data;
  assign chan_req.ready            = rd_req_ready[RD_CHANNEL];
  assign chan_data.valid           = rd_data_valid[RD_CHANNEL];
  assign chan_data.data            = rd_data_data[RD_CHANNEL];
  assign chan_data.last            = rd_data_last[RD_CHANNEL];
  assign rd_data_ready[RD_CHANNEL] = chan_data.ready;

  assign rd_req_valid[RD_NOISE]    = noise_req.valid;
  assign rd_req_data[RD_NOISE]     = noise_req.data;
  assign noise_req.ready           = rd_req_ready[RD_NOISE];
  assign noise_data.valid          = rd_data_valid[RD_NOISE];
  assign noise_data.data           = rd_data_data[RD_NOISE];
  assign noise_data.last           = rd_data_last[RD_NOISE];
  assign rd_data_ready[RD_NOISE]   = noise_data.ready;

  assign rd_req_valid[RD_SPILL]    = spill_rd_req.valid;
  assign rd_req_data[RD_SPILL]     = spill_rd_req.data;
  assign spill_rd_req.ready        = rd_req_ready[RD_SPILL];
  assign spill_rd_data.valid       = rd_data_valid[RD_SPILL];
  assign spill_rd_data.data        = rd_data_data[RD_SPILL];
  assign spill_rd_data.last        = rd_data_last[RD_SPILL];
  assign rd_data_ready[RD_SPILL]   = spill_rd_data.ready;

  assign rd_req_valid[RD_DL_CHAN]  = dl_chan_req.valid;
  assign rd_req_data[RD_DL_CHAN]   = dl_chan_req.data;
  assign dl_chan_req.ready         = rd_req_ready[RD_DL_CHAN];
  assign dl_chan_data.valid        = rd_data_valid[RD_DL_CHAN];
  assign dl_chan_data.data         = rd_data_data[RD_DL_CHAN];
  assign dl_chan_data.last         = rd_data_last[RD_DL_CHAN];
  assign rd_data_ready[RD_DL_CHAN] = dl_chan_data.ready;

  // ==========================================================================
  // Job rings
  // ==========================================================================
  desc_item_t ul_item;
  desc_item_t dl_item;

  zm_dma_ring_fetch #(
      .DOWNLINK (1'b0),
      .NUM_LAYER(NUM_LAYER)
  ) u_ul_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .flush     (flush_active),
      .ring      (ring[RingUl]),
      .head_inc  (ring_head_inc[RingUl]),
      .halt_set  (ring_halt_set[RingUl]),
      .req_valid (rd_req_valid[RD_UL_RING]),
      .req_ready (rd_req_ready[RD_UL_RING]),
      .req_data  (rd_req_data[RD_UL_RING]),
      .data_valid(rd_data_valid[RD_UL_RING]),
      .data_ready(rd_data_ready[RD_UL_RING]),
      .data_data (rd_data_data[RD_UL_RING]),
      .desc_valid(ul_desc.valid),
      .desc_ready(ul_desc.ready),
      .desc_data (ul_item)
  );

  zm_dma_ring_fetch #(
      .DOWNLINK (1'b1),
      .NUM_LAYER(NUM_LAYER)
  ) u_dl_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .flush     (flush_active),
      .ring      (ring[RingDl]),
      .head_inc  (ring_head_inc[RingDl]),
      .halt_set  (ring_halt_set[RingDl]),
      .req_valid (rd_req_valid[RD_DL_RING]),
      .req_ready (rd_req_ready[RD_DL_RING]),
      .req_data  (rd_req_data[RD_DL_RING]),
      .data_valid(rd_data_valid[RD_DL_RING]),
      .data_ready(rd_data_ready[RD_DL_RING]),
      .data_data (rd_data_data[RD_DL_RING]),
      .desc_valid(dl_desc.valid),
      .desc_ready(dl_desc.ready),
      .desc_data (dl_item)
  );

  assign ul_desc.data = ul_item;
  assign ul_desc.last = 1'b1;
  assign dl_desc.data = dl_item;
  assign dl_desc.last = 1'b1;

  // ==========================================================================
  // Read manager
  // ==========================================================================
  zm_dma_rd_mgr u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (rd_req_valid),
      .req_ready    (rd_req_ready),
      .req_data     (rd_req_data),
      .data_valid   (rd_data_valid),
      .data_ready   (rd_data_ready),
      .data_data    (rd_data_data),
      .data_last    (rd_data_last),
      .block        (flush_active),
      .idle         (rd_idle),
      .drained      (rd_drained),
      .err_valid    (rd_err_valid),
      .err_info     (rd_err_info),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // ==========================================================================
  // Completion ring
  // ==========================================================================
  logic     [1:0] wr_req_valid;
  logic     [1:0] wr_req_ready;
  wr_req_t        wr_req_data   [2];
  logic     [1:0] wr_data_valid;
  logic     [1:0] wr_data_ready;
  wr_data_t       wr_data_data  [2];
  logic     [1:0] wr_rsp_valid;
  logic     [1:0] wr_rsp_ready;
  logic     [1:0] wr_rsp_error;

  zm_dma_cpl_ring u_cpl_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .ring      (ring[RingCpl]),
      .head_inc  (ring_head_inc[RingCpl]),
      .halt_set  (ring_halt_set[RingCpl]),
      .written   (cpl_written),
      .idle      (cpl_idle),
      .cpl_valid (cpl.valid),
      .cpl_ready (cpl.ready),
      .cpl_data  (cpl.data),
      .room      (cpl_room),
      .req_valid (wr_req_valid[0]),
      .req_ready (wr_req_ready[0]),
      .req_data  (wr_req_data[0]),
      .data_valid(wr_data_valid[0]),
      .data_ready(wr_data_ready[0]),
      .data_data (wr_data_data[0]),
      .rsp_valid (wr_rsp_valid[0]),
      .rsp_error (wr_rsp_error[0])
  );

  assign wr_rsp_ready[0] = 1'b1;

  // ==========================================================================
  // Write manager
  // ==========================================================================
  assign wr_req_valid[1] = spill_wr_req.valid;
  assign wr_req_data[1] = spill_wr_req.data;
  assign spill_wr_req.ready = wr_req_ready[1];
  assign wr_data_valid[1] = spill_wr_data.valid;
  assign wr_data_data[1] = spill_wr_data.data;
  assign spill_wr_data.ready = wr_data_ready[1];
  assign spill_wr_rsp.valid = wr_rsp_valid[1];
  assign spill_wr_rsp.data = wr_rsp_error[1];
  assign spill_wr_rsp.last = 1'b1;
  assign wr_rsp_ready[1] = spill_wr_rsp.ready;

  zm_dma_wr_mgr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (wr_req_valid),
      .req_ready    (wr_req_ready),
      .req_data     (wr_req_data),
      .data_valid   (wr_data_valid),
      .data_ready   (wr_data_ready),
      .data_data    (wr_data_data),
      .rsp_valid    (wr_rsp_valid),
      .rsp_ready    (wr_rsp_ready),
      .rsp_error    (wr_rsp_error),
      .block        ({flush_active, flush_drain}),
      .discard      (flush_active),
      .idle         (wr_idle),
      .err_valid    (wr_err_valid),
      .err_info     (wr_err_info),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

  logic unused_top;
  assign unused_top = ^{apb_pprot, rd_data_last[RD_UL_RING], rd_data_last[RD_DL_RING],
                        cpl.last, chan_req.last, noise_req.last, spill_rd_req.last,
                        dl_chan_req.last, spill_wr_req.last, spill_wr_data.last};

endmodule
