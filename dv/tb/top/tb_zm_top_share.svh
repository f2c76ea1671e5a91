// ============================================================================
// tb_zm_top_share.svh : downlink share tests beside uplink load
// ============================================================================

// A downlink slot start whose weights are ready is taken after the decision
// cycle, the two cycles that load the first PRB entry and the NUM_ANT/16
// positions of subcarrier 0.
localparam int unsigned DlStartBound = 3 + NUM_ANT / 16;
localparam int unsigned BurstRuns = 2;

// ----------------------------------------------------------------------------
// Downlink slot starts
// ----------------------------------------------------------------------------
function automatic dl_user_t dl_user(input logic [UlUserWidth-1:0] user);
  return dl_user_t'(DlUserWidth'(user));
endfunction

function automatic logic ul_start(input logic [UlUserWidth-1:0] user);
  ul_user_t fields = ul_user_t'(user);
  return fields.slot_start;
endfunction

logic            dl_start_waiting;
dl_user_t        dl_head_user;

assign dl_head_user = dl_user_t'(s_axis_dl_tuser);

longint unsigned dl_start_offered;
longint unsigned dl_start_waits    [$];
longint unsigned dl_start_cycles   [$];

initial begin
  dl_start_waiting = 1'b0;
  dl_start_offered = 0;
end

always @(posedge clk) begin
  if (!rst_n) begin
    dl_start_waiting <= 1'b0;
  end else if (s_axis_dl_tvalid && dl_head_user.slot_start) begin
    if (s_axis_dl_tready) begin
      dl_start_waits.push_back(dl_start_waiting ? cycle - dl_start_offered : 0);
      dl_start_cycles.push_back(cycle);
      dl_start_waiting <= 1'b0;
    end else if (!dl_start_waiting) begin
      dl_start_waiting <= 1'b1;
      dl_start_offered <= cycle;
    end
  end
end

// ----------------------------------------------------------------------------
// Case files
// ----------------------------------------------------------------------------
task automatic load_share_case(input string folder, output logic ok);
  logic file_ok;
  ok = 1'b1;
  load_config({folder, "/config.txt"}, file_ok);
  ok &= file_ok;
  if (!ok) return;
  load_memory({folder, "/memory.txt"}, file_ok);
  ok &= file_ok;
  load_expect_llr({folder, "/expect_llr.txt"}, file_ok);
  ok &= file_ok;
  load_expect_cpl({folder, "/expect_cpl.txt"}, file_ok);
  ok &= file_ok;
  load_expect_dliq({folder, "/expect_dliq.txt"}, file_ok);
  ok &= file_ok;
  if (!ok) return;
  read_descriptors();
  read_dl_descriptors();
  max_cycles = longint'(setting("watchdog_cycles"));
  configure_models();
endtask

// Beats of a stream file and the index of every slot start
typedef struct {
  logic [AxisWidth-1:0]   data;
  logic                   last;
  logic [UlUserWidth-1:0] user;
} stream_beat_t;

typedef struct {
  stream_beat_t beats  [$];
  int unsigned  starts [$];
} stream_t;

stream_t ul_stream;
stream_t dl_stream;

task automatic read_stream(input string path, input logic downlink, ref stream_t stream,
                           output logic ok);
  int file;
  int fields;
  stream_beat_t beat;
  logic start;

  ok = 1'b1;
  stream.beats.delete();
  stream.starts.delete();
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    ok = 1'b0;
    return;
  end
  forever begin
    fields = $fscanf(file, "%h %h %h\n", beat.user, beat.last, beat.data);
    if (fields != 3) break;
    if (downlink) begin
      dl_user_t user = dl_user(beat.user);
      start = user.slot_start;
    end else begin
      start = ul_start(beat.user);
    end
    if (start || stream.beats.size() == 0) stream.starts.push_back(stream.beats.size());
    stream.beats.push_back(beat);
  end
  if (!$feof(file)) begin
    fail($sformatf("%s line %0d cannot be parsed", path, stream.beats.size() + 1));
    ok = 1'b0;
  end
  $fclose(file);
endtask

function automatic int unsigned slot_count(ref stream_t stream);
  return stream.starts.size();
endfunction

function automatic int unsigned slot_end(ref stream_t stream, input int unsigned slot);
  return slot + 1 < stream.starts.size() ? stream.starts[slot+1] : stream.beats.size();
endfunction

