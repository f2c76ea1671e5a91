// ============================================================================
// zm_inv_flat.sv : zm_inv with flat ports for synthesis
// ============================================================================

`include "zm_flat_ports.svh"

module zm_inv_flat
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input logic           clk,
    input logic           rst_n,
    input logic    [ 3:0] dl_share,
    input logic           feedback_burst,
    input logic    [15:0] pivot_min,
    input ufloat_t        resid_bound,

    // Feedback requests
    input  logic     feedback_valid,
    output logic     feedback_ready,
    input  logic     feedback_last,
    input  inv_req_t feedback_data,

    // First-pass requests
    input  logic     firstpass_valid,
    output logic     firstpass_ready,
    input  logic     firstpass_last,
    input  inv_req_t firstpass_data,

    // Downlink requests
    input  logic     downlink_valid,
    output logic     downlink_ready,
    input  logic     downlink_last,
    input  inv_req_t downlink_data,

    // Uplink results
    output logic      ul_result_valid,
    input  logic      ul_result_ready,
    output logic      ul_result_last,
    output inv_resp_t ul_result_data,

    // Downlink results
    output logic      dl_result_valid,
    input  logic      dl_result_ready,
    output logic      dl_result_last,
    output inv_resp_t dl_result_data
);

  `ZM_FLAT_STREAM_IN(feedback_req, feedback, inv_req_t)
  `ZM_FLAT_STREAM_IN(firstpass_req, firstpass, inv_req_t)
  `ZM_FLAT_STREAM_IN(downlink_req, downlink, inv_req_t)
  `ZM_FLAT_STREAM_OUT(ul_result, ul_result, inv_resp_t)
  `ZM_FLAT_STREAM_OUT(dl_result, dl_result, inv_resp_t)

  zm_inv #(
      .NUM_LAYER(NUM_LAYER)
  ) u_inv (
      .clk           (clk),
      .rst_n         (rst_n),
      .dl_share      (dl_share),
      .feedback_burst(feedback_burst),
      .pivot_min     (pivot_min),
      .resid_bound   (resid_bound),
      .feedback_req  (feedback_req),
      .firstpass_req (firstpass_req),
      .downlink_req  (downlink_req),
      .ul_result     (ul_result),
      .dl_result     (dl_result)
  );

endmodule
