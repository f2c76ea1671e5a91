// ============================================================================
// tb_zm_top_paced.svh : bit-exact cases at the air-interface pace
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
// A hold drives TREADY low from hold_start cycles after the pace starts for
// hold_cycles, and again every hold_period cycles, hold_repeats times in all.
// A plusarg of the same name overrides the case setting.
const string HoldPorts [2] = '{"dliq", "llr"};
const string HoldKeys  [4] = '{"_hold_start", "_hold_cycles", "_hold_period", "_hold_repeats"};

initial begin
  foreach (HoldPorts[p]) begin
    settings[{HoldPorts[p], "_hold_start"}]   = -1;
    settings[{HoldPorts[p], "_hold_cycles"}]  = 0;
    settings[{HoldPorts[p], "_hold_period"}]  = 0;
    settings[{HoldPorts[p], "_hold_repeats"}] = 1;
  end
  settings["check_ul_pace"] = 0;
  settings["check_dl_pace"] = 0;
end

function automatic void hold_plusargs();
  longint value;
  foreach (HoldPorts[p]) begin
    foreach (HoldKeys[k]) begin
      string key = {HoldPorts[p], HoldKeys[k]};
      if ($value$plusargs({key, "=%d"}, value)) settings[key] = value;
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Port monitors
// ----------------------------------------------------------------------------
localparam longint unsigned SymbolBeats = longint'(Subcarriers) * (NUM_ANT / 16);

logic            paced_case;
longint unsigned paced_ul_stall;
longint          paced_ul_first_stall;
longint unsigned paced_ul_beats;
int unsigned     paced_ul_slot;
longint unsigned paced_ul_last_beat  [MeasureSlots];
longint unsigned paced_ul_last_llr   [MeasureSlots];
int unsigned     paced_blocks_slot   [MeasureSlots];
int unsigned     paced_blocks_seen   [MeasureSlots];
int              paced_tag_slot      [256];
longint unsigned paced_dliq_total;
longint unsigned paced_dliq_last     [MeasureSlots];
longint unsigned paced_dliq_count    [MeasureSlots];
longint unsigned paced_hold_cycles   [2];

initial begin
  paced_case           = 1'b0;
  paced_ul_stall       = 0;
  paced_ul_first_stall = -1;
  paced_ul_beats       = 0;
  paced_ul_slot        = 0;
  paced_dliq_total     = 0;
  foreach (paced_ul_last_beat[s]) begin
    paced_ul_last_beat[s] = 0;
    paced_ul_last_llr[s]  = 0;
    paced_blocks_slot[s]  = 0;
    paced_blocks_seen[s]  = 0;
    paced_dliq_last[s]    = 0;
    paced_dliq_count[s]   = 0;
  end
  foreach (paced_tag_slot[tag]) paced_tag_slot[tag] = -1;
  foreach (paced_hold_cycles[p]) paced_hold_cycles[p] = 0;
end

// Antenna beats are counted from reset on, because the first ones may leave
// in the cycle that opens the pace
always @(posedge clk) begin
  if (rst_n && m_axis_dliq_tvalid && m_axis_dliq_tready) begin
    longint unsigned slot;
    slot = paced_dliq_total / DliqSlotBeats;
    paced_dliq_total++;
    if (slot < MeasureSlots) begin
      paced_dliq_count[slot]++;
      paced_dliq_last[slot] = cycle;
    end
  end
end

always @(posedge clk) begin
  if (rst_n && paced_case) begin
    llr_user_t user;
    int        index;

    if (s_axis_ul_tvalid && !s_axis_ul_tready) begin
      if (paced_ul_stall == 0) paced_ul_first_stall = longint'(cycle);
      paced_ul_stall++;
    end
    if (s_axis_ul_tvalid && s_axis_ul_tready) begin
      paced_ul_beats++;
      if (paced_ul_slot < slot_count(ul_stream) && paced_ul_slot < MeasureSlots
          && paced_ul_beats == slot_end(ul_stream, paced_ul_slot)) begin
        paced_ul_last_beat[paced_ul_slot] = cycle;
        paced_ul_slot++;
      end
    end

    if (m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tlast) begin
      user  = llr_user_t'(m_axis_llr_tuser);
      index = paced_tag_slot[user.tag];
      if (index >= 0) begin
        paced_blocks_seen[index]++;
        if (paced_blocks_seen[index] == paced_blocks_slot[index]) paced_ul_last_llr[index] = cycle;
      end
    end

    if (!m_axis_dliq_tready) paced_hold_cycles[0]++;
    if (!m_axis_llr_tready) paced_hold_cycles[1]++;
  end
end

