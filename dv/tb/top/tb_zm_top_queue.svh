// ============================================================================
// tb_zm_top_queue.svh : queue release, flush end and reset entry
// ============================================================================

// ----------------------------------------------------------------------------
// Memory map of the hand-written jobs
// ----------------------------------------------------------------------------
localparam longint QueueUlRingBase  = 64'h0010_0000;
localparam longint QueueDlRingBase  = 64'h0011_0000;
localparam longint QueueCplRingBase = 64'h0012_0000;
localparam longint QueueSpillBase   = 64'h0040_0000;
localparam longint QueueUlChanBase  = 64'h0100_0000;
localparam longint QueueUlChanStep  = 64'h0040_0000;
localparam longint QueueNoiseBase   = 64'h0080_0000;
localparam longint QueueNoiseStep   = 64'h0000_1000;
localparam longint QueueDlChanBase  = DlTableLow;
localparam longint QueueDlChanStep  = 64'h0020_0000;
localparam int     QueueRingSize    = 128;

localparam logic [7:0] UlJobType      = 8'h01;
localparam logic [7:0] DlJobType      = 8'h11;
localparam logic [7:0] UlRecordType   = 8'h81;
localparam logic [7:0] DlRecordType   = 8'h91;
localparam logic [7:0] StatusAborted  = 8'h01;
localparam logic [7:0] DlReservedType = 8'h1f;

// Mantissa 0x8000 and exponent 0 give a variance of 1.0
localparam logic [31:0] UnitNoiseVariance = 32'h0000_8000;

localparam logic [ApbDataWidth-1:0] SlotDropOnly = 32'h0000_0010;
localparam logic [ApbDataWidth-1:0] ErrDetailValid = 32'h8000_0000;

// ----------------------------------------------------------------------------
// Flush bound, Interface Specification section 13.2
// ----------------------------------------------------------------------------
// T_G and T_I are not given at the top level. The bound allows 4,000 cycles
// for both together, several times the zm_gram granule time and the zm_inv
// latency of their unit specifications, so waits behind the small uplink jobs
// of these tests are covered.
localparam int unsigned GramInvAllowance = 4_000;
localparam int unsigned PrbWeightCycles =
    NUM_ANT * NUM_LAYER / 4 + 4 * NUM_ANT + GramInvAllowance + 64;
localparam int unsigned FlushDownlinkBound = 8 * PrbWeightCycles;
localparam int unsigned FlushWaitLimit = 100_000;
localparam int unsigned ReadsAfterFlushWindow = 3_000;

// ----------------------------------------------------------------------------
// AXI bursts outstanding
// ----------------------------------------------------------------------------
// queue_axi_quiet is the first cycle after queue_flush_cycle with no read or
// write burst outstanding, which ends T_AXI of the flush bound.
longint queue_reads_open  = 0;
longint queue_writes_open = 0;
longint queue_flush_cycle = -1;
longint queue_axi_quiet   = -1;

always @(posedge clk) begin
  if (!rst_n) begin
    queue_reads_open  = 0;
    queue_writes_open = 0;
  end else begin
    if (m_axi_arvalid && m_axi_arready) queue_reads_open++;
    if (m_axi_rvalid && m_axi_rready && m_axi_rlast) queue_reads_open--;
    if (m_axi_awvalid && m_axi_awready) queue_writes_open++;
    if (m_axi_bvalid && m_axi_bready) queue_writes_open--;
    if (queue_flush_cycle >= 0 && queue_axi_quiet < 0 && longint'(cycle) > queue_flush_cycle
        && queue_reads_open == 0 && queue_writes_open == 0)
      queue_axi_quiet = longint'(cycle);
  end
end

// Reads of one address range after a given cycle
longint queue_watch_low   = -1;
longint queue_watch_high  = -1;
longint queue_watch_from  = -1;
longint queue_watch_first = -1;
longint queue_watch_reads = 0;
longint queue_watch_seen  = 0;