task automatic push_ul_slot(input int unsigned slot);
  for (int unsigned i = ul_stream.starts[slot]; i < slot_end(ul_stream, slot); i++)
    void'(ul_source.push(ul_stream.beats[i].data, '1, ul_stream.beats[i].last,
                         ul_stream.beats[i].user));
  ul_beats_total += slot_end(ul_stream, slot) - ul_stream.starts[slot];
endtask

task automatic push_dl_slot(input int unsigned slot);
  for (int unsigned i = dl_stream.starts[slot]; i < slot_end(dl_stream, slot); i++)
    void'(dl_source.push(dl_stream.beats[i].data, '1, dl_stream.beats[i].last,
                         DlUserWidth'(dl_stream.beats[i].user)));
endtask

// Downlink descriptors in ring order up to the last one of each slot number
function automatic int unsigned dl_jobs_through(input logic [7:0] slot_num);
  longint unsigned base = longint'(setting("dl_ring_base"));
  longint unsigned size = longint'(setting("dl_ring_size"));
  int unsigned count = 0;
  for (longint i = 0; i < setting("dl_desc_count"); i++) begin
    logic [31:0] word0 = memory.peek_word(base + (size != 0 ? i % size : i) * DescBytes);
    if (word0[23:16] == slot_num) count = int'(i) + 1;
  end
  return count;
endfunction

function automatic logic [7:0] dl_slot_number(input int unsigned slot);
  dl_user_t fields = dl_user(dl_stream.beats[dl_stream.starts[slot]].user);
  return fields.slot_num;
endfunction

