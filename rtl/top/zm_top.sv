// ============================================================================
// zm_top.sv : Zlarin-MIMO engine top level
// ============================================================================

module zm_top
  import zm_pkg::*;
#(
  parameter int unsigned NUM_ANT   = 64,
  parameter int unsigned NUM_LAYER = 16
) (
  input  logic                      clk,
  input  logic                      rst_n,

  // Uplink antenna samples
  input  logic                      s_axis_ul_tvalid,
  output logic                      s_axis_ul_tready,
  input  logic [AxisWidth-1:0]      s_axis_ul_tdata,
  input  logic                      s_axis_ul_tlast,
  input  logic [UlUserWidth-1:0]    s_axis_ul_tuser,

  // Uplink LLRs
  output logic                      m_axis_llr_tvalid,
  input  logic                      m_axis_llr_tready,
  output logic [AxisWidth-1:0]      m_axis_llr_tdata,
  output logic                      m_axis_llr_tlast,
  output logic [AxisKeepWidth-1:0]  m_axis_llr_tkeep,
  output logic [LlrUserWidth-1:0]   m_axis_llr_tuser,

  // Downlink layer symbols
  input  logic                      s_axis_dl_tvalid,
  output logic                      s_axis_dl_tready,
  input  logic [AxisWidth-1:0]      s_axis_dl_tdata,
  input  logic                      s_axis_dl_tlast,
  input  logic [DlUserWidth-1:0]    s_axis_dl_tuser,

  // Downlink antenna samples
  output logic                      m_axis_dliq_tvalid,
  input  logic                      m_axis_dliq_tready,
  output logic [AxisWidth-1:0]      m_axis_dliq_tdata,
  output logic                      m_axis_dliq_tlast,
  output logic [DliqUserWidth-1:0]  m_axis_dliq_tuser,

  // AXI4 manager
  output logic                      m_axi_awvalid,
  input  logic                      m_axi_awready,
  output logic [AxiIdWidth-1:0]     m_axi_awid,
  output logic [AxiAddrWidth-1:0]   m_axi_awaddr,
  output logic [7:0]                m_axi_awlen,
  output logic [2:0]                m_axi_awsize,
  output logic [1:0]                m_axi_awburst,
  output logic [3:0]                m_axi_awcache,
  output logic [2:0]                m_axi_awprot,
  output logic                      m_axi_wvalid,
  input  logic                      m_axi_wready,
  output logic [AxiDataWidth-1:0]   m_axi_wdata,
  output logic [AxiStrbWidth-1:0]   m_axi_wstrb,
  output logic                      m_axi_wlast,
  input  logic                      m_axi_bvalid,
  output logic                      m_axi_bready,
  input  logic [AxiIdWidth-1:0]     m_axi_bid,
  input  logic [1:0]                m_axi_bresp,
  output logic                      m_axi_arvalid,
  input  logic                      m_axi_arready,
  output logic [AxiIdWidth-1:0]     m_axi_arid,
  output logic [AxiAddrWidth-1:0]   m_axi_araddr,
  output logic [7:0]                m_axi_arlen,
  output logic [2:0]                m_axi_arsize,
  output logic [1:0]                m_axi_arburst,
  output logic [3:0]                m_axi_arcache,
  output logic [2:0]                m_axi_arprot,
  input  logic                      m_axi_rvalid,
  output logic                      m_axi_rready,
  input  logic [AxiIdWidth-1:0]     m_axi_rid,
  input  logic [AxiDataWidth-1:0]   m_axi_rdata,
  input  logic [1:0]                m_axi_rresp,
  input  logic                      m_axi_rlast,

  // APB4 registers
  input  logic                      apb_psel,
  input  logic                      apb_penable,
  input  logic                      apb_pwrite,
  input  logic [ApbAddrWidth-1:0]   apb_paddr,
  input  logic [ApbDataWidth-1:0]   apb_pwdata,
  input  logic [3:0]                apb_pstrb,
  input  logic [2:0]                apb_pprot,
  output logic                      apb_pready,
  output logic [ApbDataWidth-1:0]   apb_prdata,
  output logic                      apb_pslverr,

  output logic                      irq
);

  // --------------------------------------------------------------------------
  // Registers, rings and AXI manager
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(zm_dma_pkg::desc_item_t)) ul_desc (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_dma_pkg::desc_item_t)) dl_desc (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(cpl_rec_t)) cpl (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(cpl_rec_t)) ul_cpl (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(cpl_rec_t)) dl_cpl (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(rd_req_t)) chan_req (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(rd_data_t)) chan_data (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(rd_req_t)) noise_req (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(rd_data_t)) noise_data (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(rd_req_t)) spill_rd_req (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(rd_data_t)) spill_rd_data (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(rd_req_t)) dl_chan_req (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(rd_data_t)) dl_chan_data (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(wr_req_t)) spill_wr_req (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(wr_data_t)) spill_wr_data (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(logic)) spill_wr_rsp (
    .clk  (clk),
    .rst_n(rst_n)
  );

  logic                    engine_enable;
  logic                    abort_all;
  logic                    abort_tag_valid;
  logic [TagWidth-1:0]     abort_tag;
  logic                    flush_req;
  logic [AxiAddrWidth-1:0] spill_base;
  logic [15:0]             resid_bound;
  logic [15:0]             pivot_min;
  logic [3:0]              dl_share;
  logic                    flush_done;
  logic                    ul_flush_done;
  logic                    cpl_room;
  logic                    sched_idle;
  logic                    dl_idle;
  logic                    dlw_slot_open;
  logic                    engine_idle;
  logic                    dl_job_done;
  logic                    dl_abort_valid;
  logic [TagWidth-1:0]     dl_abort_tag;
  logic                    dl_error_event;
  logic                    sched_slot_drop;
  logic                    sched_input_err;
  logic                    sched_in_stall;
  logic                    ul_job_done;
  logic                    slot_cycles_valid;
  logic [31:0]             slot_cycles;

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
    .enable           (engine_enable),
    .abort_all        (abort_all),
    .abort_tag_valid  (abort_tag_valid),
    .abort_tag        (abort_tag),
    .flush_req        (flush_req),
    .flush_done       (flush_done),
    .sched_idle       (engine_idle),
    .spill_base       (spill_base),
    .resid_bound      (resid_bound),
    .pivot_min        (pivot_min),
    .dl_share         (dl_share),
    .ev_slot_drop     (sched_slot_drop),
    .ev_input_err     (sched_input_err),
    .ev_dl_err        (dl_error_event),
    .ev_ul_job_done   (ul_job_done),
    .ev_dl_job_done   (dl_job_done),
    .ev_in_stall      (sched_in_stall),
    .slot_cycles_valid(slot_cycles_valid),
    .slot_cycles      (slot_cycles)
  );

  assign engine_idle = sched_idle && dl_idle;

  // --------------------------------------------------------------------------
  // Antenna stream and slot store
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(ul_beat_t)) ul_samples (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_ingest_pkg::slot_query_t)) slot_query (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_ingest_pkg::slot_answer_t)) slot_answer (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_mem_if #(
    .ADDR_WIDTH(SlotBeatAddrWidth),
    .DATA_WIDTH(AxisWidth)
  ) slot_read (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_mem_if #(
    .ADDR_WIDTH(SlotExpAddrWidth),
    .DATA_WIDTH(ExpWordWidth)
  ) exponent_read (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_mem_if #(
    .ADDR_WIDTH(SlotRowAddrWidth),
    .DATA_WIDTH(MfWordWidth)
  ) mf_write (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_mem_if #(
    .ADDR_WIDTH(SlotRowAddrWidth),
    .DATA_WIDTH(MfWordWidth)
  ) mf_read (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_mem_if #(
    .ADDR_WIDTH(SlotRowAddrWidth),
    .DATA_WIDTH(MfWordWidth)
  ) fb_mf_read (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_mem_if #(
    .ADDR_WIDTH(SlotRowAddrWidth),
    .DATA_WIDTH(SoftWordWidth)
  ) soft_write (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_mem_if #(
    .ADDR_WIDTH(SlotRowAddrWidth),
    .DATA_WIDTH(SoftWordWidth)
  ) soft_read (
    .clk  (clk),
    .rst_n(rst_n)
  );

  logic                       region_release_valid;
  zm_ingest_pkg::region_t     region_release;
  logic                       symbol_done_valid;
  zm_ingest_pkg::region_t     symbol_done;
  logic                       slot_event_valid;
  zm_ingest_pkg::slot_event_t slot_event;

  zm_ingest #(
    .NUM_ANT(NUM_ANT)
  ) u_ingest (
    .clk              (clk),
    .rst_n            (rst_n),
    .ul               (ul_samples),
    .query            (slot_query),
    .answer           (slot_answer),
    .release_valid    (region_release_valid),
    .release_region   (region_release),
    .symbol_done_valid(symbol_done_valid),
    .symbol_done      (symbol_done),
    .slot_event_valid (slot_event_valid),
    .slot_event       (slot_event),
    .ant_rd           (slot_read),
    .exp_rd           (exponent_read),
    .mf_wr            (mf_write),
    .mf_rd            (mf_read),
    .fb_mf_rd         (fb_mf_read),
    .soft_wr          (soft_write),
    .soft_rd          (soft_read)
  );

  assign ul_samples.valid = s_axis_ul_tvalid;
  assign ul_samples.last  = s_axis_ul_tlast;
  assign ul_samples.data  = '{user: ul_user_t'(s_axis_ul_tuser), data: s_axis_ul_tdata};
  assign s_axis_ul_tready = ul_samples.ready;

  // --------------------------------------------------------------------------
  // Gram unit, channel store and matched filter
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(zm_gram_pkg::gram_req_t)) gram_ul_req (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(rd_data_t)) gram_ul_rows (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_gram_pkg::gram_req_t)) gram_dl_req (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(rd_data_t)) gram_dl_rows (
    .clk  (clk),
    .rst_n(rst_n)
  );

  // Gram beats of each direction from their own queue
  zm_stream_if #(.payload_t(zm_gram_pkg::gram_beat_t)) gram_firstpass (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_gram_pkg::gram_beat_t)) gram_downlink (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_gram_pkg::gram_beat_t)) gram_spill (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_gram_pkg::gram_done_t)) gram_store_done (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_mem_if #(
    .ADDR_WIDTH(zm_gram_pkg::StoreAddrWidth),
    .DATA_WIDTH(zm_gram_pkg::StoreWidth)
  ) chan_store_write (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_mem_if #(
    .ADDR_WIDTH(zm_gram_pkg::StoreAddrWidth),
    .DATA_WIDTH(zm_gram_pkg::StoreWidth)
  ) chan_store_read (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_gram #(
    .NUM_ANT  (NUM_ANT),
    .NUM_LAYER(NUM_LAYER)
  ) u_gram (
    .clk       (clk),
    .rst_n     (rst_n),
    .dl_share  (dl_share),
    .ul_req    (gram_ul_req),
    .ul_rows   (gram_ul_rows),
    .dl_req    (gram_dl_req),
    .dl_rows   (gram_dl_rows),
    .ul_out    (gram_firstpass),
    .spill_out (gram_spill),
    .dl_out    (gram_downlink),
    .chan_store(chan_store_write),
    .store_done(gram_store_done)
  );

  zm_mf_chan_store #(
    .NUM_ANT(NUM_ANT)
  ) u_chan_store (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_port(chan_store_write),
    .read_port (chan_store_read)
  );

  zm_stream_if #(.payload_t(zm_mf_pkg::mf_req_t)) mf_req (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_mf_pkg::mf_done_t)) mf_done (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_mf #(
    .NUM_ANT  (NUM_ANT),
    .NUM_LAYER(NUM_LAYER)
  ) u_mf (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (mf_req),
    .slot_rd(slot_read),
    .exp_rd (exponent_read),
    .chan_rd(chan_store_read),
    .mf_wr  (mf_write),
    .done   (mf_done)
  );

  // --------------------------------------------------------------------------
  // Downlink precoding
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(zm_prec_pkg::weight_beat_t)) prec_weights (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(dl_beat_t)) dl_symbols (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(dliq_beat_t)) dl_samples (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_prec_pkg::prec_event_t)) prec_events (
    .clk  (clk),
    .rst_n(rst_n)
  );

  logic [1:0] prec_free_buffers;
  logic [SlotNumWidth-1:0] prec_query_slot;
  logic       prec_slot_seen;
  logic       prec_query_queued;
  logic       prec_framing_error;
  logic       prec_slot_discard;

  zm_prec #(
    .NUM_ANT  (NUM_ANT),
    .NUM_LAYER(NUM_LAYER)
  ) u_prec (
    .clk          (clk),
    .rst_n        (rst_n),
    .weight_in    (prec_weights),
    .dl_in        (dl_symbols),
    .dliq_out     (dl_samples),
    .event_out    (prec_events),
    .abort_valid  (dl_abort_valid),
    .abort_tag    (dl_abort_tag),
    .query_slot   (prec_query_slot),
    .query_queued (prec_query_queued),
    .free_buffers (prec_free_buffers),
    .slot_seen    (prec_slot_seen),
    .framing_error(prec_framing_error),
    .slot_discard (prec_slot_discard),
    .flush        (flush_req)
  );

  assign dl_symbols.valid   = s_axis_dl_tvalid;
  assign dl_symbols.last    = s_axis_dl_tlast;
  assign dl_symbols.data    = '{user: dl_user_t'(s_axis_dl_tuser), data: s_axis_dl_tdata};
  assign s_axis_dl_tready   = dl_symbols.ready;

  assign m_axis_dliq_tvalid = dl_samples.valid;
  assign m_axis_dliq_tlast  = dl_samples.last;
  assign m_axis_dliq_tdata  = dl_samples.data.data;
  assign m_axis_dliq_tuser  = dl_samples.data.user;
  assign dl_samples.ready   = m_axis_dliq_tready;

  assign dl_error_event     = prec_framing_error || prec_slot_discard;

  // --------------------------------------------------------------------------
  // Shared inverter
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(zm_inv_pkg::inv_req_t)) inv_feedback (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_inv_pkg::inv_req_t)) inv_firstpass (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_inv_pkg::inv_req_t)) inv_downlink (
    .clk  (clk),
    .rst_n(rst_n)
  );

  // Inverter results of each direction from their own queue
  zm_stream_if #(.payload_t(zm_inv_pkg::inv_resp_t)) inv_equalizer (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_inv_pkg::inv_resp_t)) inv_weights (
    .clk  (clk),
    .rst_n(rst_n)
  );

  // RESID_BOUND is unsigned Q0.16 and zm_inv compares normalized ufloat_t
  // values, so its leading one is moved to bit 15 of the mantissa
  ufloat_t resid_bound_value;

  always_ff @(posedge clk) begin
    if (!rst_n) resid_bound_value <= '0;
    else resid_bound_value <= to_ufloat(64'(resid_bound), 7'd16);
  end

  logic feedback_burst;

  zm_inv #(
    .NUM_LAYER(NUM_LAYER)
  ) u_inv (
    .clk           (clk),
    .rst_n         (rst_n),
    .dl_share      (dl_share),
    .feedback_burst(feedback_burst),
    .pivot_min     (pivot_min),
    .resid_bound   (resid_bound_value),
    .feedback_req  (inv_feedback),
    .firstpass_req (inv_firstpass),
    .downlink_req  (inv_downlink),
    .ul_result     (inv_equalizer),
    .dl_result     (inv_weights)
  );

  // --------------------------------------------------------------------------
  // Downlink weights and downlink control
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(zm_dlw_pkg::dlw_job_t)) dlw_job (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_dlw_pkg::dlw_done_t)) dlw_done (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_dlw #(
    .NUM_ANT  (NUM_ANT),
    .NUM_LAYER(NUM_LAYER)
  ) u_dlw (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_in      (dlw_job),
    .chan_req    (dl_chan_req),
    .chan_data   (dl_chan_data),
    .gram_req    (gram_dl_req),
    .gram_rows   (gram_dl_rows),
    .gram_in     (gram_downlink),
    .inv_req     (inv_downlink),
    .inv_in      (inv_weights),
    .weight_out  (prec_weights),
    .done_out    (dlw_done),
    .free_buffers(prec_free_buffers),
    .abort_valid (dl_abort_valid),
    .abort_tag   (dl_abort_tag),
    .flush       (flush_req),
    .slot_open   (dlw_slot_open)
  );

  logic weight_job_taken;

  // zm_prec drops the weight beats that it takes during a flush
  assign weight_job_taken = prec_weights.valid && prec_weights.ready && !flush_req &&
                            prec_weights.data.kind == zm_prec_pkg::WEIGHT_JOB;

  zm_sched_dl u_sched_dl (
    .clk             (clk),
    .rst_n           (rst_n),
    .dl_desc         (dl_desc),
    .job_out         (dlw_job),
    .dlw_done        (dlw_done),
    .prec_event      (prec_events),
    .dlw_slot_open   (dlw_slot_open),
    .weight_job_taken(weight_job_taken),
    .weight_job_tag  (prec_weights.data.job.tag),
    .head_start      (dl_symbols.valid && dl_symbols.data.user.slot_start),
    .query_slot      (prec_query_slot),
    .query_queued    (prec_query_queued),
    .slot_seen       (prec_slot_seen),
    .cpl             (dl_cpl),
    .cpl_room        (cpl_room),
    .abort_all       (abort_all),
    .abort_tag_valid (abort_tag_valid),
    .abort_tag       (abort_tag),
    .abort_out_valid (dl_abort_valid),
    .abort_out_tag   (dl_abort_tag),
    .flush_req       (flush_req),
    .ul_flush_done   (ul_flush_done),
    .flush_done      (flush_done),
    .dl_idle         (dl_idle),
    .ev_dl_job_done  (dl_job_done)
  );

  zm_sched_dl_merge u_cpl_merge (
    .clk   (clk),
    .rst_n (rst_n),
    .ul_cpl(ul_cpl),
    .dl_cpl(dl_cpl),
    .cpl   (cpl)
  );

  // --------------------------------------------------------------------------
  // DFT instances: #0 first-pass IDFT, #1 soft-symbol DFT, #2 feedback IDFT
  // --------------------------------------------------------------------------
  localparam int unsigned NumDft = 3;

  zm_stream_if #(.payload_t(dft_beat_t)) dft_in [NumDft] (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(dft_beat_t)) dft_out [NumDft] (
    .clk  (clk),
    .rst_n(rst_n)
  );

  for (genvar number = 0; number < NumDft; number++) begin : g_dft
    zm_dft u_dft (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_stream (dft_in[number]),
      .out_stream(dft_out[number])
    );
  end

  // --------------------------------------------------------------------------
  // Demapper and LLR output
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(sym_beat_t)) demap_first (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(sym_beat_t)) demap_feedback (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(llr_beat_t)) llr (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_demap_pkg::soft_beat_t)) soft_symbols (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_demap_pkg::delta_rec_t)) delta (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_demap u_demap (
    .clk        (clk),
    .rst_n      (rst_n),
    .first_in   (demap_first),
    .feedback_in(demap_feedback),
    .llr_out    (llr),
    .soft_out   (soft_symbols),
    .delta_out  (delta)
  );

  assign m_axis_llr_tvalid    = llr_port.valid;
  assign m_axis_llr_tdata     = llr_port.data.llr;
  assign m_axis_llr_tlast     = llr_port.last;
  assign m_axis_llr_tkeep     = llr_port.data.keep;
  assign m_axis_llr_tuser     = llr_port.data.user;
  assign llr_port.ready       = m_axis_llr_tready;

  // --------------------------------------------------------------------------
  // Outputs of units whose partners are not yet placed
  // --------------------------------------------------------------------------
  logic unused_outputs;
  assign unused_outputs = ^{
    slot_query.valid,
    slot_query.last,
    slot_query.data,
    slot_answer.ready,
    symbol_done_valid,
    symbol_done,
    slot_event.buffer,
    slot_event.slot_num,
    mf_read.gnt,
    mf_read.rvalid,
    mf_read.rdata
  };

  // --------------------------------------------------------------------------
  // Scheduler and equalizer
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(weight_job_t)) weight_job (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(weight_stats_t)) weight_stats (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(eq_cmd_t)) eq_cmd (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(eq_done_t)) eq_done (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(llr_beat_t)) llr_port (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(zm_gram_pkg::gram_beat_t)) fb_gram (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(weight_job_t)) fb_weight_job (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(weight_stats_t)) fb_weight_stats (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(eq_cmd_t)) fb_cmd (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(eq_done_t)) fb_done (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_stream_if #(.payload_t(eq_done_t)) soft_done (
    .clk  (clk),
    .rst_n(rst_n)
  );

  zm_sched #(
    .NUM_ANT  (NUM_ANT),
    .NUM_LAYER(NUM_LAYER)
  ) u_sched (
    .clk              (clk),
    .rst_n            (rst_n),
    .ul_desc          (ul_desc),
    .cpl              (ul_cpl),
    .cpl_room         (cpl_room),
    .noise_req        (noise_req),
    .noise_data       (noise_data),
    .chan_req         (chan_req),
    .chan_data        (chan_data),
    .gram_req         (gram_ul_req),
    .gram_rows        (gram_ul_rows),
    .gram_done        (gram_store_done),
    .gram_spill       (gram_spill),
    .weight_job       (weight_job),
    .weight_stats     (weight_stats),
    .slot_query       (slot_query),
    .slot_answer      (slot_answer),
    .release_valid    (region_release_valid),
    .release_region   (region_release),
    .symbol_done_valid(symbol_done_valid),
    .symbol_done      (symbol_done),
    .slot_event_valid (slot_event_valid),
    .slot_event       (slot_event),
    .ul_valid         (s_axis_ul_tvalid),
    .ul_ready         (s_axis_ul_tready),
    .mf_req           (mf_req),
    .mf_done          (mf_done),
    .eq_cmd           (eq_cmd),
    .eq_done          (eq_done),
    .spill_base       (spill_base),
    .feedback_burst   (feedback_burst),
    .spill_wr_req     (spill_wr_req),
    .spill_wr_data    (spill_wr_data),
    .spill_wr_rsp     (spill_wr_rsp),
    .spill_rd_req     (spill_rd_req),
    .spill_rd_data    (spill_rd_data),
    .fb_gram          (fb_gram),
    .fb_weight_job    (fb_weight_job),
    .fb_weight_stats  (fb_weight_stats),
    .fb_cmd           (fb_cmd),
    .fb_done          (fb_done),
    .soft_done        (soft_done),
    .delta            (delta),
    .llr_in           (llr),
    .llr_out          (llr_port),
    .enable           (engine_enable),
    .abort_all        (abort_all),
    .abort_tag_valid  (abort_tag_valid),
    .abort_tag        (abort_tag),
    .flush_req        (flush_req),
    .flush_done       (ul_flush_done),
    .sched_idle       (sched_idle),
    .ev_slot_drop     (sched_slot_drop),
    .ev_input_err     (sched_input_err),
    .ev_ul_job_done   (ul_job_done),
    .ev_in_stall      (sched_in_stall),
    .slot_cycles_valid(slot_cycles_valid),
    .slot_cycles      (slot_cycles)
  );

  zm_dfe #(
    .NUM_ANT  (NUM_ANT),
    .NUM_LAYER(NUM_LAYER)
  ) u_dfe (
    .clk            (clk),
    .rst_n          (rst_n),
    .weight_job     (weight_job),
    .gram_in        (gram_firstpass),
    .inv_req        (inv_firstpass),
    .inv_resp       (inv_equalizer),
    .weight_stats   (weight_stats),
    .eq_cmd         (eq_cmd),
    .eq_done        (eq_done),
    .mf_rd          (mf_read),
    .dft_in         (dft_in[0]),
    .dft_out        (dft_out[0]),
    .demap_out      (demap_first),
    .fb_weight_job  (fb_weight_job),
    .fb_gram_in     (fb_gram),
    .fb_inv_req     (inv_feedback),
    .fb_weight_stats(fb_weight_stats),
    .fb_cmd         (fb_cmd),
    .fb_done        (fb_done),
    .fb_mf_rd       (fb_mf_read),
    .soft_rd        (soft_read),
    .fb_dft_in      (dft_in[2]),
    .fb_dft_out     (dft_out[2]),
    .fb_demap_out   (demap_feedback),
    .soft_in        (soft_symbols),
    .soft_dft_in    (dft_in[1]),
    .soft_dft_out   (dft_out[1]),
    .soft_wr        (soft_write),
    .soft_done      (soft_done)
  );

endmodule