always @(posedge clk) begin
  if (rst_n && m_axi_arvalid && m_axi_arready && longint'(m_axi_araddr) >= queue_watch_low
      && longint'(m_axi_araddr) <= queue_watch_high) begin
    queue_watch_reads++;
    if (queue_watch_first < 0) queue_watch_first = longint'(cycle);
    if (queue_watch_from >= 0 && longint'(cycle) > queue_watch_from) queue_watch_seen++;
  end
end

// ----------------------------------------------------------------------------
// Hand-written descriptors
// ----------------------------------------------------------------------------
function automatic void poke_words(input longint addr, input logic [31:0] words[16]);
  foreach (words[w]) memory.poke_word(AxiAddrWidth'(addr + 4 * w), words[w]);
endfunction

// One-pass OFDM job of one layer of QPSK, exact mode. Unwritten channel
// table beats read as zero.
function automatic void write_ul_job(input int index, input int tag, input int slot,
                                     input logic last, input int prb_start, input int prb_count,
                                     input int granule);
  logic [31:0] words[16];
  longint chan = QueueUlChanBase + index * QueueUlChanStep;
  longint noise = QueueNoiseBase + index * QueueNoiseStep;
  foreach (words[w]) words[w] = '0;
  words[0] = {7'd0, last, 8'(slot), 8'(tag), UlJobType};
  words[1] = {7'd0, 9'(prb_count), 7'd0, 9'(prb_start)};
  words[2] = {5'd0, 3'd1, 4'd0, 4'(granule), 5'd0, 3'd1, 3'd0, 5'd1};
  words[3] = {8'd0, 8'd0, 2'd0, 14'h3fff};
  words[4] = 32'h2222_2222;
  words[5] = 32'h2222_2222;
  words[6] = chan[31:0];
  words[7] = chan[63:32];
  words[8] = noise[31:0];
  words[9] = noise[63:32];
  poke_words(QueueUlRingBase + index * DescBytes, words);
  for (int antenna = 0; antenna < NUM_ANT; antenna++)
    memory.poke_word(AxiAddrWidth'(noise + 4 * antenna), UnitNoiseVariance);
endfunction

// Downlink job of every layer, alpha 0.5 and unit layer powers
function automatic void write_dl_job(input int index, input int tag, input int slot,
                                     input logic last, input int prb_start, input int prb_count,
                                     input logic [7:0] desc_type = DlJobType);
  logic [31:0] words[16];
  longint chan = QueueDlChanBase + index * QueueDlChanStep;
  foreach (words[w]) words[w] = '0;
  words[0] = {7'd0, last, 8'(slot), 8'(tag), desc_type};
  words[1] = {7'd0, 9'(prb_count), 7'd0, 9'(prb_start)};
  words[2] = {5'd0, 3'd1, 19'd0, 5'(NUM_LAYER)};
  words[3] = {8'd0, 8'hff, 16'h8000};
  for (int w = 4; w < 12; w++) words[w] = 32'h4000_4000;
  words[12] = chan[31:0];
  words[13] = chan[63:32];
  poke_words(QueueDlRingBase + index * DescBytes, words);
endfunction

task automatic program_queue_rings(input logic [ApbDataWidth-1:0] int_enable);
  reg_write64(RegUlRingBaseLo, QueueUlRingBase);
  reg_write(RegUlRingSize, QueueRingSize);
  reg_write64(RegDlRingBaseLo, QueueDlRingBase);
  reg_write(RegDlRingSize, QueueRingSize);
  reg_write64(RegCplRingBaseLo, QueueCplRingBase);
  reg_write(RegCplRingSize, QueueRingSize);
  reg_write64(RegSpillBaseLo, QueueSpillBase);
  reg_write(RegIntEnable, int_enable);
  reg_write(RegCtrl, CtrlEnable);
endtask

task automatic restart_engine();
  memory.clear();
  memory.set_read_error('1, '0);
  memory.set_write_error('1, '0);
  memory.stall_percent = 0;
  llr_sink.enabled = 1'b1;
  ul_source.idle();
  dl_source.idle();
  apply_reset(16);
  @(posedge clk);
  queue_flush_cycle = -1;
  queue_axi_quiet = -1;
  queue_watch_low = -1;
  queue_watch_high = -1;
  queue_watch_from = -1;
  queue_watch_first = -1;
  queue_watch_reads = 0;
  queue_watch_seen = 0;
endtask

task automatic wait_ring_head(input logic [ApbAddrWidth-1:0] head_register, input int target,
                              input int limit, output logic ok);
  logic [ApbDataWidth-1:0] head;
  longint unsigned start = cycle;
  do begin
    repeat (50) @(posedge clk);
    reg_read(head_register, head);
  end while (int'(head[15:0]) < target && cycle - start < limit && !apb.last_timeout);
  ok = int'(head[15:0]) >= target;
  if (!ok)
    fail($sformatf("ring HEAD at 0x%03h is %0d after %0d cycles, expected %0d", head_register,
                   head[15:0], limit, target));
endtask

// The header of every record in the completion ring up to HEAD must match one
// expected header, type, tag, slot and status, each exactly once
task automatic check_record_headers(input string round, input logic [31:0] expected[$]);
  logic [ApbDataWidth-1:0] head;
  logic matched[$];
  reg_read(RegCplRingHead, head);
  foreach (expected[i]) matched.push_back(1'b0);
  for (int entry = 0; entry < int'(head[15:0]); entry++) begin
    logic [31:0] word0 = memory.peek_word(AxiAddrWidth'(QueueCplRingBase + entry * CplBytes));
    int found = -1;
    foreach (expected[i]) if (!matched[i] && expected[i] == word0 && found < 0) found = i;
    if (found < 0) fail($sformatf("%s: record 0x%08h not expected", round, word0));
    else matched[found] = 1'b1;
  end
  foreach (expected[i])
    if (!matched[i]) fail($sformatf("%s: record 0x%08h missing at the end of the flush", round,
                                    expected[i]));
endtask

function automatic logic [31:0] record_header(input logic [7:0] record_type, input int tag,
                                              input int slot, input logic [7:0] status);
  return {status, 8'(slot), 8'(tag), record_type};
endfunction

// Flush with only FlushDone enabled, so that the rising edge of irq marks its
// end. STATUS is read in the first cycle after that edge. The flush must end
// by bound cycles after T_AXI and the records.
task automatic flush_to_end(input string round, input longint bound, input int records,
                            output logic ended, output logic [ApbDataWidth-1:0] status);
  logic [ApbDataWidth-1:0] data;
  longint unsigned start;
  longint taken;
  longint limit;
  ended = 1'b0;
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  apb.write(RegIntEnable, FlushDoneMask);
  apb.write(RegCtrl, CtrlEnable | CtrlFlush);
  queue_flush_cycle = longint'(cycle);
  queue_axi_quiet = -1;
  start = cycle;
  while (!irq && cycle - start < FlushWaitLimit) @(posedge clk);
  if (!irq) begin
    apb.read(RegCtrl, data);
    apb.read(RegStatus, status);
    apb_busy = 1'b0;
    fail($sformatf("%s: no FlushDone %0d cycles after the flush, CTRL 0x%08h STATUS 0x%08h",
                   round, FlushWaitLimit, data, status));
    return;
  end
  apb.read(RegStatus, status);
  taken = longint'(cycle - start);
  apb.read(RegCtrl, data);
  apb_busy = 1'b0;
  ended = 1'b1;
  limit = (queue_axi_quiet >= 0 ? queue_axi_quiet - queue_flush_cycle : 0) + bound + records;
  $display("%s: flush ended %0d cycles after the write, bound %0d, STATUS 0x%08h", round, taken,
           limit, status);
  if (taken > limit)
    fail($sformatf("%s: flush took %0d cycles, the bound is %0d", round, taken, limit));
  if ((status & StatusIdle) == '0)
    fail($sformatf("%s: STATUS 0x%08h without IDLE at FlushDone", round, status));
  if ((status & StatusFlushBusy) != '0)
    fail($sformatf("%s: STATUS 0x%08h with FLUSH_BUSY at FlushDone", round, status));
  if ((data & CtrlFlush) != '0) fail($sformatf("%s: CTRL 0x%08h after FlushDone", round, data));
endtask

// ----------------------------------------------------------------------------
// dl_flush_open: flush while a downlink slot without last_in_slot is open
// ----------------------------------------------------------------------------
// Round 0 holds the downlink job alone, round 1 two uplink jobs beside it and
// round 2 aborts the downlink job by tag before the flush.
localparam int unsigned DlOpenRounds = 3;

task automatic test_dl_flush_open();
  string name;
  int dl_tag;
  int dl_slot;
  int prb_count;
  int ul_jobs;
  int ul_slot;
  int delay;
  logic [31:0] expected[$];
  logic [ApbDataWidth-1:0] status;
  logic ok;
  logic ended;

  for (int round = 0; round < DlOpenRounds; round++) begin
    name = $sformatf("dl_flush_open round %0d", round);
    dl_tag = 40 + round;
    dl_slot = $urandom_range(250, 10);
    prb_count = $urandom_range(4, 1);
    ul_jobs = round == 1 ? 2 : 0;
    ul_slot = $urandom_range(250, 10);
    delay = $urandom_range(400, 100);
    expected.delete();

    restart_engine();
    write_dl_job(0, dl_tag, dl_slot, 1'b0, $urandom_range(272 - prb_count), prb_count);
    expected.push_back(record_header(DlRecordType, dl_tag, dl_slot, StatusAborted));
    for (int job = 0; job < ul_jobs; job++) begin
      write_ul_job(job, 60 + job, ul_slot, job == ul_jobs - 1, 20 * job, 1, 12);
      expected.push_back(record_header(UlRecordType, 60 + job, ul_slot, StatusAborted));
    end
    program_queue_rings(FlushDoneMask);
    if (ul_jobs > 0) reg_write(RegUlRingTail, ul_jobs);
    reg_write(RegDlRingTail, 1);
    wait_ring_head(RegDlRingHead, 1, DescriptorWaitCycles, ok);
    if (ok && ul_jobs > 0) wait_ring_head(RegUlRingHead, ul_jobs, DescriptorWaitCycles, ok);
    if (!ok) continue;
    $display("%s: downlink tag %0d slot %0d of %0d PRBs taken at cycle %0d, %0d uplink jobs",
             name, dl_tag, dl_slot, prb_count, cycle, ul_jobs);

    if (round == 2) begin
      repeat (delay) @(posedge clk);
      reg_write(RegCtrl, CtrlEnable | CtrlAbortTag | (32'(dl_tag) << 8));
      $display("%s: downlink tag %0d aborted at cycle %0d", name, dl_tag, cycle);
    end
    repeat (delay) @(posedge clk);
    flush_to_end(name, FlushDownlinkBound, expected.size(), ended, status);
    if (ended) check_record_headers(name, expected);
  end
endtask

// ----------------------------------------------------------------------------
// ul_flush_reads: flush early in a long channel table
// ----------------------------------------------------------------------------
// After FlushDone the table reads answer SLVERR, so a read of the flushed job
// would also change ERR_DETAIL.
localparam int unsigned UlFlushRounds = 3;

task automatic test_ul_flush_reads();
  string name;
  int tag;
  int slot;
  int prb_count;
  int delay;
  longint table_bytes;
  longint unsigned start;
  logic [31:0] expected[$];
  logic [ApbDataWidth-1:0] status;
  logic [ApbDataWidth-1:0] detail_before;
  logic [ApbDataWidth-1:0] detail_after;
  logic ended;

  for (int round = 0; round < UlFlushRounds; round++) begin
    name = $sformatf("ul_flush_reads round %0d", round);
    tag = 80 + round;
    slot = $urandom_range(250, 10);
    prb_count = $urandom_range(273, 100);
    delay = $urandom_range(399, 136);
    table_bytes = longint'(prb_count) * 12 / 4 * NUM_ANT * 64;
    expected.delete();

    restart_engine();
    write_ul_job(0, tag, slot, 1'b1, 273 - prb_count, prb_count, 4);
    expected.push_back(record_header(UlRecordType, tag, slot, StatusAborted));
    queue_watch_low  = QueueUlChanBase;
    queue_watch_high = QueueUlChanBase + table_bytes - 1;
    program_queue_rings(FlushDoneMask);
    reg_write(RegUlRingTail, 1);
    start = cycle;
    while (queue_watch_first < 0 && cycle - start < DescriptorWaitCycles) @(posedge clk);
    if (queue_watch_first < 0) begin
      fail($sformatf("%s: no channel table read of the job", name));
      continue;
    end
    while (longint'(cycle) < queue_watch_first + delay) @(posedge clk);
    $display("%s: tag %0d of %0d PRBs, flush %0d cycles after its first table read, %0d reads",
             name, tag, prb_count, longint'(cycle) - queue_watch_first, queue_watch_reads);

    flush_to_end(name, FlushDownlinkBound, expected.size(), ended, status);
    if (!ended) continue;
    queue_watch_from = longint'(cycle);
    memory.set_read_error(QueueUlChanBase, QueueUlChanBase + table_bytes - 1);
    reg_read(RegErrDetail, detail_before);
    repeat (ReadsAfterFlushWindow) @(posedge clk);
    reg_read(RegErrDetail, detail_after);
    check_record_headers(name, expected);
    $display("%s: %0d table reads after FlushDone, ERR_DETAIL 0x%08h then 0x%08h", name,
             queue_watch_seen, detail_before, detail_after);
    if (queue_watch_seen != 0)
      fail($sformatf("%s: %0d channel table reads of the flushed job after FlushDone", name,
                     queue_watch_seen));
    if (detail_after != detail_before || (detail_after & ErrDetailValid) != '0)
      fail($sformatf("%s: ERR_DETAIL 0x%08h after FlushDone, 0x%08h at it", name, detail_after,
                     detail_before));
  end
endtask

// ----------------------------------------------------------------------------
// reset_between_edges: rst_n falls between two rising edges
// ----------------------------------------------------------------------------
// When rst_n falls, a rejected descriptor's record waits on AW and W, a
// descriptor read waits on AR, irq is high from SlotDrop and an LLR block
// waits on TREADY. The bound checker tests the outputs from the fall on.
localparam int unsigned CornerWaitCycles = 200_000;

task automatic test_reset_between_edges();
  int ul_tag = 90;
  int ul_slot = $urandom_range(200, 10);
  longint unsigned start;
  logic ok;

  restart_engine();
  write_ul_job(0, ul_tag, ul_slot, 1'b1, 0, 1, 12);
  write_dl_job(0, 91, 30, 1'b1, 0, 1, DlReservedType);
  write_dl_job(1, 92, 30, 1'b1, 4, 1);
  program_queue_rings(SlotDropOnly);
  reg_write(RegUlRingTail, 1);
  wait_ring_head(RegUlRingHead, 1, DescriptorWaitCycles, ok);
  if (!ok) return;

  // A start of an older number with no job, which is dropped, then the job's slot
  llr_sink.enabled = 1'b0;
  void'(ul_source.push(random_beat(), '1, 1'b0, ul_slot_start(SlotNumWidth'(ul_slot - 3))));
  void'(queue_random_slot(SlotNumWidth'(ul_slot)));
  start = cycle;
  while (!(m_axis_llr_tvalid && irq) && cycle - start < CornerWaitCycles) @(posedge clk);
  if (!(m_axis_llr_tvalid && irq)) begin
    fail($sformatf("reset_between_edges: LLR valid %b irq %b after %0d cycles", m_axis_llr_tvalid,
                   irq, CornerWaitCycles));
    return;
  end

  // Memory ready signals low from the end of the rejected descriptor's read
  queue_watch_low  = QueueDlRingBase;
  queue_watch_high = QueueDlRingBase + DescBytes - 1;
  reg_write(RegDlRingTail, 1);
  start = cycle;
  while (queue_watch_first < 0 && cycle - start < DescriptorWaitCycles) @(posedge clk);
  while (!(m_axi_rvalid && m_axi_rready && m_axi_rlast) && cycle - start < DescriptorWaitCycles)
    @(posedge clk);
  memory.stall_percent = 100;
  reg_write(RegDlRingTail, 2);
  start = cycle;
  while (!(m_axi_arvalid && (m_axi_awvalid || m_axi_wvalid)) && cycle - start < 2_000)
    @(posedge clk);
  $display("reset_between_edges: arvalid %b arready %b awvalid %b wvalid %b irq %b llr_tvalid %b",
           m_axi_arvalid, m_axi_arready, m_axi_awvalid, m_axi_wvalid, irq, m_axis_llr_tvalid);
  if (!(m_axi_arvalid && !m_axi_arready && m_axi_awvalid && !m_axi_awready && irq
        && m_axis_llr_tvalid && !m_axis_llr_tready)) begin
    fail("reset_between_edges: the outputs do not wait as planned when rst_n falls");
    return;
  end

  // A quarter period after the edge, and the outputs looked at 1 ps later
  #(HalfPeriod / 2);
  rst_n = 1'b0;
  #1;
  $display("reset_between_edges: rst_n low at cycle %0d before its edge, arvalid %b awvalid %b wvalid %b irq %b llr_tvalid %b dliq_tvalid %b",
           cycle, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, irq, m_axis_llr_tvalid,
           m_axis_dliq_tvalid);
  if (m_axis_llr_tvalid || m_axis_dliq_tvalid || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid
      || irq)
    fail("reset_between_edges: a valid output or irq high while rst_n is low");
  ul_source.idle();
  repeat (ResetHoldCycles) @(posedge clk);
  rst_n <= 1'b1;
  memory.stall_percent = 0;
  llr_sink.enabled = 1'b1;
  @(posedge clk);
  fork
    check_reset_values();
    check_idle(ResetIdleCycles);
  join
endtask

// ----------------------------------------------------------------------------
// dl_abort_all_queue: both downlink slots of the queue aborted, then the next
// ----------------------------------------------------------------------------
// The jobs of the two queued slots fill the queue and are aborted once their
// weights are computed. The jobs of the next slot are posted after the abort,
// so that ABORT_ALL reaches exactly the queued ones, and must be taken once
// the aborted records are written. Their slot is then compared bit for bit.
localparam int unsigned TableReadsQuietCycles = 5_000;
localparam int unsigned AbortRecordCycles = 20_000;

initial settings["dl_abort_all_jobs"] = -1;

task automatic test_dl_abort_all_queue();
  string folder;
  longint aborted;
  longint unsigned start;
  longint last_reads;
  logic [ApbDataWidth-1:0] head;
  logic ok;

  if (!$value$plusargs("case=%s", folder)) folder = "case";
  default_settings = settings;
  load_case_folder(folder, ok);
  if (ok) load_expect_dliq({folder, "/expect_dliq.txt"}, ok);
  if (!ok) return;
  read_dl_descriptors();
  aborted = setting("dl_abort_all_jobs");
  if (aborted <= 0 || aborted >= setting("dl_desc_count")) begin
    fail("dl_abort_all_queue needs dl_abort_all_jobs below dl_desc_count");
    return;
  end
  max_cycles = longint'(setting("watchdog_cycles"));
  apply_reset(16);
  @(posedge clk);
  program_engine();
  llr_check_enabled  = 1'b1;
  dliq_check_enabled = 1'b1;
  cpl_tail           = '0;
  collecting         = 1'b1;

  fork
    collect_records();
    begin
      // The queued slots, all taken, their weights computed
      reg_write(RegDlRingTail, 32'(aborted));
      wait_ring_head(RegDlRingHead, int'(aborted), DlDescriptorWaitCycles, ok);
      if (ok) begin
        start = cycle;
        last_reads = dl_reads;
        while (cycle - start < TableReadsQuietCycles) begin
          @(posedge clk);
          if (dl_reads != last_reads) begin
            start = cycle;
            last_reads = dl_reads;
          end
        end
        reg_read(RegDlRingHead, head);
        $display("dl_abort_all_queue: DL_RING_HEAD %0d, %0d table reads by cycle %0d", head[15:0],
                 dl_reads, cycle);
        if (longint'(head[15:0]) != aborted)
          fail($sformatf("DL_RING_HEAD %0d with %0d descriptors posted", head[15:0], aborted));

        reg_write(RegCtrl, CtrlEnable | CtrlAbortAll);
        $display("dl_abort_all_queue: ABORT_ALL at cycle %0d", cycle);
        reg_write(RegDlRingTail, 32'(setting("dl_desc_count")));

        // Every aborted record, then the jobs of the next slot taken
        start = cycle;
        while (records_received < aborted && cycle - start < AbortRecordCycles) @(posedge clk);
        $display("dl_abort_all_queue: %0d records by cycle %0d", records_received, cycle);
        if (records_received < aborted)
          fail($sformatf("%0d of %0d aborted records %0d cycles after ABORT_ALL",
                         records_received, aborted, AbortRecordCycles));
        wait_ring_head(RegDlRingHead, int'(setting("dl_desc_count")), DescriptorWaitCycles, ok);
      end
      if (ok) begin
        $display("dl_abort_all_queue: every descriptor taken by cycle %0d", cycle);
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
endtask
