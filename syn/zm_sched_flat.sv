// ============================================================================
// zm_sched_flat.sv : zm_sched with flat ports for synthesis
// ============================================================================

`include "zm_flat_ports.svh"

module zm_sched_flat
  import zm_pkg::*;
  import zm_sched_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // Descriptors and records
    input  logic                   ul_desc_valid,
    output logic                   ul_desc_ready,
    input  logic                   ul_desc_last,
    input  zm_dma_pkg::desc_item_t ul_desc_data,
    output logic                   cpl_valid,
    input  logic                   cpl_ready,
    output logic                   cpl_last,
    output cpl_rec_t               cpl_data,
    input  logic                   cpl_room,

    // Tables
    output logic     noise_req_valid,
    input  logic     noise_req_ready,
    output logic     noise_req_last,
    output rd_req_t  noise_req_data,
    input  logic     noise_data_valid,
    output logic     noise_data_ready,
    input  logic     noise_data_last,
    input  rd_data_t noise_data_data,
    output logic     chan_req_valid,
    input  logic     chan_req_ready,
    output logic     chan_req_last,
    output rd_req_t  chan_req_data,
    input  logic     chan_data_valid,
    output logic     chan_data_ready,
    input  logic     chan_data_last,
    input  rd_data_t chan_data_data,

    // Gram unit and equalizer weights
    output logic                    gram_req_valid,
    input  logic                    gram_req_ready,
    output logic                    gram_req_last,
    output zm_gram_pkg::gram_req_t  gram_req_data,
    output logic                    gram_rows_valid,
    input  logic                    gram_rows_ready,
    output logic                    gram_rows_last,
    output rd_data_t                gram_rows_data,
    input  logic                    gram_done_valid,
    output logic                    gram_done_ready,
    input  logic                    gram_done_last,
    input  zm_gram_pkg::gram_done_t gram_done_data,
    input  logic                    gram_spill_valid,
    output logic                    gram_spill_ready,
    input  logic                    gram_spill_last,
    input  zm_gram_pkg::gram_beat_t gram_spill_data,
    output logic                    weight_job_valid,
    input  logic                    weight_job_ready,
    output logic                    weight_job_last,
    output weight_job_t             weight_job_data,
    input  logic                    weight_stats_valid,
    output logic                    weight_stats_ready,
    input  logic                    weight_stats_last,
    input  weight_stats_t           weight_stats_data,

    // Slot binding and regions
    input  logic                        slot_query_valid,
    output logic                        slot_query_ready,
    input  logic                        slot_query_last,
    input  zm_ingest_pkg::slot_query_t  slot_query_data,
    output logic                        slot_answer_valid,
    input  logic                        slot_answer_ready,
    output logic                        slot_answer_last,
    output zm_ingest_pkg::slot_answer_t slot_answer_data,
    output logic                        release_valid,
    output zm_ingest_pkg::region_t      release_region,
    input  logic                        symbol_done_valid,
    input  zm_ingest_pkg::region_t      symbol_done,
    input  logic                        slot_event_valid,
    input  zm_ingest_pkg::slot_event_t  slot_event,
    input  logic                        ul_valid,
    input  logic                        ul_ready,

    // First pass
    output logic                mf_req_valid,
    input  logic                mf_req_ready,
    output logic                mf_req_last,
    output zm_mf_pkg::mf_req_t  mf_req_data,
    input  logic                mf_done_valid,
    output logic                mf_done_ready,
    input  logic                mf_done_last,
    input  zm_mf_pkg::mf_done_t mf_done_data,
    output logic                eq_cmd_valid,
    input  logic                eq_cmd_ready,
    output logic                eq_cmd_last,
    output eq_cmd_t             eq_cmd_data,
    input  logic                eq_done_valid,
    output logic                eq_done_ready,
    input  logic                eq_done_last,
    input  eq_done_t            eq_done_data,

    // Feedback passes
    input  logic                    [AxiAddrWidth-1:0] spill_base,
    output logic                                       feedback_burst,
    output logic                                       spill_write_req_valid,
    input  logic                                       spill_write_req_ready,
    output logic                                       spill_write_req_last,
    output wr_req_t                                    spill_write_req_data,
    output logic                                       spill_write_data_valid,
    input  logic                                       spill_write_data_ready,
    output logic                                       spill_write_data_last,
    output wr_data_t                                   spill_write_data_data,
    input  logic                                       spill_write_rsp_valid,
    output logic                                       spill_write_rsp_ready,
    input  logic                                       spill_write_rsp_last,
    input  logic                                       spill_write_rsp_data,
    output logic                                       spill_read_req_valid,
    input  logic                                       spill_read_req_ready,
    output logic                                       spill_read_req_last,
    output rd_req_t                                    spill_read_req_data,
    input  logic                                       spill_read_data_valid,
    output logic                                       spill_read_data_ready,
    input  logic                                       spill_read_data_last,
    input  rd_data_t                                   spill_read_data_data,
    output logic                                       feedback_gram_valid,
    input  logic                                       feedback_gram_ready,
    output logic                                       feedback_gram_last,
    output zm_gram_pkg::gram_beat_t                    feedback_gram_data,
    output logic                                       feedback_weight_job_valid,
    input  logic                                       feedback_weight_job_ready,
    output logic                                       feedback_weight_job_last,
    output weight_job_t                                feedback_weight_job_data,
    input  logic                                       feedback_weight_stats_valid,
    output logic                                       feedback_weight_stats_ready,
    input  logic                                       feedback_weight_stats_last,
    input  weight_stats_t                              feedback_weight_stats_data,
    output logic                                       feedback_cmd_valid,
    input  logic                                       feedback_cmd_ready,
    output logic                                       feedback_cmd_last,
    output eq_cmd_t                                    feedback_cmd_data,
    input  logic                                       feedback_done_valid,
    output logic                                       feedback_done_ready,
    input  logic                                       feedback_done_last,
    input  eq_done_t                                   feedback_done_data,
    input  logic                                       soft_done_valid,
    output logic                                       soft_done_ready,
    input  logic                                       soft_done_last,
    input  eq_done_t                                   soft_done_data,

    // LLR stream
    input  logic                     delta_valid,
    output logic                     delta_ready,
    input  logic                     delta_last,
    input  zm_demap_pkg::delta_rec_t delta_data,
    input  logic                     llr_in_valid,
    output logic                     llr_in_ready,
    input  logic                     llr_in_last,
    input  llr_beat_t                llr_in_data,
    output logic                     llr_out_valid,
    input  logic                     llr_out_ready,
    output logic                     llr_out_last,
    output llr_beat_t                llr_out_data,

    // Control and events
    input  logic                enable,
    input  logic                abort_all,
    input  logic                abort_tag_valid,
    input  logic [TagWidth-1:0] abort_tag,
    input  logic                flush_req,
    output logic                flush_done,
    output logic                sched_idle,
    output logic                ev_slot_drop,
    output logic                ev_input_err,
    output logic                ev_ul_job_done,
    output logic                ev_in_stall,
    output logic                slot_cycles_valid,
    output logic [        31:0] slot_cycles
);

  `ZM_FLAT_STREAM_IN(ul_desc, ul_desc, zm_dma_pkg::desc_item_t)
  `ZM_FLAT_STREAM_OUT(cpl, cpl, cpl_rec_t)
  `ZM_FLAT_STREAM_OUT(noise_req, noise_req, rd_req_t)
  `ZM_FLAT_STREAM_IN(noise_data, noise_data, rd_data_t)
  `ZM_FLAT_STREAM_OUT(chan_req, chan_req, rd_req_t)
  `ZM_FLAT_STREAM_IN(chan_data, chan_data, rd_data_t)
  `ZM_FLAT_STREAM_OUT(gram_req, gram_req, zm_gram_pkg::gram_req_t)
  `ZM_FLAT_STREAM_OUT(gram_rows, gram_rows, rd_data_t)
  `ZM_FLAT_STREAM_IN(gram_done, gram_done, zm_gram_pkg::gram_done_t)
  `ZM_FLAT_STREAM_IN(gram_spill, gram_spill, zm_gram_pkg::gram_beat_t)
  `ZM_FLAT_STREAM_OUT(weight_job, weight_job, weight_job_t)
  `ZM_FLAT_STREAM_IN(weight_stats, weight_stats, weight_stats_t)
  `ZM_FLAT_STREAM_IN(slot_query, slot_query, zm_ingest_pkg::slot_query_t)
  `ZM_FLAT_STREAM_OUT(slot_answer, slot_answer, zm_ingest_pkg::slot_answer_t)
  `ZM_FLAT_STREAM_OUT(mf_req, mf_req, zm_mf_pkg::mf_req_t)
  `ZM_FLAT_STREAM_IN(mf_done, mf_done, zm_mf_pkg::mf_done_t)
  `ZM_FLAT_STREAM_OUT(eq_cmd, eq_cmd, eq_cmd_t)
  `ZM_FLAT_STREAM_IN(eq_done, eq_done, eq_done_t)
  `ZM_FLAT_STREAM_OUT(spill_wr_req, spill_write_req, wr_req_t)
  `ZM_FLAT_STREAM_OUT(spill_wr_data, spill_write_data, wr_data_t)
  `ZM_FLAT_STREAM_IN(spill_wr_rsp, spill_write_rsp, logic)
  `ZM_FLAT_STREAM_OUT(spill_rd_req, spill_read_req, rd_req_t)
  `ZM_FLAT_STREAM_IN(spill_rd_data, spill_read_data, rd_data_t)
  `ZM_FLAT_STREAM_OUT(fb_gram, feedback_gram, zm_gram_pkg::gram_beat_t)
  `ZM_FLAT_STREAM_OUT(fb_weight_job, feedback_weight_job, weight_job_t)
  `ZM_FLAT_STREAM_IN(fb_weight_stats, feedback_weight_stats, weight_stats_t)
  `ZM_FLAT_STREAM_OUT(fb_cmd, feedback_cmd, eq_cmd_t)
  `ZM_FLAT_STREAM_IN(fb_done, feedback_done, eq_done_t)
  `ZM_FLAT_STREAM_IN(soft_done, soft_done, eq_done_t)
  `ZM_FLAT_STREAM_IN(delta, delta, zm_demap_pkg::delta_rec_t)
  `ZM_FLAT_STREAM_IN(llr_in, llr_in, llr_beat_t)
  `ZM_FLAT_STREAM_OUT(llr_out, llr_out, llr_beat_t)

  zm_sched #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .ul_desc          (ul_desc),
      .cpl              (cpl),
      .cpl_room         (cpl_room),
      .noise_req        (noise_req),
      .noise_data       (noise_data),
      .chan_req         (chan_req),
      .chan_data        (chan_data),
      .gram_req         (gram_req),
      .gram_rows        (gram_rows),
      .gram_done        (gram_done),
      .gram_spill       (gram_spill),
      .weight_job       (weight_job),
      .weight_stats     (weight_stats),
      .slot_query       (slot_query),
      .slot_answer      (slot_answer),
      .release_valid    (release_valid),
      .release_region   (release_region),
      .symbol_done_valid(symbol_done_valid),
      .symbol_done      (symbol_done),
      .slot_event_valid (slot_event_valid),
      .slot_event       (slot_event),
      .ul_valid         (ul_valid),
      .ul_ready         (ul_ready),
      .mf_req           (mf_req),
      .mf_done          (mf_done),
      .eq_cmd           (eq_cmd),
      .eq_done          (eq_done),
      .spill_base       (spill_base),
      .feedback_burst   (feedback_burst),
      .spill_wr_req     (spill_wr_req),
      .spill_wr_data    (spill_wr_data),
      .spill_wr_rsp     (spill_wr_rsp),
      .spill_rd_req     (spill_rd_req),
      .spill_rd_data    (spill_rd_data),
      .fb_gram          (fb_gram),
      .fb_weight_job    (fb_weight_job),
      .fb_weight_stats  (fb_weight_stats),
      .fb_cmd           (fb_cmd),
      .fb_done          (fb_done),
      .soft_done        (soft_done),
      .delta            (delta),
      .llr_in           (llr_in),
      .llr_out          (llr_out),
      .enable           (enable),
      .abort_all        (abort_all),
      .abort_tag_valid  (abort_tag_valid),
      .abort_tag        (abort_tag),
      .flush_req        (flush_req),
      .flush_done       (flush_done),
      .sched_idle       (sched_idle),
      .ev_slot_drop     (ev_slot_drop),
      .ev_input_err     (ev_input_err),
      .ev_ul_job_done   (ev_ul_job_done),
      .ev_in_stall      (ev_in_stall),
      .slot_cycles_valid(slot_cycles_valid),
      .slot_cycles      (slot_cycles)
  );

endmodule
