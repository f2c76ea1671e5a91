// ============================================================================
// tb_zm_top_pause.svh : steps that pause a slot's stream
// ============================================================================

// ----------------------------------------------------------------------------
// Pause points
// ----------------------------------------------------------------------------
longint unsigned pause_held_beats  [int];
longint          pause_start_cycle = -1;

function automatic int unsigned pause_expected_blocks(input int tag);
  int unsigned count = 0;
  foreach (expected_blocks[i]) if (expected_blocks[i].tag == tag) count++;
  return count;
endfunction

function automatic int unsigned pause_blocks_seen(input int tag);
  return step_block_cycle.exists(tag) ? step_block_cycle[tag].size() : 0;
endfunction

// ----------------------------------------------------------------------------
// hold: the first beats of a slot, then the stream stays idle
// ----------------------------------------------------------------------------
task automatic hold_step_slot(input int index, input longint count, output logic ok);
  longint unsigned first;

  ok = index >= 0 && index + 1 < step_slot_first.size();
  if (!ok) begin
    fail($sformatf("steps: no slot %0d in the stream", index));
    return;
  end
  first = step_slot_first[index];
  ok    = count > 0 && first + longint'(count) < step_slot_first[index+1];
  if (!ok) begin
    fail($sformatf("steps: slot %0d has no beat %0d to pause at", index, count));
    return;
  end
  step_slot_pushed.push_back(ul_source.beats_queued);
  for (longint unsigned i = first; i < first + longint'(count); i++)
    void'(ul_source.push(step_beats[i].data, '1, step_beats[i].last, step_beats[i].user));
  pause_held_beats[index] = longint'(count);
  ul_source.wait_done();
  pause_start_cycle = longint'(cycle);
  $display("steps: slot %0d paused after %0d beats at cycle %0d", index, count, cycle);
endtask

// ----------------------------------------------------------------------------
// resume: the rest of a held slot, a given number of cycles into the pause
// ----------------------------------------------------------------------------
task automatic resume_step_slot(input int index, input longint pause, output logic ok);
  ok = pause_held_beats.exists(index);
  if (!ok) begin
    fail($sformatf("steps: slot %0d is not held", index));
    return;
  end
  while (longint'(cycle) < pause_start_cycle + pause) @(posedge clk);
  for (longint unsigned i = step_slot_first[index] + pause_held_beats[index];
       i < step_slot_first[index+1]; i++)
    void'(ul_source.push(step_beats[i].data, '1, step_beats[i].last, step_beats[i].user));
  $display("steps: slot %0d resumed after a pause of %0d cycles", index, cycle - pause_start_cycle);
endtask

// ----------------------------------------------------------------------------
// paused: every block and the record of an aborted job while the stream waits
// ----------------------------------------------------------------------------
// The check fails without ending the steps, so that the rest of the slot is
// still sent and every block and record is compared.
task automatic check_paused_abort(input int tag, input longint bound);
  int unsigned expected = pause_expected_blocks(tag);
  longint      limit;

  if (step_abort_cycle < 0 || pause_start_cycle < 0) begin
    fail($sformatf("steps: no abort during a pause before the check of tag %0d", tag));
    return;
  end
  limit = step_abort_cycle + bound;
  while ((pause_blocks_seen(tag) < expected || step_records(tag) == 0)
         && longint'(cycle) < limit)
    @(posedge clk);

  if (pause_blocks_seen(tag) < expected)
    fail($sformatf(
         "steps: %0d of %0d LLR blocks of aborted tag %0d within %0d cycles of the abort at cycle %0d, stream paused",
         pause_blocks_seen(tag),
         expected,
         tag,
         bound,
         step_abort_cycle
         ));
  else
    $display("steps: %0d LLR blocks of tag %0d, the last %0d cycles after the abort", expected,
             tag, step_block_cycle[tag][expected-1] - step_abort_cycle);
  if (step_records(tag) == 0)
    fail($sformatf(
         "steps: no record of aborted tag %0d within %0d cycles of the abort at cycle %0d, stream paused",
         tag,
         bound,
         step_abort_cycle
         ));
  else
    $display("steps: record of tag %0d %0d cycles after the abort", tag,
             step_record_cycle[tag][0] - step_abort_cycle);
endtask
