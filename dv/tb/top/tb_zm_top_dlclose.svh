// ============================================================================
// tb_zm_top_dlclose.svh : downlink slot close after an abort
// ============================================================================

localparam int unsigned QueuedAbortPoll = 4;

initial begin
  settings["dl_queued_jobs"]  = -1;
  settings["dl_queued_tag"]   = -1;
  settings["dl_queued_delay"] = 0;
end

// DlErr is cleared once the first beat of the second slot has left, so that
// the later slots are seen to raise no downlink error of their own
logic [ApbDataWidth-1:0] queued_abort_dl_err;

task automatic clear_dl_err_after_first_slot();
  logic [ApbDataWidth-1:0] data;
  while (collecting && dliq_received <= DliqSlotBeats) @(posedge clk);
  if (!collecting) return;
  reg_read(RegIntStatus, data);
  queued_abort_dl_err = data & DlErrMask;
  reg_write(RegIntStatus, DlErrMask);
  $display("dl_abort_last_open: INT_STATUS 0x%08h at the second slot, DlErr cleared at cycle %0d",
           data, cycle);
endtask

// ----------------------------------------------------------------------------
// dl_abort_last_open: last job of an open slot aborted while queued
// ----------------------------------------------------------------------------
// The jobs of the first slot are posted alone, and the job with last_in_slot
// is aborted by tag dl_queued_delay cycles after the first downlink
// channel read, once HEAD has passed it. The ABORTED record must follow at
// once, and the jobs of the later slots are then posted and every slot sent.
task automatic test_dl_abort_last_open();
  string folder;
  longint first_jobs;
  longint abort_tag;
  longint delay;
  longint unsigned start;
  logic [ApbDataWidth-1:0] head;
  logic [ApbDataWidth-1:0] data;
  logic ok;

  if (!$value$plusargs("case=%s", folder)) folder = "case";
  default_settings = settings;
  load_case_folder(folder, ok);
  if (ok) load_expect_dliq({folder, "/expect_dliq.txt"}, ok);
  if (!ok) return;
  read_dl_descriptors();
  first_jobs = setting("dl_queued_jobs");
  abort_tag  = setting("dl_queued_tag");
  delay      = setting("dl_queued_delay");
  if (first_jobs <= 0 || first_jobs >= setting("dl_desc_count") || abort_tag < 0) begin
    fail("dl_abort_last_open needs dl_queued_jobs below dl_desc_count and a tag");
    return;
  end
  max_cycles = longint'(setting("watchdog_cycles"));
  configure_models();
  apply_reset(16);
  @(posedge clk);
  program_engine();
  llr_check_enabled   = 1'b1;
  dliq_check_enabled  = 1'b1;
  cpl_tail            = '0;
  collecting          = 1'b1;
  queued_abort_dl_err = '0;

  fork
    collect_records();
    clear_dl_err_after_first_slot();
    begin
      // Jobs of the open slot, the first one in the weight unit
      reg_write(RegDlRingTail, 32'(first_jobs));
      start = cycle;
      while (dl_first_read_cycle < 0 && cycle - start < DlDescriptorWaitCycles) @(posedge clk);
      ok = dl_first_read_cycle >= 0;
      if (!ok) fail("dl_abort_last_open: no downlink channel read");
      if (ok) begin
        while (longint'(cycle) < dl_first_read_cycle + delay) @(posedge clk);
        do begin
          repeat (QueuedAbortPoll) @(posedge clk);
          reg_read(RegDlRingHead, head);
        end while (longint'(head[15:0]) < first_jobs && cycle - start < DlDescriptorWaitCycles);
        ok = longint'(head[15:0]) >= first_jobs;
        if (!ok)
          fail(
              $sformatf(
              "dl_abort_last_open: DL_RING_HEAD %0d, %0d descriptors posted", head[15:0], first_jobs
              ));
      end

      if (ok) begin
        reg_write(RegCtrl, CtrlEnable | CtrlAbortTag | (32'(abort_tag) << 8));
        $display("dl_abort_last_open: tag %0d aborted at cycle %0d, %0d cycles after read 1 of %0d",
                 abort_tag, cycle, longint'(cycle) - dl_first_read_cycle, dl_reads);
        start = cycle;
        while (records_received == 0 && cycle - start < AbortRecordCycles) @(posedge clk);
        $display("dl_abort_last_open: %0d records by cycle %0d", records_received, cycle);
        if (records_received == 0)
          fail($sformatf(
               "no record %0d cycles after the abort of tag %0d", AbortRecordCycles, abort_tag));

        // Later slots, then the symbols of every slot
        reg_write(RegDlRingTail, 32'(setting("dl_desc_count")));
        send_downlink(folder);
        wait_outputs();
        repeat (longint'(setting("settle_cycles"))) @(posedge clk);
      end
      collecting = 1'b0;
    end
  join
  if (!ok) return;

  if (records_missing() != 0) fail($sformatf("%0d completion records missing", records_missing()));
  check_downlink_final();
  reg_read(RegIntStatus, data);
  $display("dl_abort_last_open: INT_STATUS 0x%08h at the end, DlErr 0x%08h at the second slot",
           data, queued_abort_dl_err);
  if ((data & DlErrMask) != '0)
    fail($sformatf("INT_STATUS 0x%08h, DlErr set by the slots after the aborted one", data));
endtask

// ----------------------------------------------------------------------------
// dl_abort_mid: job inside a slot aborted before the slot start
// ----------------------------------------------------------------------------
localparam longint      DlTableStride      = 64'h0020_0000;
localparam int unsigned DlReadsQuietCycles = 2_000;

initial begin
  settings["dl_mid_jobs"]        = -1;
  settings["dl_mid_tag"]         = -1;
  settings["dl_mid_index"]       = -1;
  settings["dl_mid_after_reads"] = -1;
  settings["dl_mid_idle_cycles"] = -1;
end

longint dl_mid_first_read  = -1;
longint dl_mid_reads       = 0;
longint dl_last_read_cycle = -1;
longint dl_mid_abort_cycle = -1;
longint dl_mid_record_aw   = -1;

// Channel reads of the aborted job, and the first record write after the abort
always @(posedge clk) begin
  if (rst_n && m_axi_arvalid && m_axi_arready && longint'(m_axi_araddr) >= DlTableLow
      && longint'(m_axi_araddr) < DlTableHigh) begin
    dl_last_read_cycle = cycle;
    if (setting("dl_mid_index") >= 0
        && (longint'(m_axi_araddr) - DlTableLow) / DlTableStride == setting("dl_mid_index")) begin
      if (dl_mid_first_read < 0) dl_mid_first_read = cycle;
      dl_mid_reads++;
    end
  end
  if (rst_n && dl_mid_abort_cycle >= 0 && dl_mid_record_aw < 0 && m_axi_awvalid && m_axi_awready
      && longint'(m_axi_awaddr) >= setting("cpl_ring_base")
      && longint'(m_axi_awaddr) < setting("cpl_ring_base") + setting("cpl_ring_size") * CplBytes)
    dl_mid_record_aw = cycle;
end

// The aborted slot must leave DlErr clear, so INT_STATUS is read once its
// last beat has left and before the next slot can raise anything
logic [ApbDataWidth-1:0] dl_mid_status;
logic                    dl_mid_status_read;

task automatic read_status_after_first_slot();
  while (collecting && dliq_received < DliqSlotBeats) @(posedge clk);
  if (!collecting) return;
  reg_read(RegIntStatus, dl_mid_status);
  dl_mid_status_read = 1'b1;
  $display("dl_abort_mid: INT_STATUS 0x%08h after the aborted slot, cycle %0d", dl_mid_status,
           cycle);
endtask

// Only the jobs of the aborted slot are held, so IDLE is polled from the
// cycle in which the slot's last beat leaves. The specification gives no
// bound for this, and dl_mid_idle_cycles is a limit of the testbench. The
// later jobs are posted once IDLE is seen, and the stream holds their slot
// start until then (dl_hold_from_slot).
longint dl_mid_slot_end  = -1;
longint dl_mid_idle_seen = -1;

task automatic post_later_jobs_after_idle();
  logic [ApbDataWidth-1:0] status;
  longint limit = setting("dl_mid_idle_cycles");

  while (collecting && dliq_received < DliqSlotBeats) @(posedge clk);
  if (!collecting) return;
  dl_mid_slot_end = longint'(cycle);
  do begin
    reg_read(RegStatus, status);
  end while ((status & StatusIdle) == '0 && longint'(cycle) - dl_mid_slot_end <= limit
             && collecting);
  if ((status & StatusIdle) != '0) dl_mid_idle_seen = longint'(cycle);
  $display("dl_abort_mid: last beat of the aborted slot at cycle %0d, STATUS 0x%08h at cycle %0d",
           dl_mid_slot_end, status, cycle);
  if (dl_mid_idle_seen < 0)
    fail($sformatf("STATUS.IDLE clear %0d cycles after the last beat of the aborted slot",
                   longint'(cycle) - dl_mid_slot_end));

  reg_write(RegDlRingTail, 32'(setting("dl_desc_count")));
  dl_late_posted = 1'b1;
endtask

// The four jobs of the first slot are posted alone. With dl_mid_after_reads
// below zero the job dl_mid_index is aborted by tag as soon as HEAD has passed
// them, and none of its channel reads may precede the abort. Otherwise the
// abort waits until every downlink read has ended and dl_mid_after_reads
// more cycles, so that the weights of the slot are complete. The later slots
// are posted once the ABORTED record has been written, or, with
// dl_mid_idle_cycles, once STATUS.IDLE has been read as set after the slot.
task automatic test_dl_abort_mid();
  string folder;
  longint first_jobs;
  longint abort_tag;
  longint after_reads;
  longint idle_limit;
  longint unsigned start;
  logic [ApbDataWidth-1:0] head;
  logic [ApbDataWidth-1:0] data;
  logic ok;

  if (!$value$plusargs("case=%s", folder)) folder = "case";
  default_settings = settings;
  load_case_folder(folder, ok);
  if (ok) load_expect_dliq({folder, "/expect_dliq.txt"}, ok);
  if (!ok) return;
  read_dl_descriptors();
  first_jobs  = setting("dl_mid_jobs");
  abort_tag   = setting("dl_mid_tag");
  after_reads = setting("dl_mid_after_reads");
  idle_limit  = setting("dl_mid_idle_cycles");
  if (first_jobs <= 0 || first_jobs >= setting("dl_desc_count") || abort_tag < 0
      || setting("dl_mid_index") < 0 || setting("dl_mid_index") >= first_jobs) begin
    fail("dl_abort_mid needs dl_mid_jobs below dl_desc_count, a tag and its ring index");
    return;
  end
  max_cycles = longint'(setting("watchdog_cycles"));
  configure_models();
  apply_reset(16);
  @(posedge clk);
  program_engine();
  llr_check_enabled  = 1'b1;
  dliq_check_enabled = 1'b1;
  cpl_tail           = '0;
  collecting         = 1'b1;
  dl_mid_status_read = 1'b0;

  fork
    collect_records();
    read_status_after_first_slot();
    begin
      reg_write(RegDlRingTail, 32'(first_jobs));
      start = cycle;
      do begin
        repeat (QueuedAbortPoll) @(posedge clk);
        reg_read(RegDlRingHead, head);
      end while (longint'(head[15:0]) < first_jobs && cycle - start < DlDescriptorWaitCycles);
      ok = longint'(head[15:0]) >= first_jobs;
      if (!ok)
        fail($sformatf("dl_abort_mid: DL_RING_HEAD %0d, %0d descriptors posted", head[15:0],
                       first_jobs));

      if (ok && after_reads >= 0) begin
        while (cycle - start < DlDescriptorWaitCycles && (dl_mid_first_read < 0
               || longint'(cycle) < dl_last_read_cycle + DlReadsQuietCycles)) @(posedge clk);
        ok = dl_mid_first_read >= 0;
        if (!ok) fail("dl_abort_mid: no channel read of the job to abort");
        repeat (after_reads) @(posedge clk);
      end

      if (ok) begin
        reg_write(RegCtrl, CtrlEnable | CtrlAbortTag | (32'(abort_tag) << 8));
        dl_mid_abort_cycle = longint'(cycle);
        $display("dl_abort_mid: tag %0d aborted at cycle %0d, %0d downlink reads, %0d of its own",
                 abort_tag, cycle, dl_reads, dl_mid_reads);
        if (after_reads < 0 && dl_mid_first_read >= 0)
          fail($sformatf("dl_abort_mid: channel read of tag %0d at cycle %0d, before the abort",
                         abort_tag, dl_mid_first_read));
        start = cycle;
        while (records_received == 0 && cycle - start < AbortRecordCycles) @(posedge clk);
        $display("dl_abort_mid: %0d records by cycle %0d, first record write at cycle %0d",
                 records_received, cycle, dl_mid_record_aw);
        if (records_received == 0)
          fail($sformatf(
               "no record %0d cycles after the abort of tag %0d", AbortRecordCycles, abort_tag));

        if (idle_limit >= 0) begin
          reg_read(RegStatus, data);
          if ((data & StatusIdle) != '0)
            fail($sformatf("STATUS 0x%08h with IDLE set while the aborted slot is held", data));
          fork
            send_downlink(folder);
            post_later_jobs_after_idle();
          join
        end else begin
          reg_write(RegDlRingTail, 32'(setting("dl_desc_count")));
          send_downlink(folder);
        end
        wait_outputs();
        repeat (longint'(setting("settle_cycles"))) @(posedge clk);
      end
      collecting = 1'b0;
    end
  join
  if (!ok) return;

  if (idle_limit >= 0 && dl_mid_idle_seen >= 0)
    $display("dl_abort_mid: STATUS.IDLE read as set %0d cycles after the last beat of the slot",
             dl_mid_idle_seen - dl_mid_slot_end);
  $display("dl_abort_mid: %0d channel reads of tag %0d, the first at cycle %0d", dl_mid_reads,
           abort_tag, dl_mid_first_read);
  if (records_missing() != 0) fail($sformatf("%0d completion records missing", records_missing()));
  check_downlink_final();
  if (!dl_mid_status_read) fail("INT_STATUS not read after the aborted slot");
  else if ((dl_mid_status & DlErrMask) != '0)
    fail($sformatf("INT_STATUS 0x%08h after the aborted slot, DlErr set by an abort",
                   dl_mid_status));
endtask
