// ============================================================================
// zm_mf_flat.sv : zm_mf with flat ports for synthesis
// ============================================================================

`include "zm_flat_ports.svh"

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
    output logic                         slot_read_req,
    input  logic                         slot_read_gnt,
    output logic                         slot_read_write,
    output logic [SlotBeatAddrWidth-1:0] slot_read_addr,
    output logic [     AxiDataWidth-1:0] slot_read_wdata,
    input  logic                         slot_read_rvalid,
    input  logic [     AxiDataWidth-1:0] slot_read_rdata,

    // Exponent reads
    output logic                        exponent_read_req,
    input  logic                        exponent_read_gnt,
    output logic                        exponent_read_write,
    output logic [SlotExpAddrWidth-1:0] exponent_read_addr,
    output logic [    ExpWordWidth-1:0] exponent_read_wdata,
    input  logic                        exponent_read_rvalid,
    input  logic [    ExpWordWidth-1:0] exponent_read_rdata,

    // Channel-store reads
    output logic                      chan_read_req,
    input  logic                      chan_read_gnt,
    output logic                      chan_read_write,
    output logic [StoreAddrWidth-1:0] chan_read_addr,
    output logic [    StoreWidth-1:0] chan_read_wdata,
    input  logic                      chan_read_rvalid,
    input  logic [    StoreWidth-1:0] chan_read_rdata,

    // Matched-filter writes
    output logic                        mf_write_req,
    input  logic                        mf_write_gnt,
    output logic                        mf_write_write,
    output logic [SlotRowAddrWidth-1:0] mf_write_addr,
    output logic [     MfWordWidth-1:0] mf_write_wdata,
    input  logic                        mf_write_rvalid,
    input  logic [     MfWordWidth-1:0] mf_write_rdata,

    // Completions
    output logic     done_valid,
    input  logic     done_ready,
    output logic     done_last,
    output mf_done_t done_data
);

  `ZM_FLAT_STREAM_IN(req, req, mf_req_t)
  `ZM_FLAT_STREAM_OUT(done, done, mf_done_t)
  `ZM_FLAT_MEM_REQUESTER(slot_rd, slot_read, SlotBeatAddrWidth, AxiDataWidth)
  `ZM_FLAT_MEM_REQUESTER(exp_rd, exponent_read, SlotExpAddrWidth, ExpWordWidth)
  `ZM_FLAT_MEM_REQUESTER(chan_rd, chan_read, StoreAddrWidth, StoreWidth)
  `ZM_FLAT_MEM_REQUESTER(mf_wr, mf_write, SlotRowAddrWidth, MfWordWidth)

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
