// ============================================================================
// zm_dma_regs_flat.sv : zm_dma_regs with flat ports for synthesis
// ============================================================================

`include "zm_flat_ports.svh"

module zm_dma_regs_flat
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

    // Uplink descriptors
    output logic       ul_desc_valid,
    input  logic       ul_desc_ready,
    output logic       ul_desc_last,
    output desc_item_t ul_desc_data,

    // Downlink descriptors
    output logic       dl_desc_valid,
    input  logic       dl_desc_ready,
    output logic       dl_desc_last,
    output desc_item_t dl_desc_data,

    // Completion records
    input  logic     cpl_valid,
    output logic     cpl_ready,
    input  logic     cpl_last,
    input  cpl_rec_t cpl_data,
    output logic     cpl_room,

    // Channel-table reads
    input  logic     chan_req_valid,
    output logic     chan_req_ready,
    input  logic     chan_req_last,
    input  rd_req_t  chan_req_data,
    output logic     chan_data_valid,
    input  logic     chan_data_ready,
    output logic     chan_data_last,
    output rd_data_t chan_data_data,

    // Noise-table reads
    input  logic     noise_req_valid,
    output logic     noise_req_ready,
    input  logic     noise_req_last,
    input  rd_req_t  noise_req_data,
    output logic     noise_data_valid,
    input  logic     noise_data_ready,
    output logic     noise_data_last,
    output rd_data_t noise_data_data,

    // Spill reads
    input  logic     spill_read_req_valid,
    output logic     spill_read_req_ready,
    input  logic     spill_read_req_last,
    input  rd_req_t  spill_read_req_data,
    output logic     spill_read_data_valid,
    input  logic     spill_read_data_ready,
    output logic     spill_read_data_last,
    output rd_data_t spill_read_data_data,

    // Downlink channel reads
    input  logic     dl_chan_req_valid,
    output logic     dl_chan_req_ready,
    input  logic     dl_chan_req_last,
    input  rd_req_t  dl_chan_req_data,
    output logic     dl_chan_data_valid,
    input  logic     dl_chan_data_ready,
    output logic     dl_chan_data_last,
    output rd_data_t dl_chan_data_data,

    // Spill writes
    input  logic     spill_write_req_valid,
    output logic     spill_write_req_ready,
    input  logic     spill_write_req_last,
    input  wr_req_t  spill_write_req_data,
    input  logic     spill_write_data_valid,
    output logic     spill_write_data_ready,
    input  logic     spill_write_data_last,
    input  wr_data_t spill_write_data_data,
    output logic     spill_write_rsp_valid,
    input  logic     spill_write_rsp_ready,
    output logic     spill_write_rsp_last,
    output logic     spill_write_rsp_data,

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

  `ZM_FLAT_STREAM_OUT(ul_desc_port, ul_desc, desc_item_t)
  `ZM_FLAT_STREAM_OUT(dl_desc_port, dl_desc, desc_item_t)
  `ZM_FLAT_STREAM_IN(cpl_port, cpl, cpl_rec_t)
  `ZM_FLAT_STREAM_IN(chan_req_port, chan_req, rd_req_t)
  `ZM_FLAT_STREAM_OUT(chan_data_port, chan_data, rd_data_t)
  `ZM_FLAT_STREAM_IN(noise_req_port, noise_req, rd_req_t)
  `ZM_FLAT_STREAM_OUT(noise_data_port, noise_data, rd_data_t)
  `ZM_FLAT_STREAM_IN(spill_read_req_port, spill_read_req, rd_req_t)
  `ZM_FLAT_STREAM_OUT(spill_read_data_port, spill_read_data, rd_data_t)
  `ZM_FLAT_STREAM_IN(dl_chan_req_port, dl_chan_req, rd_req_t)
  `ZM_FLAT_STREAM_OUT(dl_chan_data_port, dl_chan_data, rd_data_t)
  `ZM_FLAT_STREAM_IN(spill_write_req_port, spill_write_req, wr_req_t)
  `ZM_FLAT_STREAM_IN(spill_write_data_port, spill_write_data, wr_data_t)
  `ZM_FLAT_STREAM_OUT(spill_write_rsp_port, spill_write_rsp, logic)

  zm_dma_regs #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_dma_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_pready       (apb_pready),
      .apb_prdata       (apb_prdata),
      .apb_pslverr      (apb_pslverr),
      .irq              (irq),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .ul_desc          (ul_desc_port),
      .dl_desc          (dl_desc_port),
      .cpl              (cpl_port),
      .cpl_room         (cpl_room),
      .chan_req         (chan_req_port),
      .chan_data        (chan_data_port),
      .noise_req        (noise_req_port),
      .noise_data       (noise_data_port),
      .spill_rd_req     (spill_read_req_port),
      .spill_rd_data    (spill_read_data_port),
      .dl_chan_req      (dl_chan_req_port),
      .dl_chan_data     (dl_chan_data_port),
      .spill_wr_req     (spill_write_req_port),
      .spill_wr_data    (spill_write_data_port),
      .spill_wr_rsp     (spill_write_rsp_port),
      .enable           (enable),
      .abort_all        (abort_all),
      .abort_tag_valid  (abort_tag_valid),
      .abort_tag        (abort_tag),
      .flush_req        (flush_req),
      .flush_done       (flush_done),
      .sched_idle       (sched_idle),
      .spill_base       (spill_base),
      .resid_bound      (resid_bound),
      .pivot_min        (pivot_min),
      .dl_share         (dl_share),
      .ev_slot_drop     (ev_slot_drop),
      .ev_input_err     (ev_input_err),
      .ev_dl_err        (ev_dl_err),
      .ev_ul_job_done   (ev_ul_job_done),
      .ev_dl_job_done   (ev_dl_job_done),
      .ev_in_stall      (ev_in_stall),
      .slot_cycles_valid(slot_cycles_valid),
      .slot_cycles      (slot_cycles)
  );

endmodule
