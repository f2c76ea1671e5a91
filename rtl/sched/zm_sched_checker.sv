// ============================================================================
// zm_sched_checker.sv : scheduler credit, ownership and record assertions
// ============================================================================

module zm_sched_checker
  import zm_pkg::*;
  import zm_sched_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input entry_state_e [          NumEntry-1:0]                  entry_state,
    input logic         [          NumEntry-1:0]                  entry_owns,
    input logic         [          NumEntry-1:0]                  entry_handed,
    input logic         [          NumEntry-1:0]                  entry_buffer,
    input logic         [            NumJob-1:0]                  job_valid,
    input logic         [            NumJob-1:0]                  job_recorded,
    input logic         [            NumJob-1:0][ BlockWidth-1:0] job_sent,
    input logic         [            NumJob-1:0][ BlockWidth-1:0] job_expected,
    input logic                                                   done_take,
    input logic         [          JobWidth-1:0]                  done_job,
    input logic                                                   block_valid,
    input logic         [          JobWidth-1:0]                  block_job,
    input logic                                                   release_valid,
    input logic                                                   release_found,
    input logic         [       RegionWidth-1:0]                  release_index,
    input logic         [         NumRegion-1:0]                  arrived,
    input logic         [         NumRegion-1:0][ReaderWidth-1:0] pending,
    input logic         [         NumRegion-1:0]                  region_claimed,
    input logic         [         NumRegion-1:0][ EntryWidth-1:0] region_owner,
    input logic         [         NumRegion-1:0]                  region_heir_valid,
    input logic         [         NumRegion-1:0][ EntryWidth-1:0] region_heir,
    input logic                                                   symbol_done_valid,
    input logic                                                   done_buffer,
    input logic         [       RegionWidth-1:0]                  done_region,
    input logic         [        NumSlotBuf-1:0]                  writer_valid,
    input logic         [        EntryWidth-1:0]                  done_writer,
    input logic         [          NumEntry-1:0][            5:0] entry_commands,
    input logic                                                   eq_done_valid,
    input logic                                                   track_valid,
    input logic                                                   mf_done_valid,
    input logic         [$clog2(CmdDepth+1)-1:0]                  mf_credit,
    input logic                                                   accept_valid,
    input logic         [      SlotNumWidth-1:0]                  accept_slot,
    input logic                                                   newest_valid,
    input logic         [      SlotNumWidth-1:0]                  newest_slot,
    input logic                                                   newest_moves,
    input logic         [          NumEntry-1:0]                  entry_feedback,
    input logic         [          NumEntry-1:0]                  entry_sequenced,
    input logic         [        EntryWidth-1:0]                  fb_entry,
    input logic                                                   fb_walking,
    input logic                                                   fb_last_run,
    input logic         [       SymbolWidth-1:0]                  fb_symbol,
    input logic                                                   fb_announce_valid,
    input logic         [          JobWidth-1:0]                  fb_announce_job,
    input logic                                                   fb_stats_fire,
    input logic         [          JobWidth-1:0]                  fb_stats_job,
    input logic         [            NumJob-1:0]                  job_fb_wait,
    input logic                                                   soft_done_valid,
    input logic                                                   soft_fire,
    input logic         [            NumJob-1:0][ EntryWidth-1:0] job_entry,
    input logic         [          JobWidth-1:0]                  soft_job,
    input logic         [        EntryWidth-1:0]                  soft_entry,
    input logic                                                   delta_fire,
    input logic                                                   delta_owed_found,
    input logic         [            NumJob-1:0][ BlockWidth-1:0] job_delta_owed,
    input logic         [          NumEntry-1:0]                  entry_started,
    input logic         [        EntryWidth-1:0]                  seq_current,
    input logic                                                   seq_held_valid,
    input logic         [        EntryWidth-1:0]                  seq_held_entry,
    input logic         [          NumEntry-1:0]                  entry_last,
    input logic         [          NumEntry-1:0][   JobWidth-1:0] entry_last_job
);

  logic [NumSlotBuf-1:0][EntryWidth:0] owners;

  always_comb begin
    owners = '0;
    for (int e = 0; e < NumEntry; e++) begin
      if (entry_state[e] != ENTRY_FREE && entry_owns[e] && !entry_handed[e]) begin
        owners[entry_buffer[e]] += 1'b1;
      end
    end
  end

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) owners[0] <= 1 && owners[1] <= 1)
  else $error("zm_sched: a slot buffer is owned by two entries");

  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_take |-> job_valid[done_job] && !job_recorded[done_job])
  else $error("zm_sched: second record of job %0d", done_job);

  a_record_after_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_take |-> job_sent[done_job] == job_expected[done_job])
  else $error("zm_sched: record of job %0d before its last block", done_job);

  a_block_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_valid |-> job_valid[block_job] && !job_recorded[block_job] &&
                      job_sent[block_job] < job_expected[block_job])
  else $error("zm_sched: block of job %0d beyond its count", block_job);

  a_release_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_found |-> arrived[release_index] && pending[release_index] == '0)
  else $error("zm_sched: region %0d released while it has readers", release_index);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) release_found |=> !arrived[$past(
      release_index
  )] && release_valid)
  else $error("zm_sched: region kept after its release");

  // Every symbol_done names the owner or the heir of its region, or a region
  // that no entry claims
  a_symbol_done_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      symbol_done_valid |-> writer_valid[done_buffer] &&
                            (!region_claimed[done_region] ||
                             region_owner[done_region] == done_writer ||
                             (region_heir_valid[done_region] &&
                              region_heir[done_region] == done_writer)))
  else
    $error("zm_sched: symbol_done of region %0d names neither its owner nor its heir", done_region);

  // First-pass commands of an entry sit in the command queue, the command
  // register or the soft-row queue, so no count exceeds their sum. A count
  // taken below zero wraps above it.
  localparam int unsigned MaxEntryCommands = CmdDepth + 1 + SoftDepth;

  for (genvar e = 0; e < NumEntry; e++) begin : g_entry
    a_entry_commands :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(entry_commands[e]) <= MaxEntryCommands)
    else $error("zm_sched: entry %0d counts %0d first-pass commands", e, entry_commands[e]);
  end

  a_eq_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) eq_done_valid |-> track_valid)
  else $error("zm_sched: eq_done with no command outstanding");

  a_mf_credit :
  assert property (@(posedge clk) disable iff (!rst_n) mf_done_valid |-> 32'(mf_credit) < CmdDepth)
  else $error("zm_sched: more mf_done beats than requests");

  // Feedback passes
  logic                   release_buffer;
  logic [SymbolWidth-1:0] release_symbol;
  logic                   release_held;

  assign release_buffer = release_index >= RegionWidth'(NumSymbol);
  assign release_symbol = release_buffer ? SymbolWidth'(release_index - RegionWidth'(NumSymbol)) :
                                           SymbolWidth'(release_index);

  // A region of an entry with feedback passes is held until the last pass
  // of the entry has walked past its symbol
  always_comb begin
    release_held = 1'b0;
    for (int e = 0; e < NumEntry; e++) begin
      if (entry_state[e] == ENTRY_BOUND && entry_owns[e] && entry_buffer[e] == release_buffer &&
          region_claimed[release_index] && region_owner[release_index] == EntryWidth'(e) &&
          entry_feedback[e] && !entry_sequenced[e] &&
          !(fb_entry == EntryWidth'(e) && fb_walking && fb_last_run &&
            fb_symbol > release_symbol)) begin
        release_held = 1'b1;
      end
    end
  end

  a_release_after_passes :
  assert property (@(posedge clk) disable iff (!rst_n) release_found |-> !release_held)
  else $error("zm_sched: region %0d released before the last pass of its entry", release_index);

  a_fb_record_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_announce_valid |-> !job_fb_wait[fb_announce_job])
  else
    $error("zm_sched: feedback record of job %0d before the figures of the last", fb_announce_job);

  a_fb_stats_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fb_stats_fire |-> job_fb_wait[fb_stats_job])
  else $error("zm_sched: feedback figures of job %0d without a record", fb_stats_job);

  a_soft_expected :
  assert property (@(posedge clk) disable iff (!rst_n) soft_done_valid |-> soft_fire)
  else $error("zm_sched: soft_done with no non-final command outstanding");

  // Every soft_done names a job that still holds its index in the entry that
  // pushed the command
  a_soft_done_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      soft_fire |-> job_valid[soft_job] && job_entry[soft_job] == soft_entry)
  else
    $error("zm_sched: soft_done of entry %0d names job %0d of another entry", soft_entry, soft_job);

  // Every Delta record belongs to a live job that still owes one, and no
  // job owes more than one pass of its blocks
  a_delta_owed :
  assert property (@(posedge clk) disable iff (!rst_n) delta_fire |-> delta_owed_found)
  else $error("zm_sched: Delta record that no live job owes");

  for (genvar j = 0; j < NumJob; j++) begin : g_job
    a_delta_owed_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(job_delta_owed[j]) <= NumSymbol * MaxLayer)
    else $error("zm_sched: job %0d owes %0d Delta records", j, job_delta_owed[j]);
  end

  // Held first pass
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_held_valid |-> entry_state[seq_held_entry] == ENTRY_BOUND &&
                         entry_started[seq_held_entry])
  else
    $error(
        "zm_sched: held first pass of entry %0d that is not a started bound entry", seq_held_entry
    );

  a_held_for_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_held_valid |-> entry_state[seq_current] == ENTRY_LOST && seq_current != seq_held_entry)
  else $error("zm_sched: entry %0d sequenced while a first pass is held", seq_current);

  // The last_in_slot job of a QUEUED entry keeps its index until the entry
  // is bound or lost, so the intake may look up its status by index
  for (genvar e = 0; e < NumEntry; e++) begin : g_last
    a_last_job_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_state[e] == ENTRY_QUEUED && entry_last[e] |->
            job_valid[entry_last_job[e]] && job_entry[entry_last_job[e]] == EntryWidth'(e))
    else $error("zm_sched: last_in_slot job of entry %0d left while the entry is queued", e);
  end

  // Slot order
  logic [SlotNumWidth-1:0] accept_age;

  assign accept_age = newest_slot - accept_slot;

  a_job_before_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_valid |-> !newest_valid || accept_age[SlotNumWidth-1])
  else $error("zm_sched: job of slot %0d taken after slot %0d started", accept_slot, newest_slot);

  a_newest_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !newest_moves |=> $stable(
      newest_slot
  ) && $stable(
      newest_valid
  ))
  else $error("zm_sched: newest slot changed without an accepted or consecutive slot start");

