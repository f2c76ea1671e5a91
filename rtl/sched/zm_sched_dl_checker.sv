// ============================================================================
// zm_sched_dl_checker.sv : downlink queue, result and record assertions
// ============================================================================

module zm_sched_dl_checker
  import zm_pkg::*;
#(
    parameter int unsigned NUM_DL_JOB = 64
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_DL_JOB-1:0] entry_valid,
    input logic [NUM_DL_JOB-1:0] entry_recorded,
    input logic [NUM_DL_JOB-1:0] entry_sent,
    input logic [NUM_DL_JOB-1:0] entry_loaded,
    input logic [NUM_DL_JOB-1:0] entry_done,
    input logic [NUM_DL_JOB-1:0] entry_event,
    input logic                  dlw_done_valid,
    input logic                  done_found,
    input logic                  prec_event_valid,
    input logic                  event_found,
    input logic                  retire,
    input logic                  retire_room,
    input logic                  retire_loaded,
    input logic                  owed_empty,
    input logic                  flush_done,
    input logic                  weight_job_taken,
    input logic                  load_found,
    input logic                  accept,
    input logic                  free_found,
    input logic                  hold_room,
    input logic                  job_valid,
    input logic                  job_ready,
    input logic                  job_aborted,
    input logic                  cpl_valid,
    input logic                  cpl_ready,
    input logic                  cpl_room,
    input logic                  out_load,
    input logic [           5:0] tail_count
);

  // Results and weight records always find their job
  a_done_owner :
  assert property (@(posedge clk) disable iff (!rst_n) dlw_done_valid |-> done_found)
  else $error("zm_sched_dl: done record of a tag that no sent job holds");

  a_event_owner :
  assert property (@(posedge clk) disable iff (!rst_n) prec_event_valid |-> event_found)
  else $error("zm_sched_dl: precoder event of a tag that no loaded job holds");

  a_load_owner :
  assert property (@(posedge clk) disable iff (!rst_n) weight_job_taken |-> load_found)
  else $error("zm_sched_dl: weight job record of a tag that no sent job holds");

  // Retired jobs
  a_retire_room :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> retire_room && retire_loaded)
  else $error("zm_sched_dl: job retired without room in its counts or before it was loaded");

  a_flush_owed :
  assert property (@(posedge clk) disable iff (!rst_n) flush_done |-> owed_empty)
  else $error("zm_sched_dl: flush done while a retired job still owes a report");

  // Table room
  a_accept_room :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> free_found && hold_room)
  else $error("zm_sched_dl: job accepted without a free entry or queue room");

  a_slot_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) tail_count <= 6'(MaxJobPerSlot))
  else $error("zm_sched_dl: more jobs in one slot than a slot holds");

  // Entry progress
  for (genvar e = 0; e < NUM_DL_JOB; e++) begin : g_entry
    a_loaded_after_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[e] && entry_loaded[e] |-> entry_sent[e])
    else $error("zm_sched_dl: entry %0d loaded before it was sent", e);

    a_result_after_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[e] && (entry_done[e] || entry_event[e]) |-> entry_sent[e])
    else $error("zm_sched_dl: entry %0d has a result before it was sent", e);

    a_event_after_load :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[e] && entry_event[e] |-> entry_loaded[e])
    else $error("zm_sched_dl: entry %0d has an event before its record was loaded", e);

    a_free_recorded :
    assert property (@(posedge clk) disable iff (!rst_n) entry_valid[e] && !$past(
        entry_valid[e]
    ) |-> !entry_recorded[e])
    else $error("zm_sched_dl: entry %0d taken with a record already written", e);
  end

  // Records
  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_load |-> cpl_room)
  else $error("zm_sched_dl: record offered without room in the completion ring");

  a_record_held :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready |=> cpl_valid)
  else $error("zm_sched_dl: completion record withdrawn before it was taken");

  a_job_held :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && !job_ready |=> job_valid)
  else $error("zm_sched_dl: job record withdrawn before zm_dlw took it");

  a_aborted_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> $stable(job_aborted))
  else $error("zm_sched_dl: aborted flag of an offered job record changed");

endmodule

bind zm_sched_dl zm_sched_dl_checker #(
    .NUM_DL_JOB(NumDlJob)
) u_zm_sched_dl_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .entry_valid     (entry_valid),
    .entry_recorded  (entry_recorded),
    .entry_sent      (entry_sent),
    .entry_loaded    (entry_loaded),
    .entry_done      (entry_done),
    .entry_event     (entry_event),
    .dlw_done_valid  (dlw_done.valid),
    .done_found      (done_owner),
    .prec_event_valid(prec_event.valid),
    .event_found     (event_owner),
    .retire          (retire),
    .retire_room     (retire_room),
    .retire_loaded   (entry_loaded[retire_entry]),
    .owed_empty      (owed_empty),
    .flush_done      (flush_done),
    .weight_job_taken(weight_job_taken),
    .load_found      (load_found),
    .accept          (accept),
    .free_found      (free_found),
    .hold_room       (hold_room),
    .job_valid       (job_out.valid),
    .job_ready       (job_out.ready),
    .job_aborted     (job_out.data.aborted),
    .cpl_valid       (cpl.valid),
    .cpl_ready       (cpl.ready),
    .cpl_room        (cpl_room),
    .out_load        (out_load),
    .tail_count      (6'(tail_count))
);
