// ============================================================================
// zm_flat_ports.svh : interfaces tied to flat shell ports
// ============================================================================

`ifndef ZM_FLAT_PORTS_SVH
`define ZM_FLAT_PORTS_SVH

// Each macro declares one interface instance and ties it to the shell ports
// <port>_<signal>. The shell must name its clock clk and its reset rst_n.

// ----------------------------------------------------------------------------
// Stream into the unit
// ----------------------------------------------------------------------------
`define ZM_FLAT_STREAM_IN(instance, port, payload) \
  zm_stream_if #(.payload_t(payload)) instance (.clk(clk), .rst_n(rst_n)); \
  assign instance.valid  = port``_valid; \
  assign instance.last   = port``_last; \
  assign instance.data   = port``_data; \
  assign port``_ready    = instance.ready;

// ----------------------------------------------------------------------------
// Stream out of the unit
// ----------------------------------------------------------------------------
`define ZM_FLAT_STREAM_OUT(instance, port, payload) \
  zm_stream_if #(.payload_t(payload)) instance (.clk(clk), .rst_n(rst_n)); \
  assign port``_valid    = instance.valid; \
  assign port``_last     = instance.last; \
  assign port``_data     = instance.data; \
  assign instance.ready  = port``_ready;

// ----------------------------------------------------------------------------
// RAM port driven by the unit
// ----------------------------------------------------------------------------
`define ZM_FLAT_MEM_REQUESTER(instance, port, addr_width, data_width) \
  zm_mem_if #(.ADDR_WIDTH(addr_width), .DATA_WIDTH(data_width)) instance ( \
      .clk  (clk), \
      .rst_n(rst_n) \
  ); \
  assign port``_req      = instance.req; \
  assign port``_write    = instance.write; \
  assign port``_addr     = instance.addr; \
  assign port``_wdata    = instance.wdata; \
  assign instance.gnt    = port``_gnt; \
  assign instance.rvalid = port``_rvalid; \
  assign instance.rdata  = port``_rdata;

// ----------------------------------------------------------------------------
// RAM port answered by the unit
// ----------------------------------------------------------------------------
`define ZM_FLAT_MEM_RESPONDER(instance, port, addr_width, data_width) \
  zm_mem_if #(.ADDR_WIDTH(addr_width), .DATA_WIDTH(data_width)) instance ( \
      .clk  (clk), \
      .rst_n(rst_n) \
  ); \
  assign instance.req    = port``_req; \
  assign instance.write  = port``_write; \
  assign instance.addr   = port``_addr; \
  assign instance.wdata  = port``_wdata; \
  assign port``_gnt      = instance.gnt; \
  assign port``_rvalid   = instance.rvalid; \
  assign port``_rdata    = instance.rdata;

`endif
