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

    // Equalizer and demapper connections come with zm_dfe
    assign dft_in[number].valid  = 1'b0;
    assign dft_in[number].last   = 1'b0;
    assign dft_in[number].data   = '0;
    assign dft_out[number].ready = 1'b0;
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

  // Equalized symbols arrive with zm_dfe, soft symbols and Delta go to zm_sched
  assign demap_first.valid    = 1'b0;
  assign demap_first.last     = 1'b0;
  assign demap_first.data     = '0;
  assign demap_feedback.valid = 1'b0;
  assign demap_feedback.last  = 1'b0;
  assign demap_feedback.data  = '0;
  assign soft_symbols.ready   = 1'b0;
  assign delta.ready          = 1'b0;

  assign m_axis_llr_tvalid    = llr.valid;
  assign m_axis_llr_tdata     = llr.data.llr;
  assign m_axis_llr_tlast     = llr.last;
  assign m_axis_llr_tkeep     = llr.data.keep;
  assign m_axis_llr_tuser     = llr.data.user;
  assign llr.ready            = m_axis_llr_tready;

  // --------------------------------------------------------------------------
  // Ports of units not yet built, held idle
  // --------------------------------------------------------------------------
  assign s_axis_ul_tready   = 1'b0;

  assign s_axis_dl_tready   = 1'b0;

  assign m_axis_dliq_tvalid = 1'b0;
  assign m_axis_dliq_tdata  = '0;
  assign m_axis_dliq_tlast  = 1'b0;
  assign m_axis_dliq_tuser  = '0;

  assign m_axi_awvalid      = 1'b0;
  assign m_axi_awid         = '0;
  assign m_axi_awaddr       = '0;
  assign m_axi_awlen        = '0;
  assign m_axi_awsize       = '0;
  assign m_axi_awburst      = '0;
  assign m_axi_awcache      = '0;
  assign m_axi_awprot       = '0;
  assign m_axi_wvalid       = 1'b0;
  assign m_axi_wdata        = '0;
  assign m_axi_wstrb        = '0;
  assign m_axi_wlast        = 1'b0;
  assign m_axi_bready       = 1'b0;
  assign m_axi_arvalid      = 1'b0;
  assign m_axi_arid         = '0;
  assign m_axi_araddr       = '0;
  assign m_axi_arlen        = '0;
  assign m_axi_arsize       = '0;
  assign m_axi_arburst      = '0;
  assign m_axi_arcache      = '0;
  assign m_axi_arprot       = '0;
  assign m_axi_rready       = 1'b0;

  assign apb_pready         = 1'b0;
  assign apb_prdata         = '0;
  assign apb_pslverr        = 1'b0;

  assign irq                = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{
    clk,
    rst_n,
    s_axis_ul_tvalid,
    s_axis_ul_tdata,
    s_axis_ul_tlast,
    s_axis_ul_tuser,
    s_axis_dl_tvalid,
    s_axis_dl_tdata,
    s_axis_dl_tlast,
    s_axis_dl_tuser,
    m_axis_dliq_tready,
    m_axi_awready,
    m_axi_wready,
    m_axi_bvalid,
    m_axi_bid,
    m_axi_bresp,
    m_axi_arready,
    m_axi_rvalid,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot
  };


endmodule
