// ============================================================================
// zm_demap_flat.sv : zm_demap with flat ports for synthesis
// ============================================================================

`include "zm_flat_ports.svh"

module zm_demap_flat
  import zm_pkg::*;
  import zm_demap_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       first_in_valid,
    output logic       first_in_ready,
    input  logic       first_in_last,
    input  sym_beat_t  first_in_data,
    input  logic       feedback_in_valid,
    output logic       feedback_in_ready,
    input  logic       feedback_in_last,
    input  sym_beat_t  feedback_in_data,
    output logic       llr_out_valid,
    input  logic       llr_out_ready,
    output logic       llr_out_last,
    output llr_beat_t  llr_out_data,
    output logic       soft_out_valid,
    input  logic       soft_out_ready,
    output logic       soft_out_last,
    output soft_beat_t soft_out_data,
    output logic       delta_out_valid,
    input  logic       delta_out_ready,
    output logic       delta_out_last,
    output delta_rec_t delta_out_data
);

  `ZM_FLAT_STREAM_IN(first_in, first_in, sym_beat_t)
  `ZM_FLAT_STREAM_IN(feedback_in, feedback_in, sym_beat_t)
  `ZM_FLAT_STREAM_OUT(llr_out, llr_out, llr_beat_t)
  `ZM_FLAT_STREAM_OUT(soft_out, soft_out, soft_beat_t)
  `ZM_FLAT_STREAM_OUT(delta_out, delta_out, delta_rec_t)

  zm_demap u_demap (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_in   (first_in),
      .feedback_in(feedback_in),
      .llr_out    (llr_out),
      .soft_out   (soft_out),
      .delta_out  (delta_out)
  );

endmodule
