// ============================================================================
// zm_ingest_store_checker.sv : slot store port and bank assertions
// ============================================================================

module zm_ingest_store_checker
  import zm_pkg::*;
  import zm_ingest_pkg::*;
#(
    parameter int unsigned NUM_ANT        = 64,
    parameter int unsigned NUM_SUBCARRIER = NumSubcarrier
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   ant_req,
    input logic                                   ant_write,
    input slot_beat_addr_t                        ant_addr,
    input logic                                   exp_req,
    input logic                                   exp_write,
    input slot_exp_addr_t                         exp_addr,
    input logic                                   mf_wr_req,
    input logic                                   mf_wr_write,
    input slot_row_addr_t                         mf_wr_addr,
    input logic                                   mf_rd_req,
    input logic                                   mf_rd_write,
    input slot_row_addr_t                         mf_rd_addr,
    input logic                                   fb_mf_rd_req,
    input logic                                   fb_mf_rd_write,
    input logic                                   fb_mf_rd_gnt,
    input slot_row_addr_t                         fb_mf_rd_addr,
    input logic                                   soft_wr_req,
    input logic                                   soft_wr_write,
    input slot_row_addr_t                         soft_wr_addr,
    input logic                                   soft_rd_req,
    input logic                                   soft_rd_write,
    input slot_row_addr_t                         soft_rd_addr,
    input logic                                   write_valid,
    input logic            [     RegionWidth-1:0] write_region,
    input logic            [SampleGroupWidth-1:0] write_group,
    input logic                                   ant_valid1,
    input logic            [     RegionWidth-1:0] ant_region1,
    input logic            [SampleGroupWidth-1:0] ant_group1,
    input logic                                   mf_wr_valid1,
    input logic                                   mf_rd_valid1,
    input logic            [     RegionWidth-1:0] mf_wr_region1,
    input logic            [     RegionWidth-1:0] mf_rd_region1,
    input logic                                   fb_mf_rd_valid1,
    input logic            [     RegionWidth-1:0] fb_mf_rd_region1,
    input logic                                   mf_wr_gnt,
    input logic                                   mf_rd_gnt,
    input logic            [     RegionWidth-1:0] mf_wr_region,
    input logic            [     RegionWidth-1:0] mf_rd_region,
    input logic            [     RegionWidth-1:0] fb_mf_rd_region,
    input logic                                   soft_wr_valid1,
    input logic                                   soft_rd_valid1,
    input logic            [     RegionWidth-1:0] soft_wr_region1,
    input logic            [     RegionWidth-1:0] soft_rd_region1
);

  localparam int unsigned NumGroup = NUM_ANT / AntPerBeat;
  localparam int unsigned NumPrbParam = NUM_SUBCARRIER / ScPerPrb;

  function automatic logic row_legal(input logic [SymbolWidth-1:0] symbol,
                                     input logic [ScWidth-1:0] subcarrier);
    return 32'(symbol) < NumSymbol && 32'(subcarrier) < NUM_SUBCARRIER;
  endfunction

  logic unused_buffers;
  assign unused_buffers = ^{ant_addr.buffer, exp_addr.buffer, mf_wr_addr.buffer, mf_rd_addr.buffer,
                            fb_mf_rd_addr.buffer, soft_wr_addr.buffer, soft_rd_addr.buffer};

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  a_ant_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      ant_req |-> !ant_write && 32'(ant_addr.symbol) < NumSymbol &&
      32'(ant_addr.subcarrier) < NUM_SUBCARRIER && 32'(ant_addr.group) < NumGroup)
  else $error("zm_ingest: illegal antenna read");

  a_exp_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      exp_req |-> !exp_write && 32'(exp_addr.symbol) < NumSymbol &&
      32'(exp_addr.prb) < NumPrbParam)
  else $error("zm_ingest: illegal exponent read");

  a_mf_wr_request :
  assert property (@(posedge clk) disable iff (!rst_n) mf_wr_req |-> mf_wr_write && row_legal(
      mf_wr_addr.symbol, mf_wr_addr.subcarrier
  ))
  else $error("zm_ingest: illegal mf write");

  a_mf_rd_request :
  assert property (@(posedge clk) disable iff (!rst_n) mf_rd_req |-> !mf_rd_write && row_legal(
      mf_rd_addr.symbol, mf_rd_addr.subcarrier
  ))
  else $error("zm_ingest: illegal mf read");

  a_fb_mf_rd_request :
  assert property (@(posedge clk) disable iff (!rst_n) fb_mf_rd_req |-> !fb_mf_rd_write && row_legal(
      fb_mf_rd_addr.symbol, fb_mf_rd_addr.subcarrier
  ))
  else $error("zm_ingest: illegal feedback mf read");

  // The feedback mf read waits only for a first-pass access of its region
  a_fb_mf_rd_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_mf_rd_req && !fb_mf_rd_write &&
      !(mf_wr_gnt && mf_wr_region == fb_mf_rd_region) &&
      !(mf_rd_gnt && mf_rd_region == fb_mf_rd_region) |-> fb_mf_rd_gnt)
  else $error("zm_ingest: feedback mf read refused without a conflict");

  a_soft_wr_request :
  assert property (@(posedge clk) disable iff (!rst_n) soft_wr_req |-> soft_wr_write && row_legal(
      soft_wr_addr.symbol, soft_wr_addr.subcarrier
  ))
  else $error("zm_ingest: illegal soft-symbol write");

  a_soft_rd_request :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rd_req |-> !soft_rd_write && row_legal(
      soft_rd_addr.symbol, soft_rd_addr.subcarrier
  ))
  else $error("zm_ingest: illegal soft-symbol read");

  // --------------------------------------------------------------------------
  // One access per bank and cycle
  // --------------------------------------------------------------------------
  a_ant_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_valid && ant_valid1 && write_region == ant_region1 && write_group == ant_group1))
  else $error("zm_ingest: antenna bank written and read in one cycle");

  a_mf_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mf_wr_valid1 && mf_rd_valid1 && mf_wr_region1 == mf_rd_region1))
  else $error("zm_ingest: mf bank written and read in one cycle");

  a_fb_mf_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fb_mf_rd_valid1 && ((mf_wr_valid1 && mf_wr_region1 == fb_mf_rd_region1) ||
                            (mf_rd_valid1 && mf_rd_region1 == fb_mf_rd_region1))))
  else $error("zm_ingest: mf bank accessed by the feedback read and another port in one cycle");

  a_soft_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(soft_wr_valid1 && soft_rd_valid1 && soft_wr_region1 == soft_rd_region1))
  else $error("zm_ingest: soft-symbol bank written and read in one cycle");