endmodule

bind zm_sched zm_sched_checker u_zm_sched_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .entry_state      (entry_state),
    .entry_owns       (entry_owns),
    .entry_handed     (entry_handed),
    .entry_buffer     (entry_buffer),
    .job_valid        (job_valid),
    .job_recorded     (job_recorded),
    .job_sent         (job_sent),
    .job_expected     (job_expected),
    .done_take        (done_take),
    .done_job         (done_job),
    .block_valid      (block_valid),
    .block_job        (block_job),
    .release_valid    (release_valid),
    .release_found    (u_seq.u_regions.release_found),
    .release_index    (u_seq.u_regions.release_index),
    .arrived          (u_seq.u_regions.arrived),
    .pending          (u_seq.u_regions.pending),
    .region_claimed   (u_seq.u_regions.claimed),
    .region_owner     (u_seq.u_regions.owner),
    .region_heir_valid(u_seq.u_regions.heir_valid),
    .region_heir      (u_seq.u_regions.heir),
    .symbol_done_valid(symbol_done_valid),
    .done_buffer      (symbol_done.buffer),
    .done_region      (u_seq.u_regions.done_region),
    .writer_valid     (u_seq.u_regions.writer_valid),
    .done_writer      (u_seq.u_regions.done_writer),
    .entry_commands   (entry_commands),
    .eq_done_valid    (eq_done.valid),
    .track_valid      (u_seq.track_valid),
    .mf_done_valid    (mf_done.valid),
    .mf_credit        (u_seq.mf_credit),
    .accept_valid     (accept_valid),
    .accept_slot      (accept.rec.slot_num),
    .newest_valid     (newest_valid),
    .newest_slot      (newest_slot),
    .newest_moves     (newest_moves),
    .entry_feedback   (entry_feedback),
    .entry_sequenced  (entry_sequenced),
    .fb_entry         (fb_entry),
    .fb_walking       (u_fb.walking),
    .fb_last_run      (u_fb.last_run),
    .fb_symbol        (u_fb.symbol),
    .fb_announce_valid(fb_announce_valid),
    .fb_announce_job  (fb_announce_job),
    .fb_stats_fire    (fb_stats_fire),
    .fb_stats_job     (fb_stats_job),
    .job_fb_wait      (job_fb_wait),
    .soft_done_valid  (soft_done.valid),
    .soft_fire        (soft_fire),
    .job_entry        (job_entry),
    .soft_job         (soft_job),
    .soft_entry       (soft_done.data.pass == 2'd0 ? seq_soft_seen_entry : fb_soft_entry),
    .delta_fire       (delta.valid && delta.ready),
    .delta_owed_found (delta_owed_found),
    .job_delta_owed   (job_delta_owed),
    .entry_started    (entry_started),
    .seq_current      (seq_current),
    .seq_held_valid   (u_seq.held_valid),
    .seq_held_entry   (u_seq.held_entry),
    .entry_last       (entry_last),
    .entry_last_job   (entry_last_job)
);
