// ============================================================================
// zm_sched_spill_checker.sv : spill write and reload assertions
// ============================================================================

module zm_sched_spill_checker
  import zm_pkg::*;
  import zm_sched_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic [  NumEntry-1:0]      set_held,
    input logic [  NumEntry-1:0][1:0] entry_set,
    input logic                       set_take,
    input logic [EntryWidth-1:0]      set_take_entry,
    input logic                       rsp_fire,
    input logic                       rsp_valid,
    input logic [  NumEntry-1:0][7:0] outstanding,
    input logic                       reload_push,
    input logic                       reload_room,
    input logic                       head_take,
    input logic [EntryWidth-1:0]      head_entry,
    input logic                       spill_rd_valid,
    input logic                       track_room,
    input logic                       gram_valid,
    input logic                       read_full
);

  // Spill sets
  for (genvar e = 0; e < NumEntry; e++) begin : g_set
    a_set_range :
    assert property (@(posedge clk) disable iff (!rst_n) set_held[e] |-> entry_set[e] != 2'd3)
    else $error("zm_sched_spill: entry %0d holds set %0d", e, entry_set[e]);

    for (genvar f = e + 1; f < NumEntry; f++) begin : g_other
      a_set_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(set_held[e] && set_held[f] && entry_set[e] == entry_set[f]))
      else $error("zm_sched_spill: entries %0d and %0d hold set %0d", e, f, entry_set[e]);
    end
  end

  a_set_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) set_take |-> !set_held[set_take_entry])
  else $error("zm_sched_spill: entry %0d takes a second set", set_take_entry);

  // Responses
  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_fire |-> rsp_valid)
  else $error("zm_sched_spill: spill write response without an outstanding request");

  for (genvar e = 0; e < NumEntry; e++) begin : g_entry
    a_outstanding_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding[e] != 8'hff)
    else $error("zm_sched_spill: outstanding spill writes of entry %0d out of range", e);
  end

  // Reload order
  a_reload_room :
  assert property (@(posedge clk) disable iff (!rst_n) reload_push |-> reload_room)
  else $error("zm_sched_spill: reload queue full");

  a_reads_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) head_take |-> outstanding[head_entry] == '0)
  else $error("zm_sched_spill: reload of entry %0d before its spill responses", head_entry);

  a_read_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) spill_rd_valid |-> track_room)
  else $error("zm_sched_spill: reload read without a tracking slot");

  a_gram_whole_record :
  assert property (@(posedge clk) disable iff (!rst_n) gram_valid |-> read_full)
  else $error("zm_sched_spill: reloaded beat before its record is complete");

endmodule

bind zm_sched_spill zm_sched_spill_checker u_zm_sched_spill_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .set_held      (set_held),
    .entry_set     (entry_set),
    .set_take      (set_take),
    .set_take_entry(set_take_entry),
    .rsp_fire      (spill_wr_rsp.valid && spill_wr_rsp.ready),
    .rsp_valid     (rsp_valid),
    .outstanding   (outstanding),
    .reload_push   (reload_valid && reload_rec.pass == 2'd1),
    .reload_room   (reload_room),
    .head_take     (head_take),
    .head_entry    (head.entry),
    .spill_rd_valid(spill_rd_req.valid),
    .track_room    (track_room),
    .gram_valid    (fb_gram.valid),
    .read_full     (read_full)
);
