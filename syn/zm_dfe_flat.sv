// ============================================================================
// zm_dfe_flat.sv : zm_dfe with flat ports for synthesis
// ============================================================================

`include "zm_flat_ports.svh"

module zm_dfe_flat
  import zm_pkg::*;
  import zm_dfe_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            weight_job_valid,
    output logic                                            weight_job_ready,
    input  logic                                            weight_job_last,
    input  weight_job_t                                     weight_job_data,
    input  logic                                            gram_in_valid,
    output logic                                            gram_in_ready,
    input  logic                                            gram_in_last,
    input  zm_gram_pkg::gram_beat_t                         gram_in_data,
    output logic                                            inv_req_valid,
    input  logic                                            inv_req_ready,
    output logic                                            inv_req_last,
    output zm_inv_pkg::inv_req_t                            inv_req_data,
    input  logic                                            inv_resp_valid,
    output logic                                            inv_resp_ready,
    input  logic                                            inv_resp_last,
    input  zm_inv_pkg::inv_resp_t                           inv_resp_data,
    output logic                                            weight_stats_valid,
    input  logic                                            weight_stats_ready,
    output logic                                            weight_stats_last,
    output weight_stats_t                                   weight_stats_data,
    input  logic                                            eq_cmd_valid,
    output logic                                            eq_cmd_ready,
    input  logic                                            eq_cmd_last,
    input  eq_cmd_t                                         eq_cmd_data,
    output logic                                            eq_done_valid,
    input  logic                                            eq_done_ready,
    output logic                                            eq_done_last,
    output eq_done_t                                        eq_done_data,
    output logic                                            mf_read_req,
    input  logic                                            mf_read_gnt,
    output logic                                            mf_read_write,
    output logic                     [SlotRowAddrWidth-1:0] mf_read_addr,
    output logic                     [     MfWordWidth-1:0] mf_read_wdata,
    input  logic                                            mf_read_rvalid,
    input  logic                     [     MfWordWidth-1:0] mf_read_rdata,
    output logic                                            dft_in_valid,
    input  logic                                            dft_in_ready,
    output logic                                            dft_in_last,
    output dft_beat_t                                       dft_in_data,
    input  logic                                            dft_out_valid,
    output logic                                            dft_out_ready,
    input  logic                                            dft_out_last,
    input  dft_beat_t                                       dft_out_data,
    output logic                                            demap_out_valid,
    input  logic                                            demap_out_ready,
    output logic                                            demap_out_last,
    output sym_beat_t                                       demap_out_data,
    input  logic                                            feedback_weight_job_valid,
    output logic                                            feedback_weight_job_ready,
    input  logic                                            feedback_weight_job_last,
    input  weight_job_t                                     feedback_weight_job_data,
    input  logic                                            feedback_gram_in_valid,
    output logic                                            feedback_gram_in_ready,
    input  logic                                            feedback_gram_in_last,
    input  zm_gram_pkg::gram_beat_t                         feedback_gram_in_data,
    output logic                                            feedback_inv_req_valid,
    input  logic                                            feedback_inv_req_ready,
    output logic                                            feedback_inv_req_last,
    output zm_inv_pkg::inv_req_t                            feedback_inv_req_data,
    output logic                                            feedback_weight_stats_valid,
    input  logic                                            feedback_weight_stats_ready,
    output logic                                            feedback_weight_stats_last,
    output weight_stats_t                                   feedback_weight_stats_data,
    input  logic                                            feedback_cmd_valid,
    output logic                                            feedback_cmd_ready,
    input  logic                                            feedback_cmd_last,
    input  eq_cmd_t                                         feedback_cmd_data,
    output logic                                            feedback_done_valid,
    input  logic                                            feedback_done_ready,
    output logic                                            feedback_done_last,
    output eq_done_t                                        feedback_done_data,
    output logic                                            feedback_mf_read_req,
    input  logic                                            feedback_mf_read_gnt,
    output logic                                            feedback_mf_read_write,
    output logic                     [SlotRowAddrWidth-1:0] feedback_mf_read_addr,
    output logic                     [     MfWordWidth-1:0] feedback_mf_read_wdata,
    input  logic                                            feedback_mf_read_rvalid,
    input  logic                     [     MfWordWidth-1:0] feedback_mf_read_rdata,
    output logic                                            soft_read_req,
    input  logic                                            soft_read_gnt,
    output logic                                            soft_read_write,
    output logic                     [SlotRowAddrWidth-1:0] soft_read_addr,
    output logic                     [   SoftWordWidth-1:0] soft_read_wdata,
    input  logic                                            soft_read_rvalid,
    input  logic                     [   SoftWordWidth-1:0] soft_read_rdata,
    output logic                                            feedback_dft_in_valid,
    input  logic                                            feedback_dft_in_ready,
    output logic                                            feedback_dft_in_last,
    output dft_beat_t                                       feedback_dft_in_data,
    input  logic                                            feedback_dft_out_valid,
    output logic                                            feedback_dft_out_ready,
    input  logic                                            feedback_dft_out_last,
    input  dft_beat_t                                       feedback_dft_out_data,
    output logic                                            feedback_demap_out_valid,
    input  logic                                            feedback_demap_out_ready,
    output logic                                            feedback_demap_out_last,
    output sym_beat_t                                       feedback_demap_out_data,
    input  logic                                            soft_in_valid,
    output logic                                            soft_in_ready,
    input  logic                                            soft_in_last,
    input  zm_demap_pkg::soft_beat_t                        soft_in_data,
    output logic                                            soft_dft_in_valid,
    input  logic                                            soft_dft_in_ready,
    output logic                                            soft_dft_in_last,
    output dft_beat_t                                       soft_dft_in_data,
    input  logic                                            soft_dft_out_valid,
    output logic                                            soft_dft_out_ready,
    input  logic                                            soft_dft_out_last,
    input  dft_beat_t                                       soft_dft_out_data,
    output logic                                            soft_write_req,
    input  logic                                            soft_write_gnt,
    output logic                                            soft_write_write,
    output logic                     [SlotRowAddrWidth-1:0] soft_write_addr,
    output logic                     [   SoftWordWidth-1:0] soft_write_wdata,
    input  logic                                            soft_write_rvalid,
    input  logic                     [   SoftWordWidth-1:0] soft_write_rdata,
    output logic                                            soft_done_valid,
    input  logic                                            soft_done_ready,
    output logic                                            soft_done_last,
    output eq_done_t                                        soft_done_data
);

  `ZM_FLAT_STREAM_IN(weight_job, weight_job, weight_job_t)
  `ZM_FLAT_STREAM_IN(gram_in, gram_in, zm_gram_pkg::gram_beat_t)
  `ZM_FLAT_STREAM_OUT(inv_req, inv_req, zm_inv_pkg::inv_req_t)
  `ZM_FLAT_STREAM_IN(inv_resp, inv_resp, zm_inv_pkg::inv_resp_t)
  `ZM_FLAT_STREAM_OUT(weight_stats, weight_stats, weight_stats_t)
  `ZM_FLAT_STREAM_IN(eq_cmd, eq_cmd, eq_cmd_t)
  `ZM_FLAT_STREAM_OUT(eq_done, eq_done, eq_done_t)
  `ZM_FLAT_MEM_REQUESTER(mf_rd, mf_read, SlotRowAddrWidth, MfWordWidth)
  `ZM_FLAT_STREAM_OUT(dft_in, dft_in, dft_beat_t)
  `ZM_FLAT_STREAM_IN(dft_out, dft_out, dft_beat_t)
  `ZM_FLAT_STREAM_OUT(demap_out, demap_out, sym_beat_t)
  `ZM_FLAT_STREAM_IN(fb_weight_job, feedback_weight_job, weight_job_t)
  `ZM_FLAT_STREAM_IN(fb_gram_in, feedback_gram_in, zm_gram_pkg::gram_beat_t)
  `ZM_FLAT_STREAM_OUT(fb_inv_req, feedback_inv_req, zm_inv_pkg::inv_req_t)
  `ZM_FLAT_STREAM_OUT(fb_weight_stats, feedback_weight_stats, weight_stats_t)
  `ZM_FLAT_STREAM_IN(fb_cmd, feedback_cmd, eq_cmd_t)
  `ZM_FLAT_STREAM_OUT(fb_done, feedback_done, eq_done_t)
  `ZM_FLAT_MEM_REQUESTER(fb_mf_rd, feedback_mf_read, SlotRowAddrWidth, MfWordWidth)
  `ZM_FLAT_MEM_REQUESTER(soft_rd, soft_read, SlotRowAddrWidth, SoftWordWidth)
  `ZM_FLAT_STREAM_OUT(fb_dft_in, feedback_dft_in, dft_beat_t)
  `ZM_FLAT_STREAM_IN(fb_dft_out, feedback_dft_out, dft_beat_t)
  `ZM_FLAT_STREAM_OUT(fb_demap_out, feedback_demap_out, sym_beat_t)
  `ZM_FLAT_STREAM_IN(soft_in, soft_in, zm_demap_pkg::soft_beat_t)
  `ZM_FLAT_STREAM_OUT(soft_dft_in, soft_dft_in, dft_beat_t)
  `ZM_FLAT_STREAM_IN(soft_dft_out, soft_dft_out, dft_beat_t)
  `ZM_FLAT_MEM_REQUESTER(soft_wr, soft_write, SlotRowAddrWidth, SoftWordWidth)
  `ZM_FLAT_STREAM_OUT(soft_done, soft_done, eq_done_t)

  zm_dfe #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_dfe (
      .clk            (clk),
      .rst_n          (rst_n),
      .weight_job     (weight_job),
      .gram_in        (gram_in),
      .inv_req        (inv_req),
      .inv_resp       (inv_resp),
      .weight_stats   (weight_stats),
      .eq_cmd         (eq_cmd),
      .eq_done        (eq_done),
      .mf_rd          (mf_rd),
      .dft_in         (dft_in),
      .dft_out        (dft_out),
      .demap_out      (demap_out),
      .fb_weight_job  (fb_weight_job),
      .fb_gram_in     (fb_gram_in),
      .fb_inv_req     (fb_inv_req),
      .fb_weight_stats(fb_weight_stats),
      .fb_cmd         (fb_cmd),
      .fb_done        (fb_done),
      .fb_mf_rd       (fb_mf_rd),
      .soft_rd        (soft_rd),
      .fb_dft_in      (fb_dft_in),
      .fb_dft_out     (fb_dft_out),
      .fb_demap_out   (fb_demap_out),
      .soft_in        (soft_in),
      .soft_dft_in    (soft_dft_in),
      .soft_dft_out   (soft_dft_out),
      .soft_wr        (soft_wr),
      .soft_done      (soft_done)
  );

endmodule
