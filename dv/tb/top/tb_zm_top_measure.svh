// ============================================================================
// tb_zm_top_measure.svh : throughput and latency of back-to-back slots
// ============================================================================

// ----------------------------------------------------------------------------
// Targets and limits
// ----------------------------------------------------------------------------
localparam longint unsigned TargetSlotCycles = 245_760;
localparam longint unsigned TargetLatencyCycles = 491_520;
localparam int unsigned MeasureSlots = 16;
localparam longint unsigned SlotBeats = SlotSymbols * (NUM_ANT / 16) * Subcarriers;

// ----------------------------------------------------------------------------
// Expected block framing
// ----------------------------------------------------------------------------
typedef struct {
  int unsigned slot;
  int unsigned tag;
  int unsigned symbol;
  int unsigned layer;
  int unsigned pass;
  int unsigned erasure;
  int unsigned error;
  int unsigned nbytes;
} frame_t;

frame_t      frames           [$];
int          frame_order      [256][$];
int unsigned tag_slot         [256];
int unsigned slot_blocks      [MeasureSlots];
int unsigned frame_errors;

task automatic load_expect_frame(input string path, output logic ok);
  int file;
  string line;
  frame_t frame;
  int line_number;

  ok   = 1'b1;
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    ok = 1'b0;
    return;
  end
  line_number = 0;
  while ($fgets(line, file) != 0) begin
    line_number++;
    if (line.len() <= 1) continue;
    if ($sscanf(line, "%d %d %d %d %d %d %d %d", frame.slot, frame.tag, frame.symbol, frame.layer,
                frame.pass, frame.erasure, frame.error, frame.nbytes) != 8
        || frame.tag > 255 || frame.slot >= MeasureSlots) begin
      fail($sformatf("%s line %0d cannot be parsed", path, line_number));
      ok = 1'b0;
      continue;
    end
    frame_order[frame.tag].push_back(frames.size());
    tag_slot[frame.tag] = frame.slot;
    slot_blocks[frame.slot]++;
    frames.push_back(frame);
  end
  $fclose(file);
  $display("measure: %0d expected LLR blocks", frames.size());
endtask

// ----------------------------------------------------------------------------
// Port monitors
// ----------------------------------------------------------------------------
// A stall cycle counts against the slot of the beat on offer.
logic            measuring;
longint unsigned input_beats;
longint unsigned input_stall;
int unsigned     slots_started;
longint unsigned slot_start_cycle     [MeasureSlots];
longint unsigned slot_last_beat_cycle [MeasureSlots];
longint unsigned slot_stall           [MeasureSlots];
longint unsigned slot_last_llr_cycle  [MeasureSlots];
int unsigned     slot_blocks_received [MeasureSlots];
longint unsigned frame_blocks;
longint unsigned block_beats;
longint unsigned block_bytes;

initial begin
  measuring     = 1'b0;
  input_beats   = 0;
  input_stall   = 0;
  slots_started = 0;
  frame_blocks  = 0;
  frame_errors  = 0;
  block_beats   = 0;
  block_bytes   = 0;
  foreach (slot_stall[i]) begin
    slot_start_cycle[i]     = 0;
    slot_last_beat_cycle[i] = 0;
    slot_stall[i]           = 0;
    slot_last_llr_cycle[i]  = 0;
    slot_blocks_received[i] = 0;
    slot_blocks[i]          = 0;
  end
end

function automatic void frame_error(input string message);
  frame_errors++;
  if (frame_errors <= ReportLimit) fail(message);
  else failures++;
endfunction

always @(posedge clk) begin
  if (rst_n && measuring) begin
    longint unsigned slot;
    ul_user_t user;
    slot = input_beats / SlotBeats;
    if (s_axis_ul_tvalid && !s_axis_ul_tready) begin
      input_stall++;
      if (slot < MeasureSlots) slot_stall[slot]++;
    end
    if (s_axis_ul_tvalid && s_axis_ul_tready) begin
      user = ul_user_t'(s_axis_ul_tuser);
      if (user.slot_start && slots_started < MeasureSlots) begin
        slot_start_cycle[slots_started] = cycle;
        slots_started++;
      end
      input_beats++;
      if (input_beats % SlotBeats == 0 && slot < MeasureSlots) slot_last_beat_cycle[slot] = cycle;
    end
  end
