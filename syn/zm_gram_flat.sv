// ============================================================================
// zm_gram_flat.sv : zm_gram with flat ports for synthesis
// ============================================================================

`include "zm_flat_ports.svh"

module zm_gram_flat
  import zm_pkg::*;
  import zm_gram_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic       [               3:0] dl_share,
    input  logic                            ul_req_valid,
    output logic                            ul_req_ready,
    input  logic                            ul_req_last,
    input  gram_req_t                       ul_req_data,
    input  logic                            ul_rows_valid,
    output logic                            ul_rows_ready,
    input  logic                            ul_rows_last,
    input  rd_data_t                        ul_rows_data,
    input  logic                            dl_req_valid,
    output logic                            dl_req_ready,
    input  logic                            dl_req_last,
    input  gram_req_t                       dl_req_data,
    input  logic                            dl_rows_valid,
    output logic                            dl_rows_ready,
    input  logic                            dl_rows_last,
    input  rd_data_t                        dl_rows_data,
    output logic                            ul_out_valid,
    input  logic                            ul_out_ready,
    output logic                            ul_out_last,
    output gram_beat_t                      ul_out_data,
    output logic                            spill_out_valid,
    input  logic                            spill_out_ready,
    output logic                            spill_out_last,
    output gram_beat_t                      spill_out_data,
    output logic                            dl_out_valid,
    input  logic                            dl_out_ready,
    output logic                            dl_out_last,
    output gram_beat_t                      dl_out_data,
    output logic                            chan_store_req,
    input  logic                            chan_store_gnt,
    output logic                            chan_store_write,
    output logic       [StoreAddrWidth-1:0] chan_store_addr,
    output logic       [    StoreWidth-1:0] chan_store_wdata,
    input  logic                            chan_store_rvalid,
    input  logic       [    StoreWidth-1:0] chan_store_rdata,
    output logic                            store_done_valid,
    input  logic                            store_done_ready,
    output logic                            store_done_last,
    output gram_done_t                      store_done_data
);

  `ZM_FLAT_STREAM_IN(ul_req, ul_req, gram_req_t)
  `ZM_FLAT_STREAM_IN(ul_rows, ul_rows, rd_data_t)
  `ZM_FLAT_STREAM_IN(dl_req, dl_req, gram_req_t)
  `ZM_FLAT_STREAM_IN(dl_rows, dl_rows, rd_data_t)
  `ZM_FLAT_STREAM_OUT(ul_out, ul_out, gram_beat_t)
  `ZM_FLAT_STREAM_OUT(spill_out, spill_out, gram_beat_t)
  `ZM_FLAT_STREAM_OUT(dl_out, dl_out, gram_beat_t)
  `ZM_FLAT_MEM_REQUESTER(chan_store, chan_store, StoreAddrWidth, StoreWidth)
  `ZM_FLAT_STREAM_OUT(store_done, store_done, gram_done_t)

  zm_gram #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_gram (
      .clk       (clk),
      .rst_n     (rst_n),
      .dl_share  (dl_share),
      .ul_req    (ul_req),
      .ul_rows   (ul_rows),
      .dl_req    (dl_req),
      .dl_rows   (dl_rows),
      .ul_out    (ul_out),
      .spill_out (spill_out),
      .dl_out    (dl_out),
      .chan_store(chan_store),
      .store_done(store_done)
  );

endmodule
