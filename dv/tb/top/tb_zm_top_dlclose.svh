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