end

function automatic void check_frame(input llr_user_t user, input longint unsigned bytes);
  frame_t expected;
  frame_blocks++;
  if (frame_order[user.tag].size() == 0) begin
    frame_error($sformatf("LLR block tag %0d symbol %0d layer %0d not expected", user.tag,
                          user.symbol, user.layer));
    return;
  end
  expected = frames[frame_order[user.tag].pop_front()];
  if (user.symbol != expected.symbol || user.layer != expected.layer
      || user.pass != expected.pass || user.erasure != expected.erasure
      || user.error != expected.error || bytes != expected.nbytes) begin
    frame_error($sformatf(
                "tag %0d: block symbol %0d layer %0d pass %0d erasure %0d error %0d %0d bytes, expected symbol %0d layer %0d pass %0d erasure %0d error %0d %0d bytes",
                user.tag, user.symbol, user.layer, user.pass, user.erasure, user.error, bytes,
                expected.symbol, expected.layer, expected.pass, expected.erasure, expected.error,
                expected.nbytes));
  end
  slot_blocks_received[expected.slot]++;
  if (slot_blocks_received[expected.slot] == slot_blocks[expected.slot]) begin
    slot_last_llr_cycle[expected.slot] = cycle;
    $display("measure: slot %0d last LLR at cycle %0d", expected.slot, cycle);
    $fflush();
  end
endfunction

