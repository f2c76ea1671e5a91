// ============================================================================
// zm_ingest_flat.sv : zm_ingest with flat ports for synthesis
// ============================================================================

`include "zm_flat_ports.svh"

module zm_ingest_flat
  import zm_pkg::*;
  import zm_ingest_pkg::*;
#(
    parameter int unsigned NUM_ANT        = 64,
    parameter int unsigned NUM_SUBCARRIER = NumSubcarrier
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 ul_valid,
    output logic                                 ul_ready,
    input  logic                                 ul_last,
    input  ul_beat_t                             ul_data,
    output logic                                 query_valid,
    input  logic                                 query_ready,
    output logic                                 query_last,
    output slot_query_t                          query_data,
    input  logic                                 answer_valid,
    output logic                                 answer_ready,
    input  logic                                 answer_last,
    input  slot_answer_t                         answer_data,
    input  logic                                 release_valid,
    input  region_t                              release_region,
    output logic                                 symbol_done_valid,
    output region_t                              symbol_done,
    output logic                                 slot_event_valid,
    output slot_event_t                          slot_event,
    input  logic                                 antenna_read_req,
    output logic                                 antenna_read_gnt,
    input  logic                                 antenna_read_write,
    input  logic         [SlotBeatAddrWidth-1:0] antenna_read_addr,
    input  logic         [        AxisWidth-1:0] antenna_read_wdata,
    output logic                                 antenna_read_rvalid,
    output logic         [        AxisWidth-1:0] antenna_read_rdata,
    input  logic                                 exponent_read_req,
    output logic                                 exponent_read_gnt,
    input  logic                                 exponent_read_write,
    input  logic         [ SlotExpAddrWidth-1:0] exponent_read_addr,
    input  logic         [     ExpWordWidth-1:0] exponent_read_wdata,
    output logic                                 exponent_read_rvalid,
    output logic         [     ExpWordWidth-1:0] exponent_read_rdata,
    input  logic                                 mf_write_req,
    output logic                                 mf_write_gnt,
    input  logic                                 mf_write_write,
    input  logic         [ SlotRowAddrWidth-1:0] mf_write_addr,
    input  logic         [      MfWordWidth-1:0] mf_write_wdata,
    output logic                                 mf_write_rvalid,
    output logic         [      MfWordWidth-1:0] mf_write_rdata,
    input  logic                                 mf_read_req,
    output logic                                 mf_read_gnt,
    input  logic                                 mf_read_write,
    input  logic         [ SlotRowAddrWidth-1:0] mf_read_addr,
    input  logic         [      MfWordWidth-1:0] mf_read_wdata,
    output logic                                 mf_read_rvalid,
    output logic         [      MfWordWidth-1:0] mf_read_rdata,
    input  logic                                 feedback_mf_read_req,
    output logic                                 feedback_mf_read_gnt,
    input  logic                                 feedback_mf_read_write,
    input  logic         [ SlotRowAddrWidth-1:0] feedback_mf_read_addr,
    input  logic         [      MfWordWidth-1:0] feedback_mf_read_wdata,
    output logic                                 feedback_mf_read_rvalid,
    output logic         [      MfWordWidth-1:0] feedback_mf_read_rdata,
    input  logic                                 soft_write_req,
    output logic                                 soft_write_gnt,
    input  logic                                 soft_write_write,
    input  logic         [ SlotRowAddrWidth-1:0] soft_write_addr,
    input  logic         [    SoftWordWidth-1:0] soft_write_wdata,
    output logic                                 soft_write_rvalid,
    output logic         [    SoftWordWidth-1:0] soft_write_rdata,
    input  logic                                 soft_read_req,
    output logic                                 soft_read_gnt,
    input  logic                                 soft_read_write,
    input  logic         [ SlotRowAddrWidth-1:0] soft_read_addr,
    input  logic         [    SoftWordWidth-1:0] soft_read_wdata,
    output logic                                 soft_read_rvalid,
    output logic         [    SoftWordWidth-1:0] soft_read_rdata
);

  `ZM_FLAT_STREAM_IN(ul, ul, ul_beat_t)
  `ZM_FLAT_STREAM_OUT(query, query, slot_query_t)
  `ZM_FLAT_STREAM_IN(answer, answer, slot_answer_t)
  `ZM_FLAT_MEM_RESPONDER(ant_rd, antenna_read, SlotBeatAddrWidth, AxisWidth)
  `ZM_FLAT_MEM_RESPONDER(exp_rd, exponent_read, SlotExpAddrWidth, ExpWordWidth)
  `ZM_FLAT_MEM_RESPONDER(mf_wr, mf_write, SlotRowAddrWidth, MfWordWidth)
  `ZM_FLAT_MEM_RESPONDER(mf_rd, mf_read, SlotRowAddrWidth, MfWordWidth)
  `ZM_FLAT_MEM_RESPONDER(fb_mf_rd, feedback_mf_read, SlotRowAddrWidth, MfWordWidth)
  `ZM_FLAT_MEM_RESPONDER(soft_wr, soft_write, SlotRowAddrWidth, SoftWordWidth)
  `ZM_FLAT_MEM_RESPONDER(soft_rd, soft_read, SlotRowAddrWidth, SoftWordWidth)

  zm_ingest #(
      .NUM_ANT(NUM_ANT),
      .NUM_SUBCARRIER(NUM_SUBCARRIER)
  ) u_ingest (
      .clk              (clk),
      .rst_n            (rst_n),
      .ul               (ul),
      .query            (query),
      .answer           (answer),
      .release_valid    (release_valid),
      .release_region   (release_region),
      .symbol_done_valid(symbol_done_valid),
      .symbol_done      (symbol_done),
      .slot_event_valid (slot_event_valid),
      .slot_event       (slot_event),
      .ant_rd           (ant_rd),
      .exp_rd           (exp_rd),
      .mf_wr            (mf_wr),
      .mf_rd            (mf_rd),
      .fb_mf_rd         (fb_mf_rd),
      .soft_wr          (soft_wr),
      .soft_rd          (soft_rd)
  );

endmodule