endmodule

bind zm_ingest_store zm_ingest_store_checker #(
    .NUM_ANT       (NUM_ANT),
    .NUM_SUBCARRIER(NUM_SUBCARRIER)
) u_zm_ingest_store_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ant_req         (ant_rd.req),
    .ant_write       (ant_rd.write),
    .ant_addr        (ant_addr),
    .exp_req         (exp_rd.req),
    .exp_write       (exp_rd.write),
    .exp_addr        (exp_addr),
    .mf_wr_req       (mf_wr.req),
    .mf_wr_write     (mf_wr.write),
    .mf_wr_addr      (mf_wr_addr),
    .mf_rd_req       (mf_rd.req),
    .mf_rd_write     (mf_rd.write),
    .mf_rd_addr      (mf_rd_addr),
    .fb_mf_rd_req    (fb_mf_rd.req),
    .fb_mf_rd_write  (fb_mf_rd.write),
    .fb_mf_rd_gnt    (fb_mf_rd.gnt),
    .fb_mf_rd_addr   (fb_mf_rd_addr),
    .soft_wr_req     (soft_wr.req),
    .soft_wr_write   (soft_wr.write),
    .soft_wr_addr    (soft_wr_addr),
    .soft_rd_req     (soft_rd.req),
    .soft_rd_write   (soft_rd.write),
    .soft_rd_addr    (soft_rd_addr),
    .write_valid     (write_valid),
    .write_region    (write_beat.region),
    .write_group     (write_beat.group),
    .ant_valid1      (ant_valid1),
    .ant_region1     (ant_region1),
    .ant_group1      (ant_group1),
    .mf_wr_valid1    (mf_wr_valid1),
    .mf_rd_valid1    (mf_rd_valid1),
    .mf_wr_region1   (mf_wr_region1),
    .mf_rd_region1   (mf_rd_region1),
    .fb_mf_rd_valid1 (fb_mf_rd_valid1),
    .fb_mf_rd_region1(fb_mf_rd_region1),
    .mf_wr_gnt       (mf_wr.gnt),
    .mf_rd_gnt       (mf_rd.gnt),
    .mf_wr_region    (mf_wr_region),
    .mf_rd_region    (mf_rd_region),
    .fb_mf_rd_region (fb_mf_rd_region),
    .soft_wr_valid1  (soft_wr_valid1),
    .soft_rd_valid1  (soft_rd_valid1),
    .soft_wr_region1 (soft_wr_region1),
    .soft_rd_region1 (soft_rd_region1)
);