task automatic wait_dl_descriptors_taken(input int unsigned target, output logic ok);
  logic [ApbDataWidth-1:0] head;
  longint unsigned start = cycle;
  do begin
    repeat (100) @(posedge clk);
    reg_read(RegDlRingHead, head);
  end while (head[15:0] < 16'(target) && !apb.last_timeout && cycle - start < DescriptorWaitCycles);
  ok = head[15:0] >= 16'(target);
  if (!ok) fail($sformatf("DL_RING_HEAD %0d after %0d cycles, %0d descriptors posted", head[15:0],
                          DescriptorWaitCycles, target));
endtask

// ----------------------------------------------------------------------------
// Share checks at the end of a test
// ----------------------------------------------------------------------------
task automatic check_share_rules();
  if (tb_zm_share_pkg::inv_violations != 0)
    fail($sformatf("%0d zm_inv grants against the arbitration rules",
                   tb_zm_share_pkg::inv_violations));
  if (tb_zm_share_pkg::gram_violations != 0)
    fail($sformatf("%0d zm_gram granules against the arbitration rules",
                   tb_zm_share_pkg::gram_violations));
endtask

task automatic finish_case_checks();
  check_llr_complete();
  if (records_missing() != 0) fail($sformatf("%0d completion records missing", records_missing()));
  if (ul_beats_total != setting("slots") * SlotSymbols * (NUM_ANT / 16) * Subcarriers)
    fail($sformatf("%0d antenna beats for %0d slots", ul_beats_total, setting("slots")));
  check_final_state();
  check_downlink_final();
  check_share_rules();
  $display("case: %0d LLR blocks, %0d completion records, %0d gamma values checked",
           blocks_received, records_received, gamma_checked);
endtask

// ----------------------------------------------------------------------------
// dl_share: loaded uplink slots, downlink posted one slot ahead
// ----------------------------------------------------------------------------
// The descriptors of downlink slot k are posted when the start of uplink slot
// k has been sent, and downlink slot k is sent from the start of uplink slot
// k+1 on, or from the end of the antenna stream for the last one. Every
// downlink slot start must then find its weights ready.
task automatic pace_downlink();
  longint unsigned slot_start = 0;
  for (int unsigned k = 0; k < slot_count(dl_stream) && collecting; k++) begin
    while (ul_source.beats_sent <= slot_start && collecting) @(posedge clk);
    reg_write(RegDlRingTail, 32'(dl_jobs_through(dl_slot_number(k))));
    $display("share: downlink slot %0d posted at cycle %0d", dl_slot_number(k), cycle);
    if (k < slot_count(ul_stream)) slot_start += slot_end(ul_stream, k) - ul_stream.starts[k];
    if (k > 0) begin
      push_dl_slot(k - 1);
      $display("share: downlink slot %0d queued at cycle %0d", dl_slot_number(k - 1), cycle);
    end
  end
  while (ul_source.beats_sent < slot_start && collecting) @(posedge clk);
  push_dl_slot(slot_count(dl_stream) - 1);
  $display("share: downlink slot %0d queued at cycle %0d",
           dl_slot_number(slot_count(dl_stream) - 1), cycle);
  while (dl_source.beats_sent < setting("dl_in_beats") && collecting) @(posedge clk);
endtask

task automatic test_dl_share();
  string folder;
  logic ok;
  longint unsigned worst;

  if (!$value$plusargs("case=%s", folder)) folder = "case";
  load_share_case(folder, ok);
  if (!ok) return;
  read_stream({folder, "/ul_stream.txt"}, 1'b0, ul_stream, ok);
  if (!ok) return;
  read_stream({folder, "/dl_stream.txt"}, 1'b1, dl_stream, ok);
  if (!ok) return;
  if (slot_count(dl_stream) == 0 || longint'(slot_count(ul_stream)) != setting("slots")) begin
    fail($sformatf("%0d uplink and %0d downlink slots in the stream files",
                   slot_count(ul_stream), slot_count(dl_stream)));
    return;
  end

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
      reg_write(RegUlRingTail, 32'(setting("ul_desc_count")));
      wait_descriptors_taken(setting("ul_desc_count"), ok);
      if (ok) begin
        for (int unsigned k = 0; k < slot_count(ul_stream); k++) push_ul_slot(k);
        pace_downlink();
        ul_source.wait_done();
        $display("case: %0d antenna beats sent by cycle %0d", ul_source.beats_sent, cycle);
        wait_outputs();
        repeat (setting("settle_cycles")) @(posedge clk);
      end
      collecting = 1'b0;
    end
  join
  if (!ok) return;

  finish_case_checks();
  worst = 0;
  foreach (dl_start_waits[k]) begin
    $display("share: downlink slot start %0d taken at cycle %0d after %0d cycles", k,
             dl_start_cycles[k], dl_start_waits[k]);
    if (dl_start_waits[k] > worst) worst = dl_start_waits[k];
  end
  if (dl_start_waits.size() != slot_count(dl_stream))
    fail($sformatf("%0d downlink slot starts taken, %0d sent", dl_start_waits.size(),
                   slot_count(dl_stream)));
  if (worst > DlStartBound)
    fail($sformatf("a downlink slot start waited %0d cycles for its weights, bound %0d", worst,
                   DlStartBound));
endtask

// ----------------------------------------------------------------------------
// dl_burst_feedback: the same two-pass slot without and with a downlink burst
// ----------------------------------------------------------------------------
// Both uplink slots carry the same job and samples under their own tag. The
// second is sent once the first has completed, and the downlink descriptors
// are posted when its first Gram reload read is issued, which is the start
// of its feedback re-inversion.
int              burst_run;
longint          reload_first  [BurstRuns];
longint          last_llr_beat [BurstRuns];
longint unsigned spill_reads   [BurstRuns];
longint unsigned feedback_wait [BurstRuns];
longint unsigned result_held   [BurstRuns];

initial begin
  burst_run = -1;
  foreach (reload_first[run]) begin
    reload_first[run]  = -1;
    last_llr_beat[run] = -1;
    spill_reads[run]   = 0;
  end
end

// Spill sets lie at SPILL_BASE + 2^19 set, sets 0 to 2
always @(posedge clk) begin
  if (rst_n && burst_run >= 0 && m_axi_arvalid && m_axi_arready
      && longint'(m_axi_araddr) >= setting("spill_base")
      && longint'(m_axi_araddr) < setting("spill_base") + 3 * (1 << 19)) begin
    spill_reads[burst_run]++;
    if (reload_first[burst_run] < 0) reload_first[burst_run] = longint'(cycle);
  end
  if (rst_n && burst_run >= 0 && m_axis_llr_tvalid && m_axis_llr_tready)
    last_llr_beat[burst_run] = longint'(cycle);
end

task automatic wait_run_outputs(input int unsigned blocks, input int unsigned records);
  longint unsigned last_change = cycle;
  longint unsigned last_beats = llr_sink.beats_received;
  while ((blocks_received < blocks || records_received < records)
         && cycle - last_change < longint'(setting("stall_cycles"))) begin
    @(posedge clk);
    if (llr_sink.beats_received != last_beats) begin
      last_change = cycle;
      last_beats  = llr_sink.beats_received;
    end
  end
  if (blocks_received < blocks || records_received < records)
    fail($sformatf("first run incomplete, %0d of %0d LLR blocks and %0d of %0d records",
                   blocks_received, blocks, records_received, records));
endtask

task automatic test_dl_burst_feedback();
  string folder;
  logic ok;
  longint span [BurstRuns];
  longint bound;
  logic control = $test$plusargs("burst_control") != 0;

  if (!$value$plusargs("case=%s", folder)) folder = "case";
  load_share_case(folder, ok);
  if (!ok) return;
  read_stream({folder, "/ul_stream.txt"}, 1'b0, ul_stream, ok);
  if (!ok) return;
  read_stream({folder, "/dl_stream.txt"}, 1'b1, dl_stream, ok);
  if (!ok) return;
  if (slot_count(ul_stream) != BurstRuns || setting("ul_desc_count") != BurstRuns
      || blocks_expected % BurstRuns != 0) begin
    fail($sformatf("%0d uplink slots, %0d descriptors and %0d LLR blocks in the case",
                   slot_count(ul_stream), setting("ul_desc_count"), blocks_expected));
    return;
  end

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
      // Reference run
      burst_run = 0;
      reg_write(RegUlRingTail, 32'd1);
      wait_descriptors_taken(1, ok);
      if (ok) begin
        push_ul_slot(0);
        ul_source.wait_done();
        wait_run_outputs(blocks_expected / BurstRuns, 1);
        feedback_wait[0] = tb_zm_share_pkg::inv_feedback_wait_cycles;
        result_held[0]   = tb_zm_share_pkg::inv_downlink_result_held;
        ok = failures == 0;
      end

      // Run with the downlink burst
      if (ok) begin
        burst_run = 1;
        reg_write(RegUlRingTail, 32'd2);
        wait_descriptors_taken(2, ok);
      end
      if (ok) begin
        push_ul_slot(1);
        while (reload_first[1] < 0) @(posedge clk);

        if (control) begin
          ul_source.wait_done();
          wait_run_outputs(blocks_expected, 2);
        end else begin
          reg_write(RegDlRingTail, 32'(setting("dl_desc_count")));
          $display("share: downlink burst of %0d jobs posted at cycle %0d, first reload read at cycle %0d",
                   setting("dl_desc_count"), cycle, reload_first[1]);

          // A downlink slot start with no queued job would be discarded
          wait_dl_descriptors_taken(int'(setting("dl_desc_count")), ok);
          for (int unsigned k = 0; k < slot_count(dl_stream); k++) push_dl_slot(k);
          ul_source.wait_done();
          wait_outputs();
        end
        repeat (setting("settle_cycles")) @(posedge clk);
      end
      collecting = 1'b0;
    end
  join
  if (!ok) return;

  // A control run leaves the downlink out, so both spans must be equal
  if (control) begin
    $display("share: control run, spans %0d and %0d cycles", last_llr_beat[0] - reload_first[0],
             last_llr_beat[1] - reload_first[1]);
    if (last_llr_beat[0] - reload_first[0] != last_llr_beat[1] - reload_first[1])
      fail("the two runs differ without the downlink");
    return;
  end
  finish_case_checks();
  feedback_wait[1] = tb_zm_share_pkg::inv_feedback_wait_cycles - feedback_wait[0];
  result_held[1]   = tb_zm_share_pkg::inv_downlink_result_held - result_held[0];
  foreach (span[run]) begin
    span[run] = last_llr_beat[run] - reload_first[run];
    $display("share: run %0d, first reload read at cycle %0d, %0d spill reads, last LLR beat at cycle %0d, %0d cycles after the first reload read",
             run, reload_first[run], spill_reads[run], last_llr_beat[run], span[run]);
    $display("share: run %0d, feedback requests waited %0d cycles at zm_inv, downlink results held %0d cycles, in re-inversions",
             run, feedback_wait[run], result_held[run]);
    if (reload_first[run] < 0 || last_llr_beat[run] < reload_first[run])
      fail($sformatf("run %0d has no feedback re-inversion before its last LLR", run));
  end
  if (spill_reads[0] != spill_reads[1])
    fail($sformatf("%0d and %0d reload reads in the two runs", spill_reads[0], spill_reads[1]));

  // Each downlink inversion granted during the re-inversion holds zm_inv for
  // its NUM_LAYER beats and the NUM_LAYER idle cycles of an exact request
  bound = longint'(tb_zm_share_pkg::inv_downlink_grants_in_burst) * 2 * NUM_LAYER;
  $display("share: the downlink burst moved the last LLR by %0d cycles, bound %0d",
           span[1] - span[0], bound);
  if (tb_zm_share_pkg::inv_downlink_grants == 0)
    fail("no downlink inversion during the second run");
  if (span[1] - span[0] > bound)
    fail($sformatf("feedback pass ends %0d cycles later with the downlink burst, bound %0d",
                   span[1] - span[0], bound));
endtask