// Slot index on the antenna stream of every uplink tag, and the expected LLR
// blocks of each slot
function automatic void map_tags_to_slots();
  longint unsigned base = longint'(setting("ul_ring_base"));
  longint unsigned size = longint'(setting("ul_ring_size"));
  for (longint i = 0; i < setting("ul_desc_count"); i++) begin
    logic [AxiAddrWidth-1:0] addr = base + (size != 0 ? i % size : i) * DescBytes;
    logic [31:0] word0 = memory.peek_word(addr);
    for (int unsigned s = 0; s < slot_count(ul_stream) && s < MeasureSlots; s++) begin
      ul_user_t user = ul_user_t'(ul_stream.beats[ul_stream.starts[s]].user);
      if (user.slot_num == word0[23:16]) paced_tag_slot[word0[15:8]] = int'(s);
    end
  end
  foreach (expected_blocks[i]) begin
    int index = paced_tag_slot[expected_blocks[i].tag];
    if (index >= 0) paced_blocks_slot[index]++;
  end
endfunction

// ----------------------------------------------------------------------------
// Stimulus at the pace
// ----------------------------------------------------------------------------
task automatic send_paced_case_uplink();
  for (int unsigned s = 0; s < slot_count(ul_stream); s++) begin
    for (int unsigned k = 0; k < SlotSymbols; k++) begin
      longint unsigned first = ul_stream.starts[s] + k * SymbolBeats;
      wait_cycle(symbol_start(s, k));
      for (longint unsigned i = first; i < first + SymbolBeats && i < slot_end(ul_stream, s); i++)
        void'(ul_source.push(ul_stream.beats[i].data, '1, ul_stream.beats[i].last,
                             ul_stream.beats[i].user));
    end
    ul_beats_total += slot_end(ul_stream, s) - ul_stream.starts[s];
  end
  ul_source.wait_done();
  $display("paced: %0d antenna beats sent by cycle %0d", ul_source.beats_sent, cycle);
endtask

// One symbol beat every BeatsPerRe cycles from the start of its symbol
// period. Symbols end with TLAST, and the first beat of slot 0 opened the run.
task automatic send_paced_case_downlink();
  for (int unsigned s = 0; s < slot_count(dl_stream); s++) begin
    int unsigned symbol = 0;
    longint unsigned offset = 0;
    for (int unsigned i = dl_stream.starts[s]; i < slot_end(dl_stream, s); i++) begin
      if (i != 0) begin
        wait_cycle(symbol_start(s, symbol) + offset * BeatsPerRe);
        void'(dl_source.push(dl_stream.beats[i].data, '1, dl_stream.beats[i].last,
                             DlUserWidth'(dl_stream.beats[i].user)));
      end
      offset++;
      if (dl_stream.beats[i].last) begin
        symbol++;
        offset = 0;
      end
    end
  end
  dl_source.wait_done();
  $display("paced: %0d downlink symbol beats sent by cycle %0d", dl_source.beats_sent, cycle);
endtask