always @(posedge clk) begin
  if (rst_n && measuring && m_axis_llr_tvalid && m_axis_llr_tready) begin
    block_beats++;
    block_bytes += $countones(m_axis_llr_tkeep);
    if (!m_axis_llr_tlast && m_axis_llr_tkeep != '1)
      frame_error($sformatf("LLR beat %0d of a block with TKEEP 0x%016h before TLAST",
                            block_beats, m_axis_llr_tkeep));
    if (m_axis_llr_tlast) begin
      check_frame(llr_user_t'(m_axis_llr_tuser), block_bytes);
      block_beats = 0;
      block_bytes = 0;
    end
    if (llr_sink.pending() > 1024) llr_sink.flush();
  end
end

// ----------------------------------------------------------------------------
// Stage counters
// ----------------------------------------------------------------------------
// Each first-pass hand-over is read by hierarchical reference, as busy
// (valid and ready), starved (ready without valid) and blocked (valid
// without ready) cycles while the measurement runs.
typedef enum int unsigned {
  STAGE_INPUT,
  STAGE_SLOT_READ,
  STAGE_MF_REQUEST,
  STAGE_MF_WRITE,
  STAGE_MF_DONE,
  STAGE_EQ_COMMAND,
  STAGE_MF_READ,
  STAGE_DFE_ISSUE,
  STAGE_DFT_IN,
  STAGE_DFT_OUT,
  STAGE_DEMAP_IN,
  STAGE_LLR_LANE,
  STAGE_LLR_PORT,
  STAGE_COUNT
} stage_e;

const string stage_names [STAGE_COUNT] = '{
  "s_axis_ul",
  "slot store read",
  "mf request",
  "mf write",
  "mf done",
  "eq command",
  "mf store read",
  "dfe issue",
  "dft #0 in",
  "dft #0 out",
  "demap lane 0 in",
  "demap LLR",
  "m_axis_llr"
};

longint unsigned stage_busy    [STAGE_COUNT];
longint unsigned stage_starved [STAGE_COUNT];
longint unsigned stage_blocked [STAGE_COUNT];
longint unsigned row_waits;
longint unsigned measured_cycles;

initial begin
  foreach (stage_busy[i]) begin
    stage_busy[i]    = 0;
    stage_starved[i] = 0;
    stage_blocked[i] = 0;
  end
  row_waits       = 0;
  measured_cycles = 0;
end

function automatic void count_stage(input stage_e stage, input logic valid, input logic ready);
  if (valid && ready) stage_busy[stage]++;
  else if (ready) stage_starved[stage]++;
  else if (valid) stage_blocked[stage]++;
endfunction

// The dfe issue counts a command held back for corner-turn rows as blocked
always @(posedge clk) begin
  if (rst_n && measuring) begin
    logic entry_ready;
    logic rows_free;
    entry_ready = dut.u_dfe.u_fetch.state_q[dut.u_dfe.u_fetch.issue_sel_q] == 2'd2;
    rows_free = !dut.u_dfe.u_fetch.first_re_q
        || dut.u_dfe.u_fetch.claim_rows <= dut.u_dfe.u_fetch.free_rows;
    measured_cycles++;
    count_stage(STAGE_INPUT, s_axis_ul_tvalid, s_axis_ul_tready);
    count_stage(STAGE_SLOT_READ, dut.slot_read.req, dut.slot_read.gnt);
    count_stage(STAGE_MF_REQUEST, dut.mf_req.valid, dut.mf_req.ready);
    count_stage(STAGE_MF_WRITE, dut.mf_write.req, dut.mf_write.gnt);
    count_stage(STAGE_MF_DONE, dut.mf_done.valid, dut.mf_done.ready);
    count_stage(STAGE_EQ_COMMAND, dut.eq_cmd.valid, dut.eq_cmd.ready);
    count_stage(STAGE_MF_READ, dut.mf_read.req, dut.mf_read.gnt);
    count_stage(STAGE_DFE_ISSUE, entry_ready && dut.u_dfe.u_fetch.mf_valid, rows_free);
    count_stage(STAGE_DFT_IN, dut.dft_in[0].valid, dut.dft_in[0].ready);
    count_stage(STAGE_DFT_OUT, dut.dft_out[0].valid, dut.dft_out[0].ready);
    count_stage(STAGE_DEMAP_IN, dut.demap_first.valid, dut.demap_first.ready);
    count_stage(STAGE_LLR_LANE, dut.llr.valid, dut.llr.ready);
    count_stage(STAGE_LLR_PORT, m_axis_llr_tvalid, m_axis_llr_tready);
    if (entry_ready && dut.u_dfe.u_fetch.mf_valid && !rows_free) row_waits++;
  end
end

function automatic void report_stages();
  $display("measure: stage              busy    starved   blocked  (of %0d cycles)", measured_cycles);
  for (int i = 0; i < STAGE_COUNT; i++) begin
    string name = stage_names[i];
    while (name.len() < 16) name = {name, " "};
    $display("measure: %s %9d  %9d  %9d", name, stage_busy[i], stage_starved[i],
             stage_blocked[i]);
  end
  $display("measure: dfe issue held for corner-turn rows %0d cycles", row_waits);
endfunction

// ----------------------------------------------------------------------------
// Air-interface pace
// ----------------------------------------------------------------------------
// A case with pace_slot_cycles sends each symbol from the start of its
// period and posts the descriptors of slot n+1 at the start of slot n.
localparam int unsigned BeatsPerRe = NUM_ANT / 16;

initial begin
  settings["pace_slot_cycles"]         = 0;
  settings["pace_symbol_cycles"]       = 0;
  settings["pace_first_symbol_cycles"] = 0;
  settings["ul_jobs_per_slot"]         = 0;
  settings["dl_symbol_beats"]          = 0;
  settings["capacity_run"]             = 0;
  settings["ul_desc_wait"]             = 0;
end

logic            measure_downlink;
longint unsigned pace_start;

function automatic logic paced();
  return setting("pace_slot_cycles") > 0;
endfunction

function automatic logic capacity_run();
  return setting("capacity_run") > 0;
endfunction

function automatic longint unsigned symbol_start(input int unsigned slot,
                                                 input int unsigned symbol);
  longint unsigned offset = longint'(slot) * longint'(setting("pace_slot_cycles"));
  if (symbol != 0)
    offset += longint'(setting("pace_first_symbol_cycles"))
              + longint'(symbol - 1) * longint'(setting("pace_symbol_cycles"));
  return pace_start + offset;
endfunction

task automatic wait_cycle(input longint unsigned target);
  while (cycle < target) @(posedge clk);
endtask

function automatic longint unsigned dl_slot_beats();
  return longint'(SlotSymbols) * longint'(setting("dl_symbol_beats"));
endfunction

// Antenna beats of one symbol in the order of queue_random_slot
function automatic void queue_random_symbol(input int unsigned slot, input int unsigned symbol);
  ul_user_t user;
  for (int group = 0; group < NUM_ANT / 16; group++) begin
    for (int sc = 0; sc < Subcarriers; sc++) begin
      user = '0;
      for (int lane = 0; lane < 16; lane++) user.exponent[4*lane+:4] = 4'($urandom_range(15));
      user.slot_start = symbol == 0 && group == 0 && sc == 0;
      user.slot_num   = user.slot_start ? SlotNumWidth'(slot) : '0;
      void'(ul_source.push(random_beat(), '1, sc == Subcarriers - 1, UlUserWidth'(user)));
    end
  end
endfunction

function automatic void queue_downlink_beat(input int unsigned slot, input int unsigned symbol,
                                            input longint unsigned beat);
  logic [DlUserWidth-1:0] user;
  user = symbol == 0 && beat == 0 ? dl_slot_start(SlotNumWidth'(slot)) : '0;
  void'(dl_source.push(random_beat(), '1, beat == setting("dl_symbol_beats") - 1, user));
