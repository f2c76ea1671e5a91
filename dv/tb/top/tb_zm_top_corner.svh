// ============================================================================
// tb_zm_top_corner.svh : commands placed by slot start and cycle
// ============================================================================

localparam int unsigned SlotStartBit = 64;

longint unsigned ul_start_cycles[$];

initial begin
  settings["llr_hold_after_blocks"] = -1;
  settings["llr_hold_slot_start"]   = -1;
  settings["llr_hold_release"]      = 0;
  settings["abort_at_slot_start"]   = -1;
  settings["abort_delay"]           = 0;
  settings["flush_at_slot_start"]   = -1;
  settings["flush_delay"]           = 0;
  settings["reset_at_slot_start"]   = -1;
  settings["reset_delay"]           = 0;
end

// Slot starts taken on s_axis_ul
always @(posedge clk) begin
  if (rst_n && s_axis_ul_tvalid && s_axis_ul_tready && s_axis_ul_tuser[SlotStartBit])
    ul_start_cycles.push_back(cycle);
end

// Wait until delay cycles after slot start index, while the case runs
task automatic wait_slot_start(input longint index, input longint delay, output logic ok);
  while (collecting && (longint'(ul_start_cycles.size()) <= index
                        || cycle < ul_start_cycles[index] + longint'(delay)))
    @(posedge clk);
  ok = longint'(ul_start_cycles.size()) > index;
endtask

// The command must meet a held LLR block, or the corner is not reached
function automatic void check_llr_held(input string command);
  if (setting("llr_hold_after_blocks") < 0) return;
  if (!(m_axis_llr_tvalid && !m_axis_llr_tready))
    fail($sformatf("%s at cycle %0d meets no LLR backpressure (tvalid %b tready %b)", command,
                   cycle, m_axis_llr_tvalid, m_axis_llr_tready));
endfunction

// ----------------------------------------------------------------------------
// LLR sink held from a block count to a slot start
// ----------------------------------------------------------------------------
task automatic llr_hold_at_block();
  longint count = setting("llr_hold_after_blocks");
  logic ok;
  if (count < 0) return;
  while (blocks_received < count && collecting) @(posedge clk);
  if (!collecting) begin
    if (failures == 0) fail($sformatf("LLR hold not started, %0d blocks of %0d", blocks_received, count));
    return;
  end
  llr_sink.enabled = 1'b0;
  $display("case: LLR sink held after %0d blocks at cycle %0d", blocks_received, cycle);

  wait_slot_start(setting("llr_hold_slot_start"), setting("llr_hold_release"), ok);
  llr_sink.enabled = 1'b1;
  if (ok)
    $display("case: LLR sink released at cycle %0d, %0d cycles after slot start %0d", cycle,
             cycle - ul_start_cycles[setting("llr_hold_slot_start")],
             setting("llr_hold_slot_start"));
endtask

// ----------------------------------------------------------------------------
// Abort and flush at a cycle after a slot start
// ----------------------------------------------------------------------------
task automatic abort_at_slot_start();
  longint start = setting("abort_at_slot_start");
  longint tag = setting("abort_tag");
  logic ok;
  if (start < 0) return;
  wait_slot_start(start, setting("abort_delay"), ok);
  if (!ok) begin
    if (failures == 0) fail($sformatf("abort not issued, %0d slot starts", ul_start_cycles.size()));
    return;
  end
  check_llr_held("abort");
  if (tag == AbortAllTag) reg_write(RegCtrl, CtrlEnable | CtrlAbortAll);
  else reg_write(RegCtrl, CtrlEnable | CtrlAbortTag | (32'(tag) << 8));
  $display("case: abort of %s %0d cycles after slot start %0d, %0d blocks, written at cycle %0d",
           tag == AbortAllTag ? "every job" : $sformatf("tag %0d", tag), setting("abort_delay"),
           start, blocks_received, cycle);
endtask

task automatic flush_at_slot_start();
  longint start = setting("flush_at_slot_start");
  logic [ApbDataWidth-1:0] data;
  logic ok;
  if (start < 0) return;
  wait_slot_start(start, setting("flush_delay"), ok);
  if (!ok) begin
    if (failures == 0) fail($sformatf("flush not issued, %0d slot starts", ul_start_cycles.size()));
    return;
  end
  check_llr_held("flush");
  reg_write(RegCtrl, CtrlEnable | CtrlFlush);
  $display("case: flush %0d cycles after slot start %0d, %0d blocks, written at cycle %0d",
           setting("flush_delay"), start, blocks_received, cycle);
  do begin
    repeat (50) @(posedge clk);
    reg_read(RegCtrl, data);
  end while ((data & CtrlFlush) != '0 && !apb.last_timeout);
  $display("case: flush done at cycle %0d", cycle);
  if (setting("desc_after_flush") > 0 && setting("ul_desc_late") > 0) begin
    reg_write(RegUlRingTail, 32'(setting("ul_desc_count")));
    $display("case: %0d late descriptors posted after the flush", setting("ul_desc_late"));
  end
endtask

// Figures of every uplink record, for the post checks
function automatic void report_figures(input record_t record);
  logic [31:0] word0 = record_word(record, 0);
  string gammas = "";
  if (word0[7:0] != 8'h81) return;
  for (int layer = 0; layer < 16; layer++)
    gammas = {gammas, $sformatf(" %0d", record[20*32+16*layer+:16])};
  $display("figures: tag %0d slot %0d status %0d passes %0d residual_count %0d gamma%s",
           word0[15:8], word0[23:16], word0[31:24], record_word(record, 2) & 32'h7,
           record_word(record, 1) >> 16, gammas);
endfunction

// ----------------------------------------------------------------------------
// reset_backpressure: reset while held LLRs cross a slot start
// ----------------------------------------------------------------------------
task automatic test_reset_backpressure();
  string first_folder;
  string folder;
  longint unsigned at_reset;
  logic ok;

  if (!$value$plusargs("before_case=%s", first_folder)) first_folder = "before";
  if (!$value$plusargs("case=%s", folder)) folder = "case";
  default_settings = settings;

  // Two slots, the reset placed after the second slot start
  load_case_folder(first_folder, ok);
  if (!ok) return;
  if (setting("reset_at_slot_start") < 0 || setting("llr_hold_after_blocks") < 0) begin
    fail("reset_backpressure needs reset_at_slot_start and llr_hold_after_blocks");
    return;
  end
  max_cycles = longint'(setting("watchdog_cycles"));
  apply_reset(ResetHoldCycles);
  @(posedge clk);
  program_engine();
  llr_check_enabled = 1'b1;
  ul_start_cycles.delete();
  post_descriptors();
  wait_descriptors_taken(setting("ul_desc_count"), ok);
  if (!ok) return;
  load_ul_stream({first_folder, "/ul_stream.txt"}, ok);
  if (!ok) return;
  collecting = 1'b1;
  fork
    llr_hold_at_block();
  join_none
  wait_slot_start(setting("reset_at_slot_start"), setting("reset_delay"), ok);
  if (!ok) begin
    fail($sformatf("reset not applied, %0d slot starts", ul_start_cycles.size()));
    return;
  end
  check_llr_held("reset");

  rst_n <= 1'b0;
  ul_source.idle();
  repeat (ResetHoldCycles - 1) @(posedge clk);
  at_reset = blocks_received;
  rst_n <= 1'b1;
  collecting = 1'b0;
  llr_sink.enabled = 1'b1;
  @(posedge clk);
  $display("reset_backpressure: reset %0d cycles after slot start %0d, %0d of %0d blocks, cycle %0d",
           setting("reset_delay"), setting("reset_at_slot_start"), at_reset, blocks_expected,
           cycle);
  if (at_reset >= blocks_expected) fail("every block left before the reset");
  if (ring_writes() != 0) fail("completion record written before the reset");
  current_bytes.delete();

  // The jobs are lost, and the engine waits with every register at its reset value
  fork
    check_reset_values();
    check_idle(ResetIdleCycles);
  join

  // A fresh slot, programmed again from the start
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
  check_final_state();
  $display("reset_backpressure: %0d LLR blocks and %0d completion records after the reset",
           blocks_received, records_received);
endtask

// ----------------------------------------------------------------------------
// Downlink failure and flush
// ----------------------------------------------------------------------------
localparam longint DlTableLow         = 64'h2000_0000;
localparam longint DlTableHigh        = 64'h3000_0000;
localparam int     DlFlushNormalBeats = 16;
localparam int     DlFlushGapLimit    = 32;
localparam logic [ApbDataWidth-1:0] StatusFlushBusy = 32'h0000_0008;

longint dl_first_read_cycle = -1;
longint dl_reads            = 0;
longint dl_error_cycle      = -1;
longint dl_flush_cycle      = -1;
longint dl_flush_end_cycle  = -1;
longint dl_beats_seen       = 0;
longint dl_flush_slot_end   = -1;
longint dl_flush_idle       = 0;
longint dl_flush_first_tail = -1;
longint dl_flush_normal     = 0;
logic   dl_late_posted      = 1'b0;

initial begin
  settings["dl_desc_late"]          = 0;
  settings["dl_start_after_error"]  = -1;
  settings["dl_hold_from_slot"]     = -1;
  settings["dl_flush_after_read"]   = -1;
  settings["dl_flush_after_output"] = -1;
end

// Downlink channel reads and the first read error
always @(posedge clk) begin
  if (rst_n && m_axi_arvalid && m_axi_arready && longint'(m_axi_araddr) >= DlTableLow
      && longint'(m_axi_araddr) < DlTableHigh) begin
    if (dl_first_read_cycle < 0) dl_first_read_cycle = cycle;
    dl_reads++;
  end
  if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rresp != 2'b00 && dl_error_cycle < 0)
    dl_error_cycle = cycle;
end

// The slot being precoded at a flush ends at one beat per cycle. At most
// DlFlushNormalBeats beats leave normally after the CTRL write, whatever the
// ready pattern, and every later beat of the slot is zero with error.
always @(posedge clk) begin
  if (rst_n && dl_flush_cycle >= 0 && setting("dl_flush_after_output") >= 0
      && dl_beats_seen < dl_flush_slot_end && longint'(cycle) > dl_flush_cycle) begin
    if (!m_axis_dliq_tvalid) dl_flush_idle++;
    if (m_axis_dliq_tvalid && m_axis_dliq_tready) begin
      if ((m_axis_dliq_tuser & DliqError) != '0) begin
        if (dl_flush_first_tail < 0) dl_flush_first_tail = longint'(cycle) - dl_flush_cycle;
        if (m_axis_dliq_tdata != '0)
          fail($sformatf("downlink beat %0d with error and nonzero data after the flush",
                         dl_beats_seen));
      end else begin
        dl_flush_normal++;
        if (dl_flush_first_tail >= 0)
          fail($sformatf("downlink beat %0d without error after an error beat of the flushed slot",
                         dl_beats_seen));
        if (dl_flush_normal > DlFlushNormalBeats)
          fail($sformatf("downlink beat %0d is normal beat %0d after the flush, at most %0d",
                         dl_beats_seen, dl_flush_normal, DlFlushNormalBeats));
      end
    end
  end
  if (rst_n && m_axis_dliq_tvalid && m_axis_dliq_tready) dl_beats_seen++;
end

// Flush with a register access in the first cycle after it ends. Only
// FlushDone is enabled meanwhile, so the rising edge of irq marks the end.
// The lock is held throughout, so that no other access delays that one.
task automatic flush_with_edge_access();
  logic [ApbDataWidth-1:0] data;
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  apb.write(RegIntEnable, FlushDoneMask);
  apb.read(RegIntStatus, data);
  if ((data & FlushDoneMask) != '0) fail("FlushDone set before the flush");
  apb.write(RegCtrl, CtrlEnable | CtrlFlush);
  dl_flush_cycle = longint'(cycle);
  dl_flush_slot_end = (dl_beats_seen + DliqSlotBeats - 1) / DliqSlotBeats * DliqSlotBeats;
  $display("case: flush written at cycle %0d, %0d downlink channel reads, %0d antenna beats",
           cycle, dl_reads, dl_beats_seen);

  @(posedge irq);
  apb.read(RegStatus, data);
  dl_flush_end_cycle = longint'(cycle);
  $display("case: flush ended by cycle %0d, STATUS 0x%08h read in the first cycle after it",
           dl_flush_end_cycle, data);
  if ((data & StatusIdle) == '0)
    fail($sformatf("STATUS 0x%08h without IDLE in the first cycle after the flush", data));
  if ((data & StatusFlushBusy) != '0) fail("FLUSH_BUSY in STATUS after FlushDone");
  apb.write(RegIntEnable, 32'(setting("int_enable")));
  if (setting("dl_desc_late") > 0) begin
    apb.write(RegDlRingTail, 32'(setting("dl_desc_count")));
    $display("case: %0d late downlink descriptors posted after the flush", setting("dl_desc_late"));
  end
  dl_late_posted = 1'b1;
  apb_busy = 1'b0;
endtask

task automatic dl_flush_at_read();
  longint delay = setting("dl_flush_after_read");
  if (delay < 0) return;
  while (collecting && (dl_first_read_cycle < 0 || longint'(cycle) < dl_first_read_cycle + delay))
    @(posedge clk);
  if (!collecting) begin
    if (failures == 0) fail("downlink flush not issued, no downlink channel read");
    return;
  end
  flush_with_edge_access();
endtask

task automatic dl_flush_at_output();
  longint count = setting("dl_flush_after_output");
  if (count < 0) return;
  while (collecting && dl_beats_seen < count) @(posedge clk);
  if (!collecting) begin
    if (failures == 0) fail($sformatf("downlink flush not issued, %0d beats of %0d", dl_beats_seen, count));
    return;
  end
  flush_with_edge_access();
  while (collecting && dl_beats_seen < dl_flush_slot_end) @(posedge clk);
  $display("case: flushed slot ended with %0d idle cycles, %0d normal beats after the flush, first error beat %0d cycles after it",
           dl_flush_idle, dl_flush_normal, dl_flush_first_tail);
  if (dl_flush_idle > DlFlushGapLimit)
    fail($sformatf("%0d idle cycles in the flushed slot, at most %0d", dl_flush_idle, DlFlushGapLimit));
  if (dl_flush_end_cycle >= 0 && dl_beats_seen >= dl_flush_slot_end && dl_flush_first_tail < 0)
    fail("no beat with error after the flush");
endtask

// Downlink stream offered at a cycle after the first channel read error, or
// with the beats from one slot start on held until the late descriptors
task automatic send_downlink_placed(input string folder);
  longint offset = setting("dl_start_after_error");
  longint hold = setting("dl_hold_from_slot");
  longint first_jobs = setting("dl_first_jobs");
  logic [DlUserWidth-1:0] users[$];
  logic lasts[$];
  logic [AxisWidth-1:0] words[$];
  logic [DlUserWidth-1:0] user;
  logic last;
  logic [AxisWidth-1:0] data;
  logic [ApbDataWidth-1:0] head;
  longint starts = 0;
  int file;

  file = $fopen({folder, "/dl_stream.txt"}, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s/dl_stream.txt", folder));
    return;
  end
  while ($fscanf(file, "%h %h %h\n", user, last, data) == 3) begin
    users.push_back(user);
    lasts.push_back(last);
    words.push_back(data);
  end
  if (!$feof(file)) fail($sformatf("%s/dl_stream.txt line %0d cannot be parsed", folder, users.size() + 1));
  $fclose(file);

  if (offset >= 0) begin
    while (collecting && (dl_error_cycle < 0 || longint'(cycle) < dl_error_cycle + offset))
      @(posedge clk);
    $display("case: downlink stream offered at cycle %0d, %0d cycles after the read error", cycle,
             longint'(cycle) - dl_error_cycle);
  end else begin
    if (first_jobs < 0) first_jobs = setting("dl_desc_count") - setting("dl_desc_late");
    do begin
      repeat (100) @(posedge clk);
      reg_read(RegDlRingHead, head);
    end while (longint'(head[15:0]) < first_jobs && collecting && !apb.last_timeout);
  end

  foreach (users[i]) begin
    if (users[i][0] && starts++ == hold) begin
      while (collecting && !dl_late_posted) @(posedge clk);

      // A slot start that comes before its jobs are taken from the ring finds no job and is
      // discarded, so the late jobs must be in the queue first
      while (setting("dl_desc_late") > 0 && collecting && !apb.last_timeout) begin
        reg_read(RegDlRingHead, head);
        if (longint'(head[15:0]) >= setting("dl_desc_count")) break;
        repeat (100) @(posedge clk);
      end
      $display("case: downlink slot start %0d offered at cycle %0d", hold, cycle);
    end
    void'(dl_source.push(words[i], '1, lasts[i], users[i]));
  end
  while (dl_source.beats_sent < users.size() && collecting) @(posedge clk);
  $display("case: %0d of %0d downlink symbol beats sent by cycle %0d", dl_source.beats_sent,
           users.size(), cycle);
endtask