// The descriptors of downlink slot s + 1 are posted at the start of slot s
task automatic post_paced_downlink();
  for (int unsigned s = 0; s + 1 < slot_count(dl_stream) && collecting; s++) begin
    wait_cycle(symbol_start(s, 0));
    reg_write(RegDlRingTail, 32'(dl_jobs_through(dl_slot_number(s + 1))));
    $display("paced: downlink slot %0d posted at cycle %0d", dl_slot_number(s + 1), cycle);
  end
endtask

function automatic void set_ready(input int unsigned port, input bit value);
  if (port == 0) dliq_sink.enabled = value;
  else llr_sink.enabled = value;
endfunction

task automatic hold_ready(input int unsigned port);
  string name = HoldPorts[port];
  longint start = setting({name, "_hold_start"});
  longint length = setting({name, "_hold_cycles"});
  longint period = setting({name, "_hold_period"});
  longint repeats = setting({name, "_hold_repeats"});
  if (start < 0 || length <= 0) return;
  for (longint k = 0; k < repeats && collecting; k++) begin
    wait_cycle(pace_start + longint'(start) + k * period);
    set_ready(port, 1'b0);
    $display("paced: m_axis_%s_tready held low from cycle %0d for %0d cycles", name, cycle, length);
    wait_cycle(pace_start + longint'(start) + k * period + length);
    set_ready(port, 1'b1);
  end
endtask

// Every uplink descriptor is queued first, then the jobs of downlink slot 0.
// The pace starts in the cycle that takes the first downlink beat, which
// waits for the weights of slot 0.
task automatic open_paced_case(output logic ok);
  longint unsigned start;
  reg_write(RegUlRingTail, 32'(setting("ul_desc_count")));
  wait_descriptors_taken(setting("ul_desc_count"), ok);
  if (!ok) return;
  reg_write(RegDlRingTail, 32'(dl_jobs_through(dl_slot_number(0))));
  wait_dl_descriptors_taken(dl_jobs_through(dl_slot_number(0)), ok);
  if (!ok) return;
  start = cycle;
  void'(dl_source.push(dl_stream.beats[0].data, '1, dl_stream.beats[0].last,
                       DlUserWidth'(dl_stream.beats[0].user)));
  while (dl_source.beats_sent == 0 && cycle - start < DlDescriptorWaitCycles) @(posedge clk);
  if (dl_source.beats_sent == 0) begin
    fail($sformatf("first downlink beat not taken after %0d cycles", DlDescriptorWaitCycles));
    ok = 1'b0;
    return;
  end
  pace_start = cycle;
  paced_case = 1'b1;
  $display("paced: pace starts at cycle %0d, slot period %0d cycles", pace_start,
           setting("pace_slot_cycles"));
endtask

// ----------------------------------------------------------------------------
// Pace checks
// ----------------------------------------------------------------------------
function automatic void check_uplink_pace();
  longint unsigned latency;
  longint unsigned worst = 0;
  $display("paced: ul slot  last beat  last LLR  latency  blocks");
  for (int unsigned s = 0; s < slot_count(ul_stream) && s < MeasureSlots; s++) begin
    latency = paced_ul_last_llr[s] > paced_ul_last_beat[s] && paced_ul_last_beat[s] != 0
              ? paced_ul_last_llr[s] - paced_ul_last_beat[s] : 0;
    $display("paced: ul %4d  %9d  %8d  %7d  %0d/%0d", s, paced_ul_last_beat[s],
             paced_ul_last_llr[s], latency, paced_blocks_seen[s], paced_blocks_slot[s]);
    if (latency > worst) worst = latency;
    if (setting("check_ul_pace") > 0) begin
      if (paced_ul_last_llr[s] == 0 || paced_ul_last_beat[s] == 0)
        fail($sformatf("uplink slot %0d has no last input beat or no last LLR block", s));
      else if (latency > TargetLatencyCycles)
        fail($sformatf("uplink slot %0d: last-LLR latency %0d above the limit of %0d cycles", s,
                       latency, TargetLatencyCycles));
    end
  end
  $display("paced: %0d input stall cycles, the first at cycle %0d, longest last-LLR latency %0d (limit %0d)",
           paced_ul_stall, paced_ul_first_stall, worst, TargetLatencyCycles);
  if (setting("check_ul_pace") > 0 && paced_ul_stall != 0)
    fail($sformatf("%0d input stall cycles at the air-interface pace, the first at cycle %0d",
                   paced_ul_stall, paced_ul_first_stall));
endfunction

// A downlink slot is in time when its last antenna beat leaves before the
// next slot period starts
function automatic void check_downlink_pace();
  longint margin;
  int unsigned late = 0;
  $display("paced: dl slot  last dliq  margin  beats");
  for (int unsigned s = 0; s < slot_count(dl_stream) && s < MeasureSlots; s++) begin
    margin = longint'(symbol_start(s + 1, 0)) - longint'(paced_dliq_last[s]);
    $display("paced: dl %4d  %9d  %6d  %0d/%0d", s, paced_dliq_last[s], margin,
             paced_dliq_count[s], DliqSlotBeats);
    if (paced_dliq_count[s] != DliqSlotBeats || margin <= 0) late++;
  end
  if (setting("check_dl_pace") > 0 && late != 0)
    fail($sformatf("%0d downlink slots not sent within their slot period", late));
endfunction

// ----------------------------------------------------------------------------
// paced_case: uplink and downlink of a case at the pace, with ready holds
// ----------------------------------------------------------------------------
task automatic test_paced_case();
  string folder;
  logic ok;

  if (!$value$plusargs("case=%s", folder)) folder = "case";
  load_share_case(folder, ok);
  if (!ok) return;
  hold_plusargs();
  read_stream({folder, "/ul_stream.txt"}, 1'b0, ul_stream, ok);
  if (!ok) return;
  read_stream({folder, "/dl_stream.txt"}, 1'b1, dl_stream, ok);
  if (!ok) return;
  if (!paced() || slot_count(dl_stream) == 0 || slot_count(ul_stream) > MeasureSlots
      || longint'(slot_count(ul_stream)) != setting("slots")) begin
    fail($sformatf("%0d uplink and %0d downlink slots, pace %0d cycles", slot_count(ul_stream),
                   slot_count(dl_stream), setting("pace_slot_cycles")));
    return;
  end
  map_tags_to_slots();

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
      open_paced_case(ok);
      if (ok) begin
        fork
          post_paced_downlink();
          send_paced_case_uplink();
          send_paced_case_downlink();
          hold_ready(0);
          hold_ready(1);
        join
        wait_outputs();
        repeat (setting("settle_cycles")) @(posedge clk);
      end
      collecting = 1'b0;
    end
  join
  paced_case = 1'b0;
  if (!ok) return;

  finish_case_checks();
  check_uplink_pace();
  check_downlink_pace();
  $display("paced: m_axis_dliq_tready low %0d cycles, m_axis_llr_tready low %0d cycles",
           paced_hold_cycles[0], paced_hold_cycles[1]);
endtask
