// ============================================================================
// zm_mf_flat.sv : zm_mf with flat ports for synthesis
// ============================================================================

module zm_mf_flat
  import zm_pkg::*;
  import zm_gram_pkg::*;
  import zm_mf_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // Requests
    input  logic    req_valid,
    output logic    req_ready,
    input  logic    req_last,
    input  mf_req_t req_data,

    // Slot-store reads
    output logic                     slot_read_req,
    input  logic                     slot_read_gnt,
    output logic                     slot_read_write,
    output logic [SlotBeatAddrWidth-1:0] slot_read_addr,
    output logic [ AxiDataWidth-1:0] slot_read_wdata,
    input  logic                     slot_read_rvalid,
    input  logic [ AxiDataWidth-1:0] slot_read_rdata,

    // Exponent reads
    output logic                    exponent_read_req,
    input  logic                    exponent_read_gnt,
    output logic                    exponent_read_write,
    output logic [SlotExpAddrWidth-1:0] exponent_read_addr,
    output logic [ExpWordWidth-1:0] exponent_read_wdata,
    input  logic                    exponent_read_rvalid,
    input  logic [ExpWordWidth-1:0] exponent_read_rdata,

    // Channel-store reads
    output logic                      chan_read_req,
    input  logic                      chan_read_gnt,
    output logic                      chan_read_write,
    output logic [StoreAddrWidth-1:0] chan_read_addr,
    output logic [    StoreWidth-1:0] chan_read_wdata,
    input  logic                      chan_read_rvalid,
    input  logic [    StoreWidth-1:0] chan_read_rdata,

    // Matched-filter writes
    output logic                    mf_write_req,
    input  logic                    mf_write_gnt,
    output logic                    mf_write_write,
    output logic [SlotRowAddrWidth-1:0] mf_write_addr,
    output logic [ MfWordWidth-1:0] mf_write_wdata,
    input  logic                    mf_write_rvalid,
    input  logic [ MfWordWidth-1:0] mf_write_rdata,

    // Completions
    output logic     done_valid,
    input  logic     done_ready,
    output logic     done_last,
    output mf_done_t done_data
);

  zm_stream_if #(
      .payload_t(mf_req_t)
  ) req (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_stream_if #(
      .payload_t(mf_done_t)
  ) done (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_mem_if #(
      .ADDR_WIDTH(SlotBeatAddrWidth),
      .DATA_WIDTH(AxiDataWidth)
  ) slot_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_mem_if #(
      .ADDR_WIDTH(SlotExpAddrWidth),
      .DATA_WIDTH(ExpWordWidth)
  ) exp_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_mem_if #(
      .ADDR_WIDTH(StoreAddrWidth),
      .DATA_WIDTH(StoreWidth)
  ) chan_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_mem_if #(
      .ADDR_WIDTH(SlotRowAddrWidth),
      .DATA_WIDTH(MfWordWidth)
  ) mf_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign req.valid           = req_valid;
  assign req.last            = req_last;
  assign req.data            = req_data;
  assign req_ready           = req.ready;

  assign done_valid          = done.valid;
  assign done_last           = done.last;
  assign done_data           = done.data;
  assign done.ready          = done_ready;

  assign slot_read_req       = slot_rd.req;
  assign slot_read_write     = slot_rd.write;
  assign slot_read_addr      = slot_rd.addr;
  assign slot_read_wdata     = slot_rd.wdata;
  assign slot_rd.gnt         = slot_read_gnt;
  assign slot_rd.rvalid      = slot_read_rvalid;
  assign slot_rd.rdata       = slot_read_rdata;

  assign exponent_read_req   = exp_rd.req;
  assign exponent_read_write = exp_rd.write;
  assign exponent_read_addr  = exp_rd.addr;
  assign exponent_read_wdata = exp_rd.wdata;
  assign exp_rd.gnt          = exponent_read_gnt;
  assign exp_rd.rvalid       = exponent_read_rvalid;
  assign exp_rd.rdata        = exponent_read_rdata;

  assign chan_read_req       = chan_rd.req;
  assign chan_read_write     = chan_rd.write;
  assign chan_read_addr      = chan_rd.addr;
  assign chan_read_wdata     = chan_rd.wdata;
  assign chan_rd.gnt         = chan_read_gnt;
  assign chan_rd.rvalid      = chan_read_rvalid;
  assign chan_rd.rdata       = chan_read_rdata;

  assign mf_write_req        = mf_wr.req;
  assign mf_write_write      = mf_wr.write;
  assign mf_write_addr       = mf_wr.addr;
  assign mf_write_wdata      = mf_wr.wdata;
  assign mf_wr.gnt           = mf_write_gnt;
  assign mf_wr.rvalid        = mf_write_rvalid;
  assign mf_wr.rdata         = mf_write_rdata;

  zm_mf #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_mf (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .slot_rd(slot_rd),
      .exp_rd (exp_rd),
      .chan_rd(chan_rd),
      .mf_wr  (mf_wr),
      .done   (done)
  );

endmodule
