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
  // Ports of units not yet built, held idle
  // --------------------------------------------------------------------------
  assign s_axis_ul_tready   = 1'b0;

  assign m_axis_llr_tvalid  = 1'b0;
  assign m_axis_llr_tdata   = '0;
  assign m_axis_llr_tlast   = 1'b0;
  assign m_axis_llr_tkeep   = '0;
  assign m_axis_llr_tuser   = '0;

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
    m_axis_llr_tready,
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
