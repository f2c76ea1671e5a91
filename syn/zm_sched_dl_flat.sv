// ============================================================================
// zm_sched_dl_flat.sv : zm_sched_dl with flat ports for synthesis
// ============================================================================

`include "zm_flat_ports.svh"

module zm_sched_dl_flat
  import zm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Descriptors, weight jobs and their results
    input  logic                     dl_desc_valid,
    output logic                     dl_desc_ready,
    input  logic                     dl_desc_last,
    input  zm_dma_pkg::desc_item_t   dl_desc_data,
    output logic                     job_out_valid,
    input  logic                     job_out_ready,
    output logic                     job_out_last,
    output zm_dlw_pkg::dlw_job_t     job_out_data,
    input  logic                     dlw_done_valid,
    output logic                     dlw_done_ready,
    input  logic                     dlw_done_last,
    input  zm_dlw_pkg::dlw_done_t    dlw_done_data,
    input  logic                     prec_event_valid,
    output logic                     prec_event_ready,
    input  logic                     prec_event_last,
    input  zm_prec_pkg::prec_event_t prec_event_data,

    // Precoder view
    input  logic                    weight_job_taken,
    input  logic [    TagWidth-1:0] weight_job_tag,
    input  logic                    head_start,
    input  logic [SlotNumWidth-1:0] query_slot,
    output logic                    query_queued,
    input  logic                    slot_seen,

    // Completion records
    output logic     cpl_valid,
    input  logic     cpl_ready,
    output logic     cpl_last,
    output cpl_rec_t cpl_data,
    input  logic     cpl_room,

    // Control
    input  logic                abort_all,
    input  logic                abort_tag_valid,
    input  logic [TagWidth-1:0] abort_tag,
    output logic                abort_out_valid,
    output logic [TagWidth-1:0] abort_out_tag,
    input  logic                flush_req,
    input  logic                ul_flush_done,
    output logic                flush_done,
    output logic                dl_idle,
    output logic                ev_dl_job_done
);

  `ZM_FLAT_STREAM_IN(dl_desc, dl_desc, zm_dma_pkg::desc_item_t)
  `ZM_FLAT_STREAM_OUT(job_out, job_out, zm_dlw_pkg::dlw_job_t)
  `ZM_FLAT_STREAM_IN(dlw_done, dlw_done, zm_dlw_pkg::dlw_done_t)
  `ZM_FLAT_STREAM_IN(prec_event, prec_event, zm_prec_pkg::prec_event_t)
  `ZM_FLAT_STREAM_OUT(cpl, cpl, cpl_rec_t)

  zm_sched_dl u_sched_dl (
      .clk             (clk),
      .rst_n           (rst_n),
      .dl_desc         (dl_desc),
      .job_out         (job_out),
      .dlw_done        (dlw_done),
      .prec_event      (prec_event),
      .weight_job_taken(weight_job_taken),
      .weight_job_tag  (weight_job_tag),
      .head_start      (head_start),
      .query_slot      (query_slot),
      .query_queued    (query_queued),
      .slot_seen       (slot_seen),
      .cpl             (cpl),
      .cpl_room        (cpl_room),
      .abort_all       (abort_all),
      .abort_tag_valid (abort_tag_valid),
      .abort_tag       (abort_tag),
      .abort_out_valid (abort_out_valid),
      .abort_out_tag   (abort_out_tag),
      .flush_req       (flush_req),
      .ul_flush_done   (ul_flush_done),
      .flush_done      (flush_done),
      .dl_idle         (dl_idle),
      .ev_dl_job_done  (ev_dl_job_done)
  );

endmodule
