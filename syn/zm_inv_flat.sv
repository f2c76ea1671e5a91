// ============================================================================
// zm_inv_flat.sv : zm_inv with flat ports for synthesis
// ============================================================================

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

    // Results
    output logic      result_valid,
    input  logic      result_ready,
    output logic      result_last,
    output inv_resp_t result_data
);

  zm_stream_if #(
      .payload_t(inv_req_t)
  ) feedback_req (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_stream_if #(
      .payload_t(inv_req_t)
  ) firstpass_req (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_stream_if #(
      .payload_t(inv_req_t)
  ) downlink_req (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_stream_if #(
      .payload_t(inv_resp_t)
  ) result (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign feedback_req.valid  = feedback_valid;
  assign feedback_req.last   = feedback_last;
  assign feedback_req.data   = feedback_data;
  assign feedback_ready      = feedback_req.ready;

  assign firstpass_req.valid = firstpass_valid;
  assign firstpass_req.last  = firstpass_last;
  assign firstpass_req.data  = firstpass_data;
  assign firstpass_ready     = firstpass_req.ready;

  assign downlink_req.valid  = downlink_valid;
  assign downlink_req.last   = downlink_last;
  assign downlink_req.data   = downlink_data;
  assign downlink_ready      = downlink_req.ready;

  assign result_valid        = result.valid;
  assign result_last         = result.last;
  assign result_data         = result.data;
  assign result.ready        = result_ready;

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
      .result        (result)
  );

endmodule
