// ============================================================================
// tb_zm_top_reset.svh : reset during a feedback pass, then a fresh slot
// ============================================================================

localparam int unsigned ResetHoldCycles = 16;
localparam int unsigned ResetIdleCycles = 2_000;

longint default_settings[string];

// Case files of one folder, with the scoreboard and settings of an earlier
// case cleared first
task automatic load_case_folder(input string folder, output logic ok);
  logic loaded;
  settings = default_settings;
  error_range_given = 1'b0;
  expected_blocks.delete();
  expected_bytes.delete();
  foreach (expected_order[tag]) expected_order[tag].delete();
  expected_count.delete();
  received_count.delete();
  foreach (tag_erased[tag]) tag_erased[tag] = 1'b0;
  foreach (tag_input_error[tag]) tag_input_error[tag] = 1'b0;
  expected_records.delete();
  record_matched.delete();
  job_layers.delete();
  blocks_received  = 0;
  records_received = 0;
  ul_beats_total   = 0;
  current_bytes.delete();
  memory.clear();
  memory.set_read_error('1, '0);
  memory.set_write_error('1, '0);

  loaded = 1'b1;
  load_config({folder, "/config.txt"}, ok);
  loaded &= ok;
  if (!loaded) return;
  load_memory({folder, "/memory.txt"}, ok);
  loaded &= ok;
  load_expect_llr({folder, "/expect_llr.txt"}, ok);
  loaded &= ok;
  load_expect_cpl({folder, "/expect_cpl.txt"}, ok);
  loaded &= ok;
  ok = loaded;
  if (!ok) return;
  read_descriptors();
  configure_models();
endtask

// Bursts written into the completion ring
function automatic int unsigned ring_writes();
  longint unsigned low = longint'(setting("cpl_ring_base"));
  longint unsigned high = low + longint'(setting("cpl_ring_size")) * CplBytes;
  int unsigned count = 0;
  foreach (memory.write_log[i]) begin
    if (memory.write_log[i].addr >= low && memory.write_log[i].addr < high) count++;
  end
  return count;
endfunction

// No output and no memory request while the engine is idle after a reset
task automatic check_idle(input int unsigned cycles);
  int unsigned seen = 0;
  repeat (cycles) begin
    @(posedge clk);
    if (m_axis_llr_tvalid || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || irq) seen++;
  end
  if (seen != 0)
    fail($sformatf("%0d cycles with output, a memory request or irq after the reset", seen));
endtask

// ----------------------------------------------------------------------------
// reset_feedback: reset in the final pass of a two-pass job
// ----------------------------------------------------------------------------
task automatic test_reset_feedback();
  string feedback;
  string folder;
  longint unsigned reset_after;
  longint unsigned at_reset;
  longint unsigned last_change;
  longint unsigned last_blocks;
  longint unsigned stall;
  logic ok;

  if (!$value$plusargs("feedback_case=%s", feedback)) feedback = "feedback";
  if (!$value$plusargs("case=%s", folder)) folder = "case";
  default_settings = settings;

  // The two-pass slot
  load_case_folder(feedback, ok);
  if (!ok) return;
  max_cycles = longint'(setting("watchdog_cycles"));
  apply_reset(ResetHoldCycles);
  @(posedge clk);
  program_engine();
  llr_check_enabled = 1'b1;
  post_descriptors();
  wait_descriptors_taken(setting("ul_desc_count"), ok);
  if (!ok) return;
  load_ul_stream({feedback, "/ul_stream.txt"}, ok);
  if (!ok) return;

  // LLRs leave only in the final pass, so a reset between its first and its
  // last block falls inside the second pass
  if (!$value$plusargs("reset_after_blocks=%d", reset_after)) reset_after = blocks_expected / 2;
  if (reset_after == 0 || reset_after >= blocks_expected) begin
    fail($sformatf(
         "reset after %0d of %0d blocks is not in the final pass", reset_after, blocks_expected));
    return;
  end
  last_change = cycle;
  last_blocks = blocks_received;
  stall = longint'(setting("stall_cycles"));
  while (blocks_received < reset_after && cycle - last_change < stall) begin
    @(posedge clk);
    if (blocks_received != last_blocks) begin
      last_change = cycle;
      last_blocks = blocks_received;
    end
  end
  if (blocks_received < reset_after) begin
    fail($sformatf("%0d of %0d LLR blocks before the planned reset", blocks_received, reset_after));
    return;
  end
  repeat ($urandom_range(3)) @(posedge clk);
  rst_n <= 1'b0;
  ul_source.idle();
  repeat (ResetHoldCycles - 1) @(posedge clk);
  at_reset = blocks_received;
  rst_n <= 1'b1;
  @(posedge clk);
  $display("reset_feedback: reset after %0d of %0d final-pass blocks at cycle %0d", at_reset,
           blocks_expected, cycle);
  if (at_reset >= blocks_expected) fail("every block of the final pass left before the reset");
  if (ring_writes() != 0) fail("completion record written before the reset");
  current_bytes.delete();

  // The job is lost, and the engine waits with every register at its reset value
  fork
    check_reset_values();
    check_idle(ResetIdleCycles);
  join

  // A fresh single-pass slot, programmed again from the start
  load_case_folder(folder, ok);
  if (!ok) return;
  max_cycles = cycle + longint'(setting("watchdog_cycles"));
  program_engine();
  cpl_tail   = '0;
  collecting = 1'b1;
  fork
    collect_records();
    begin
      post_descriptors();
      wait_descriptors_taken(setting("ul_desc_count"), ok);
      if (ok) send_antenna_stream(folder, ok);
      if (ok) begin
        wait_outputs();
        repeat (longint'(setting("settle_cycles"))) @(posedge clk);
      end
      collecting = 1'b0;
    end
  join
  if (!ok) return;

  check_llr_complete();
  if (records_missing() != 0) fail($sformatf("%0d completion records missing", records_missing()));
  if (ul_beats_total != setting("slots") * SlotSymbols * (NUM_ANT / 16) * Subcarriers)
    fail($sformatf("%0d antenna beats for %0d slots", ul_beats_total, setting("slots")));
  check_final_state();
  $display("reset_feedback: %0d LLR blocks and %0d completion records after the reset",
           blocks_received, records_received);
endtask