endfunction

// Descriptors of every slot up to the given one
task automatic post_through_slot(input int unsigned slot);
  longint ul = longint'(slot + 1) * setting("ul_jobs_per_slot");
  longint dl = longint'(slot + 1);
  if (ul > setting("ul_desc_count")) ul = setting("ul_desc_count");
  if (dl > setting("dl_desc_count")) dl = setting("dl_desc_count");
  reg_write(RegUlRingTail, 32'(ul));
  if (dl > 0) reg_write(RegDlRingTail, 32'(dl));
endtask

task automatic post_ahead();
  for (int unsigned s = 0; s < int'(setting("slots")); s++) begin
    wait_cycle(symbol_start(s, 0));
    post_through_slot(s + 1);
  end
endtask

task automatic send_paced_uplink();
  for (int unsigned s = 0; s < int'(setting("slots")); s++) begin
    for (int unsigned k = 0; k < SlotSymbols; k++) begin
      wait_cycle(symbol_start(s, k));
      queue_random_symbol(s, k);
    end
  end
  ul_source.wait_done();
  $display("measure: %0d antenna beats sent by cycle %0d", ul_source.beats_sent, cycle);
endtask

// One downlink beat every BeatsPerRe cycles, the rate at which its antenna
// beats leave. The first beat of slot 0 opened the run and is skipped.
task automatic send_paced_downlink();
  longint unsigned beats = longint'(setting("dl_symbol_beats"));
  for (int unsigned s = 0; s < int'(setting("slots")); s++) begin
    for (int unsigned k = 0; k < SlotSymbols; k++) begin
      for (longint unsigned j = 0; j < beats; j++) begin
        if (s == 0 && k == 0 && j == 0) continue;
        wait_cycle(symbol_start(s, k) + j * BeatsPerRe);
        queue_downlink_beat(s, k, j);
      end
    end
  end
  dl_source.wait_done();
  $display("measure: %0d downlink symbol beats sent by cycle %0d", dl_source.beats_sent, cycle);
endtask

// Downlink slot n is queued once uplink slot n has started and its
// descriptor is taken, so the downlink never runs ahead of the uplink.
task automatic send_rate_downlink(output logic ok);
  logic [ApbDataWidth-1:0] head;
  longint unsigned start;
  longint unsigned beats = longint'(setting("dl_symbol_beats"));

  ok = 1'b1;
  measure_downlink = 1'b1;
  for (int unsigned s = 0; s < int'(setting("slots")); s++) begin
    wait (slots_started > s);
    start = cycle;
    reg_read(RegDlRingHead, head);
    while (longint'(head[15:0]) <= longint'(s) && cycle - start < DlDescriptorWaitCycles) begin
      repeat (100) @(posedge clk);
      reg_read(RegDlRingHead, head);
    end
    if (longint'(head[15:0]) <= longint'(s)) begin
      fail($sformatf("DL_RING_HEAD %0d after %0d cycles, downlink slot %0d not queued",
                     head[15:0], DlDescriptorWaitCycles, s));
      ok = 1'b0;
      return;
    end
    for (int unsigned k = 0; k < SlotSymbols; k++)
      for (longint unsigned j = 0; j < beats; j++) queue_downlink_beat(s, k, j);
  end
  dl_source.wait_done();
  $display("measure: %0d downlink symbol beats sent by cycle %0d", dl_source.beats_sent, cycle);
endtask

// The first downlink beat waits for the weights of slot 0, and the pace
// starts in the cycle it is taken
task automatic open_paced_run(output logic ok);
  logic [ApbDataWidth-1:0] head;
  longint unsigned start;

  post_through_slot(0);
  wait_descriptors_taken(setting("ul_jobs_per_slot"), ok);
  if (!ok) return;
  if (setting("dl_desc_count") > 0) begin
    start = cycle;
    do begin
      repeat (100) @(posedge clk);
      reg_read(RegDlRingHead, head);
    end while (head[15:0] == '0 && cycle - start < DlDescriptorWaitCycles);
    if (head[15:0] == '0) begin
      fail($sformatf("DL_RING_HEAD 0 after %0d cycles", DlDescriptorWaitCycles));
      ok = 1'b0;
      return;
    end
    measure_downlink = 1'b1;
    queue_downlink_beat(0, 0, 0);
    while (dl_source.beats_sent == 0 && cycle - start < DlDescriptorWaitCycles) @(posedge clk);
    if (dl_source.beats_sent == 0) begin
      fail($sformatf("first downlink beat not taken after %0d cycles", DlDescriptorWaitCycles));
      ok = 1'b0;
      return;
    end
  end
  pace_start = cycle;
  measuring  = 1'b1;
  $display("measure: pace starts at cycle %0d, slot period %0d cycles", pace_start,
           setting("pace_slot_cycles"));
endtask

// ----------------------------------------------------------------------------
// Downlink monitors
// ----------------------------------------------------------------------------
// Stall cycles count against the slot of the beat on offer, and a gap is a
// cycle inside an antenna symbol without a valid beat.
localparam longint unsigned DliqSymbolBeats = longint'(Subcarriers) * DliqGroups;

longint unsigned paced_dl_beats;
longint unsigned paced_dliq_beats;
logic            dliq_inside_symbol;
longint unsigned slot_dl_stall      [MeasureSlots];
longint unsigned slot_dl_last_taken [MeasureSlots];
longint unsigned slot_dliq_gaps     [MeasureSlots];
longint unsigned slot_dliq_stall    [MeasureSlots];
longint unsigned slot_dliq_last     [MeasureSlots];
longint unsigned slot_dliq_beats    [MeasureSlots];

initial begin
  measure_downlink   = 1'b0;
  pace_start         = 0;
  paced_dl_beats     = 0;
  paced_dliq_beats   = 0;
  dliq_inside_symbol = 1'b0;
  foreach (slot_dl_stall[i]) begin
    slot_dl_stall[i]      = 0;
    slot_dl_last_taken[i] = 0;
    slot_dliq_gaps[i]     = 0;
    slot_dliq_stall[i]    = 0;
    slot_dliq_last[i]     = 0;
    slot_dliq_beats[i]    = 0;
  end
end

function automatic longint unsigned paced_dliq_expected();
  return measure_downlink ? longint'(setting("slots")) * DliqSlotBeats : 0;
endfunction

function automatic void check_dliq_framing(input logic [DliqUserWidth-1:0] user,
                                           input logic last, input longint unsigned index);
  longint unsigned slot = index / DliqSlotBeats;
  longint unsigned position = index % DliqSlotBeats;
  logic [DliqUserWidth-1:0] expected_user;
  logic expected_last = position % DliqSymbolBeats == DliqSymbolBeats - 1;
  expected_user = DliqUserWidth'(slot) | (position == 0 ? DliqSlotStart : '0);
  if (user != expected_user || last != expected_last)
    frame_error($sformatf("dliq beat %0d of slot %0d: tuser 0x%04h tlast %0d, expected 0x%04h %0d",
                          position, slot, user, last, expected_user, expected_last));
endfunction

always @(posedge clk) begin
  if (rst_n && measure_downlink) begin
    longint unsigned slot;
    slot = dl_slot_beats() != 0 ? paced_dl_beats / dl_slot_beats() : 0;
    if (measuring && s_axis_dl_tvalid && !s_axis_dl_tready && slot < MeasureSlots)
      slot_dl_stall[slot]++;
    if (s_axis_dl_tvalid && s_axis_dl_tready) begin
      paced_dl_beats++;
      if (slot < MeasureSlots) slot_dl_last_taken[slot] = cycle;
    end

    slot = paced_dliq_beats / DliqSlotBeats;
    if (slot < MeasureSlots) begin
      if (dliq_inside_symbol && !m_axis_dliq_tvalid) slot_dliq_gaps[slot]++;
      if (m_axis_dliq_tvalid && !m_axis_dliq_tready) slot_dliq_stall[slot]++;
    end
    if (m_axis_dliq_tvalid && m_axis_dliq_tready) begin
      check_dliq_framing(m_axis_dliq_tuser, m_axis_dliq_tlast, paced_dliq_beats);
      paced_dliq_beats++;
      dliq_inside_symbol = !m_axis_dliq_tlast;
      if (slot < MeasureSlots) begin
        slot_dliq_beats[slot]++;
        slot_dliq_last[slot] = cycle;
      end
    end
  end
end

// The lag is how late the slot's last symbol beat was taken against its
// place in the pace, and the margin how early its last antenna beat left
// before the next slot period starts.
function automatic void report_downlink();
  int unsigned slots = int'(setting("slots"));
  longint unsigned beats = longint'(setting("dl_symbol_beats"));
  longint unsigned scheduled;
  longint lag;
  longint margin;
  int unsigned late = 0;

  $display("measure: dl slot  stall  lag  gaps  dliq stall  last dliq  margin  beats");
  for (int unsigned s = 0; s < slots && s < MeasureSlots; s++) begin
    scheduled = symbol_start(s, SlotSymbols - 1) + (beats - 1) * BeatsPerRe;
    lag       = longint'(slot_dl_last_taken[s]) - longint'(scheduled);
    margin    = longint'(symbol_start(s + 1, 0)) - longint'(slot_dliq_last[s]);
    $display("measure: dl %4d  %5d  %3d  %4d  %10d  %9d  %6d  %0d/%0d", s, slot_dl_stall[s],
             lag, slot_dliq_gaps[s], slot_dliq_stall[s], slot_dliq_last[s], margin,
             slot_dliq_beats[s], DliqSlotBeats);
    if (slot_dliq_beats[s] != DliqSlotBeats || margin < 0) late++;
  end
  $display("measure: downlink slots %0d, %0d symbol beats taken, %0d antenna beats, %0d slots late or short",
           slots, paced_dl_beats, paced_dliq_beats, late);
  if (late != 0)
    fail($sformatf("%0d downlink slots not sent within their slot period", late));
endfunction

// Without a pace the downlink slots have no period, so only their beats
// and stalls are reported.
function automatic void report_rate_downlink();
  int unsigned slots = int'(setting("slots"));
  int unsigned short = 0;

  $display("measure: dl rate slot  stall  gaps  dliq stall  last dliq  beats");
  for (int unsigned s = 0; s < slots && s < MeasureSlots; s++) begin
    $display("measure: dl rate %4d  %9d  %4d  %10d  %9d  %0d/%0d", s, slot_dl_stall[s],
             slot_dliq_gaps[s], slot_dliq_stall[s], slot_dliq_last[s], slot_dliq_beats[s],
             DliqSlotBeats);
    if (slot_dliq_beats[s] != DliqSlotBeats) short++;
  end
  $display("measure: downlink slots %0d at the input rate, %0d symbol beats taken, %0d antenna beats, %0d slots short",
           slots, paced_dl_beats, paced_dliq_beats, short);
  if (short != 0) fail($sformatf("%0d downlink slots without every antenna beat", short));
endfunction

// ----------------------------------------------------------------------------
// measure, paced: slots at the air-interface pace beside the downlink
// ----------------------------------------------------------------------------
task automatic run_paced(output logic ok);
  open_paced_run(ok);
  if (!ok) return;
  fork
    post_ahead();
    send_paced_uplink();
    if (measure_downlink) send_paced_downlink();
  join
  wait_measure_outputs();
  repeat (setting("settle_cycles")) @(posedge clk);
endtask

// ----------------------------------------------------------------------------
// Counter samples
// ----------------------------------------------------------------------------
// The counters are read as each slot start is seen, so each reading lags its
// event by the APB transfer and any wait for the register lock.
logic [ApbDataWidth-1:0] stall_register_at_start [MeasureSlots];
logic [ApbDataWidth-1:0] slot_cycles_at_start    [MeasureSlots];

task automatic sample_counters();
  int unsigned seen = 0;
  while (collecting) begin
    wait (slots_started > seen || !collecting);
    if (!collecting) break;
    reg_read(RegCntInStall, stall_register_at_start[seen]);
    reg_read(RegCntSlotCycles, slot_cycles_at_start[seen]);
    $display("measure: slot %0d start at cycle %0d, CNT_IN_STALL %0d, CNT_SLOT_CYCLES %0d", seen,
             slot_start_cycle[seen], stall_register_at_start[seen], slot_cycles_at_start[seen]);
    $fflush();
    seen++;
  end
endtask

// Done when every block and record is in, or nothing has moved for stall_cycles
task automatic wait_measure_outputs();
  longint unsigned last_change = cycle;
  longint unsigned last_beats = llr_sink.beats_received;
  int unsigned     last_records = records_received;
  longint unsigned last_dliq = paced_dliq_beats;
  while ((frame_blocks < frames.size() || records_missing() != 0
          || paced_dliq_beats < paced_dliq_expected())
         && cycle - last_change < longint'(setting("stall_cycles"))) begin
    @(posedge clk);
    if (llr_sink.beats_received != last_beats || records_received != last_records
        || paced_dliq_beats != last_dliq) begin
      last_change  = cycle;
      last_beats   = llr_sink.beats_received;
      last_records = records_received;
      last_dliq    = paced_dliq_beats;
    end
  end
  if (frame_blocks < frames.size() || records_missing() != 0)
    fail($sformatf("no output for %0d cycles, %0d of %0d LLR blocks and %0d records missing",
                   setting("stall_cycles"), frames.size() - frame_blocks, frames.size(),
                   records_missing()));
  if (paced_dliq_beats < paced_dliq_expected())
    fail($sformatf("no output for %0d cycles, %0d of %0d downlink antenna beats missing",
                   setting("stall_cycles"), paced_dliq_expected() - paced_dliq_beats,
                   paced_dliq_expected()));
endtask

// ----------------------------------------------------------------------------
// Results
// ----------------------------------------------------------------------------
task automatic check_measure_registers();
  logic [ApbDataWidth-1:0] data;
  longint unsigned count = longint'(setting("ul_desc_count"));
  longint unsigned base = longint'(setting("cpl_ring_base"));
  longint unsigned size = longint'(setting("cpl_ring_size"));

  reg_read(RegCntInStall, data);
  $display("measure: CNT_IN_STALL %0d at the end, %0d stall cycles seen at the port", data,
           input_stall);
  if (longint'(data) != input_stall)
    fail($sformatf("CNT_IN_STALL %0d, the port shows %0d stall cycles", data, input_stall));
  reg_read(RegCntSlotCycles, data);
  $display("measure: CNT_SLOT_CYCLES %0d at the end", data);
  reg_read(RegCntUlJobs, data);
  if (longint'(data) != count) fail($sformatf("CNT_UL_JOBS %0d, expected %0d", data, count));
  reg_read(RegCntDropSlots, data);
  if (data != '0) fail($sformatf("CNT_DROP_SLOTS %0d, expected 0", data));

  for (longint unsigned i = 0; i < count && i < cpl_tail; i++) begin
    logic [31:0] word0 = memory.peek_word(base + (size != 0 ? i % size : 0) * CplBytes);
    if (word0[31:24] != 8'h00)
      fail($sformatf("completion record %0d (tag %0d) has status 0x%02h", i, word0[15:8],
                     word0[31:24]));
  end
endtask

function automatic void report_measure();
  int unsigned slots = int'(setting("slots"));
  longint unsigned period;
  longint unsigned latency;
  longint unsigned worst_period = 0;
  longint unsigned worst_latency = 0;
  int unsigned missing = 0;

  $display("measure: slot  start cycle  period  stall (port)  last beat  last LLR  latency  blocks");
  for (int unsigned s = 0; s < slots && s < MeasureSlots; s++) begin
    period  = s + 1 < slots_started ? slot_start_cycle[s+1] - slot_start_cycle[s] : 0;
    latency = slot_last_llr_cycle[s] > slot_last_beat_cycle[s] && slot_last_beat_cycle[s] != 0
              ? slot_last_llr_cycle[s] - slot_last_beat_cycle[s] : 0;
    $display("measure: %4d  %11d  %6s  %12d  %9d  %8d  %7d  %0d/%0d", s, slot_start_cycle[s],
             period != 0 ? $sformatf("%0d", period) : "-", slot_stall[s],
             slot_last_beat_cycle[s], slot_last_llr_cycle[s], latency, slot_blocks_received[s],
             slot_blocks[s]);
    if (period > worst_period) worst_period = period;
    if (latency > worst_latency) worst_latency = latency;
    if (slot_blocks_received[s] != slot_blocks[s] || slot_last_llr_cycle[s] == 0) missing++;
  end
  $display("measure: %0d slots, %0d slot starts, %0d input stall cycles, longest period %0d (target %0d), longest last-LLR latency %0d (target %0d), %0d slots with blocks missing",
           slots, slots_started, input_stall, worst_period, TargetSlotCycles, worst_latency,
           TargetLatencyCycles, missing);

  if (slots_started != slots) fail($sformatf("%0d slot starts, %0d slots sent", slots_started, slots));
  if (paced() && input_stall != 0)
    fail($sformatf("%0d input stall cycles at the air-interface pace, target 0", input_stall));
  if (capacity_run())
    $display("measure: capacity run, input periods and latencies reported and not checked");
  if (!capacity_run() && worst_period > TargetSlotCycles)
    fail($sformatf("slot period %0d above the target of %0d cycles", worst_period,
                   TargetSlotCycles));
  if (!capacity_run() && worst_latency > TargetLatencyCycles)
    fail($sformatf("last-LLR latency %0d above the target of %0d cycles", worst_latency,
                   TargetLatencyCycles));
  if (missing != 0) fail($sformatf("%0d slots without every LLR block", missing));
  foreach (frame_order[tag])
    if (frame_order[tag].size() != 0)
      fail($sformatf("tag %0d: %0d LLR blocks missing", tag, frame_order[tag].size()));
endfunction

// ----------------------------------------------------------------------------
// measure: back-to-back slots, framing checked, LLR values not compared
// ----------------------------------------------------------------------------
task automatic test_measure();
  string folder;
  logic ok;
  logic dl_ok;
  logic loaded;

  if (!$value$plusargs("case=%s", folder)) folder = "case";
  dl_ok  = 1'b1;
  loaded = 1'b1;
  load_config({folder, "/config.txt"}, ok);
  loaded &= ok;
  if (!loaded) return;
  if (setting("slots") > MeasureSlots) begin
    fail($sformatf("%0d slots, at most %0d", setting("slots"), MeasureSlots));
    return;
  end
  load_memory({folder, "/memory.txt"}, ok);
  loaded &= ok;
  load_expect_frame({folder, "/expect_frame.txt"}, ok);
  loaded &= ok;
  load_expect_cpl({folder, "/expect_cpl.txt"}, ok);
  loaded &= ok;
  if (!loaded) return;
  max_cycles = longint'(setting("watchdog_cycles"));
  configure_models();

  apply_reset(16);
  @(posedge clk);
  program_engine();

  llr_check_enabled = 1'b0;
  cpl_tail          = '0;
  collecting        = 1'b1;
  fork
    collect_records();
    sample_counters();
    begin
      if (paced()) begin
        run_paced(ok);
      end else begin
        post_descriptors();
        wait_descriptors_taken(setting("ul_desc_wait") > 0 ? setting("ul_desc_wait")
                               : setting("ul_desc_count") - setting("ul_desc_late"), ok);
        if (ok) begin
          measuring = 1'b1;
          fork
            send_antenna_stream(folder, ok);
            if (setting("dl_desc_count") > 0) send_rate_downlink(dl_ok);
          join
          ok &= dl_ok;
        end
        if (ok) begin
          wait_measure_outputs();
          repeat (setting("settle_cycles")) @(posedge clk);
        end
      end
      collecting = 1'b0;
    end
  join
  measuring = 1'b0;
  if (!ok) return;

  report_measure();
  if (measure_downlink && paced()) report_downlink();
  if (measure_downlink && !paced()) report_rate_downlink();
  report_stages();
  if (records_missing() != 0) fail($sformatf("%0d completion records missing", records_missing()));
  check_measure_registers();
  $display("measure: %0d LLR blocks with their framing checked, LLR values not compared, %0d completion records",
           frame_blocks, records_received);
endtask
