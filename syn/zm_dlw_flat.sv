// ============================================================================
// zm_dlw_flat.sv : zm_dlw with flat ports for synthesis
// ============================================================================

`include "zm_flat_ports.svh"

module zm_dlw_flat
  import zm_pkg::*;
  import zm_dlw_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     job_in_valid,
    output logic                                     job_in_ready,
    input  logic                                     job_in_last,
    input  dlw_job_t                                 job_in_data,
    output logic                                     chan_req_valid,
    input  logic                                     chan_req_ready,
    output logic                                     chan_req_last,
    output rd_req_t                                  chan_req_data,
    input  logic                                     chan_data_valid,
    output logic                                     chan_data_ready,
    input  logic                                     chan_data_last,
    input  rd_data_t                                 chan_data_data,
    output logic                                     gram_req_valid,
    input  logic                                     gram_req_ready,
    output logic                                     gram_req_last,
    output zm_gram_pkg::gram_req_t                   gram_req_data,
    output logic                                     gram_rows_valid,
    input  logic                                     gram_rows_ready,
    output logic                                     gram_rows_last,
    output rd_data_t                                 gram_rows_data,
    input  logic                                     gram_in_valid,
    output logic                                     gram_in_ready,
    input  logic                                     gram_in_last,
    input  zm_gram_pkg::gram_beat_t                  gram_in_data,
    output logic                                     inv_req_valid,
    input  logic                                     inv_req_ready,
    output logic                                     inv_req_last,
    output zm_inv_pkg::inv_req_t                     inv_req_data,
    input  logic                                     inv_in_valid,
    output logic                                     inv_in_ready,
    input  logic                                     inv_in_last,
    input  zm_inv_pkg::inv_resp_t                    inv_in_data,
    output logic                                     weight_out_valid,
    input  logic                                     weight_out_ready,
    output logic                                     weight_out_last,
    output zm_prec_pkg::weight_beat_t                weight_out_data,
    output logic                                     done_out_valid,
    input  logic                                     done_out_ready,
    output logic                                     done_out_last,
    output dlw_done_t                                done_out_data,
    input  logic                      [         1:0] free_buffers,
    input  logic                                     abort_valid,
    input  logic                      [TagWidth-1:0] abort_tag,
    input  logic                                     flush
);

  `ZM_FLAT_STREAM_IN(job_in, job_in, dlw_job_t)
  `ZM_FLAT_STREAM_OUT(chan_req, chan_req, rd_req_t)
  `ZM_FLAT_STREAM_IN(chan_data, chan_data, rd_data_t)
  `ZM_FLAT_STREAM_OUT(gram_req, gram_req, zm_gram_pkg::gram_req_t)
  `ZM_FLAT_STREAM_OUT(gram_rows, gram_rows, rd_data_t)
  `ZM_FLAT_STREAM_IN(gram_in, gram_in, zm_gram_pkg::gram_beat_t)
  `ZM_FLAT_STREAM_OUT(inv_req, inv_req, zm_inv_pkg::inv_req_t)
  `ZM_FLAT_STREAM_IN(inv_in, inv_in, zm_inv_pkg::inv_resp_t)
  `ZM_FLAT_STREAM_OUT(weight_out, weight_out, zm_prec_pkg::weight_beat_t)
  `ZM_FLAT_STREAM_OUT(done_out, done_out, dlw_done_t)

  zm_dlw #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_dlw (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_in      (job_in),
      .chan_req    (chan_req),
      .chan_data   (chan_data),
      .gram_req    (gram_req),
      .gram_rows   (gram_rows),
      .gram_in     (gram_in),
      .inv_req     (inv_req),
      .inv_in      (inv_in),
      .weight_out  (weight_out),
      .done_out    (done_out),
      .free_buffers(free_buffers),
      .abort_valid (abort_valid),
      .abort_tag   (abort_tag),
      .flush       (flush)
  );

endmodule
