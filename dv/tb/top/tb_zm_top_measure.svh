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
  while ((frame_blocks < frames.size() || records_missing() != 0)
         && cycle - last_change < longint'(setting("stall_cycles"))) begin
    @(posedge clk);
    if (llr_sink.beats_received != last_beats || records_received != last_records) begin
      last_change  = cycle;
      last_beats   = llr_sink.beats_received;
      last_records = records_received;
    end
  end
  if (frame_blocks < frames.size() || records_missing() != 0)
    fail($sformatf("no output for %0d cycles, %0d of %0d LLR blocks and %0d records missing",
                   setting("stall_cycles"), frames.size() - frame_blocks, frames.size(),
                   records_missing()));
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
  if (worst_period > TargetSlotCycles)
    fail($sformatf("slot period %0d above the target of %0d cycles", worst_period,
                   TargetSlotCycles));
  if (worst_latency > TargetLatencyCycles)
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
  logic loaded;

  if (!$value$plusargs("case=%s", folder)) folder = "case";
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
      post_descriptors();
      wait_descriptors_taken(setting("ul_desc_count") - setting("ul_desc_late"), ok);
      if (ok) begin
        measuring = 1'b1;
        send_antenna_stream(folder, ok);
      end
      if (ok) begin
        wait_measure_outputs();
        repeat (setting("settle_cycles")) @(posedge clk);
      end
      collecting = 1'b0;
    end
  join
  measuring = 1'b0;
  if (!ok) return;

  report_measure();
  report_stages();
  if (records_missing() != 0) fail($sformatf("%0d completion records missing", records_missing()));
  check_measure_registers();
  $display("measure: %0d LLR blocks with their framing checked, LLR values not compared, %0d completion records",
           frame_blocks, records_received);
endtask
