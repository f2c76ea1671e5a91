// ============================================================================
// zm_dma_regs_tb.sv : DMA and register unit testbench
// ============================================================================

module zm_dma_regs_tb;
  import zm_pkg::*;
  import zm_dma_pkg::*;

  localparam int unsigned NUM_ANT = 64;
  localparam int unsigned NUM_LAYER = 16;
  localparam int unsigned NumClients = 4;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================
  logic            clk = 1'b0;
  logic            rst_n;
  int unsigned     errors;
  longint unsigned cycles;
  longint unsigned watchdog_limit;

  // Mutant runs end at the first failing check
  bit stop_on_fail;

  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(errors) begin
    if (stop_on_fail && errors != 0) begin
      $display("TEST FAILED stopped at the first failing check");
      $finish;
    end
  end

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_limit) begin
      $display("TEST FAILED: watchdog after %0d cycles (INT_STATUS 0x%02x)", cycles,
               u_dut.u_regs.int_status_q);
      $finish;
    end
  end

  function automatic void fail(string text);
    errors++;
    $display("ERROR @%0d: %s", cycles, text);
  endfunction

  // ==========================================================================
  // DUT signals
  // ==========================================================================
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [ApbAddrWidth-1:0] paddr;
  logic [ApbDataWidth-1:0] pwdata;
  logic [             3:0] pstrb;
  logic                    pready;
  logic [ApbDataWidth-1:0] prdata;
  logic                    pslverr;
  logic                    irq;

  logic                    awvalid;
  logic                    awready;
  logic [  AxiIdWidth-1:0] awid;
  logic [AxiAddrWidth-1:0] awaddr;
  logic [             7:0] awlen;
  logic [             2:0] awsize;
  logic [             1:0] awburst;
  logic [             3:0] awcache;
  logic [             2:0] awprot;
  logic                    wvalid;
  logic                    wready;
  logic [AxiDataWidth-1:0] wdata;
  logic [AxiStrbWidth-1:0] wstrb;
  logic                    wlast;
  logic                    bvalid;
  logic                    bready;
  logic [  AxiIdWidth-1:0] bid;
  logic [             1:0] bresp;
  logic                    arvalid;
  logic                    arready;
  logic [  AxiIdWidth-1:0] arid;
  logic [AxiAddrWidth-1:0] araddr;
  logic [             7:0] arlen;
  logic [             2:0] arsize;
  logic [             1:0] arburst;
  logic [             3:0] arcache;
  logic [             2:0] arprot;
  logic                    rvalid;
  logic                    rready;
  logic [  AxiIdWidth-1:0] rid;
  logic [AxiDataWidth-1:0] rdata;
  logic [             1:0] rresp;
  logic                    rlast;

  logic                    enable;
  logic                    abort_all;
  logic                    abort_tag_valid;
  logic [    TagWidth-1:0] abort_tag;
  logic                    flush_req;
  logic                    flush_done;
  logic                    sched_idle;
  logic                    cpl_room;
  logic [AxiAddrWidth-1:0] spill_base;
  logic [            15:0] resid_bound;
  logic [            15:0] pivot_min;
  logic [             3:0] dl_share;
  logic                    ev_slot_drop;
  logic                    ev_input_err;
  logic                    ev_dl_err;
  logic                    ev_ul_job_done;
  logic                    ev_dl_job_done;
  logic                    ev_in_stall;
  logic                    slot_cycles_valid;
  logic [            31:0] slot_cycles;

  zm_stream_if #(desc_item_t) ul_desc (
      clk,
      rst_n
  );
  zm_stream_if #(desc_item_t) dl_desc (
      clk,
      rst_n
  );
  zm_stream_if #(cpl_rec_t) cpl (
      clk,
      rst_n
  );
  zm_stream_if #(rd_req_t) chan_req (
      clk,
      rst_n
  );
  zm_stream_if #(rd_data_t) chan_data (
      clk,
      rst_n
  );
  zm_stream_if #(rd_req_t) noise_req (
      clk,
      rst_n
  );
  zm_stream_if #(rd_data_t) noise_data (
      clk,
      rst_n
  );
  zm_stream_if #(rd_req_t) spill_rd_req (
      clk,
      rst_n
  );
  zm_stream_if #(rd_data_t) spill_rd_data (
      clk,
      rst_n
  );
  zm_stream_if #(rd_req_t) dl_chan_req (
      clk,
      rst_n
  );
  zm_stream_if #(rd_data_t) dl_chan_data (
      clk,
      rst_n
  );
  zm_stream_if #(wr_req_t) spill_wr_req (
      clk,
      rst_n
  );
  zm_stream_if #(wr_data_t) spill_wr_data (
      clk,
      rst_n
  );
  zm_stream_if #(logic) spill_wr_rsp (
      clk,
      rst_n
  );

  zm_dma_regs #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_psel         (psel),
      .apb_penable      (penable),
      .apb_pwrite       (pwrite),
      .apb_paddr        (paddr),
      .apb_pwdata       (pwdata),
      .apb_pstrb        (pstrb),
      .apb_pprot        (3'b000),
      .apb_pready       (pready),
      .apb_prdata       (prdata),
      .apb_pslverr      (pslverr),
      .irq              (irq),
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (awready),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (awsize),
      .m_axi_awburst    (awburst),
      .m_axi_awcache    (awcache),
      .m_axi_awprot     (awprot),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (wready),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wlast      (wlast),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready),
      .m_axi_bid        (bid),
      .m_axi_bresp      (bresp),
      .m_axi_arvalid    (arvalid),
      .m_axi_arready    (arready),
      .m_axi_arid       (arid),
      .m_axi_araddr     (araddr),
      .m_axi_arlen      (arlen),
      .m_axi_arsize     (arsize),
      .m_axi_arburst    (arburst),
      .m_axi_arcache    (arcache),
      .m_axi_arprot     (arprot),
      .m_axi_rvalid     (rvalid),
      .m_axi_rready     (rready),
      .m_axi_rid        (rid),
      .m_axi_rdata      (rdata),
      .m_axi_rresp      (rresp),
      .m_axi_rlast      (rlast),
      .ul_desc          (ul_desc),
      .dl_desc          (dl_desc),
      .cpl              (cpl),
      .cpl_room         (cpl_room),
      .chan_req         (chan_req),
      .chan_data        (chan_data),
      .noise_req        (noise_req),
      .noise_data       (noise_data),
      .spill_rd_req     (spill_rd_req),
      .spill_rd_data    (spill_rd_data),
      .dl_chan_req      (dl_chan_req),
      .dl_chan_data     (dl_chan_data),
      .spill_wr_req     (spill_wr_req),
      .spill_wr_data    (spill_wr_data),
      .spill_wr_rsp     (spill_wr_rsp),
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

  zm_dma_tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
      .awcache(awcache),
      .awprot (awprot),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (arsize),
      .arburst(arburst),
      .arcache(arcache),
      .arprot (arprot),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  `include "zm_dma_tb_agents.svh"
  `include "zm_dma_tb_tests.svh"

endmodule
