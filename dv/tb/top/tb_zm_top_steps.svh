// ============================================================================
// tb_zm_top_steps.svh : cases run by a list of timed steps
// ============================================================================

localparam int unsigned StepHeadPoll = 4;
localparam int unsigned StepWaitCycles = 100_000;
localparam int unsigned StepRecordWait = 400_000;

typedef struct {
  logic [UlUserWidth-1:0] user;
  logic                   last;
  logic [AxisWidth-1:0]   data;
} step_beat_t;

step_beat_t      step_beats           [$];
longint unsigned step_slot_first      [$];
longint unsigned step_slot_pushed     [$];
string           step_lines           [$];

// ----------------------------------------------------------------------------
// Record and block times
// ----------------------------------------------------------------------------
// A record counts as written once its first word is in the ring, which needs
// ring entries that start as zero and a ring that never wraps.
longint unsigned step_record_scan = 0;
longint          step_record_cycle    [int][$];
longint          step_block_cycle     [int][$];
logic            step_watch = 1'b0;
longint          step_abort_cycle = -1;

initial settings["abort_in_steps"] = 0;

always @(posedge clk) begin
  if (step_watch) begin
    logic [AxiAddrWidth-1:0] addr;
    logic [31:0] word0;
    addr  = AxiAddrWidth'(setting("cpl_ring_base")) + AxiAddrWidth'(step_record_scan * CplBytes);
    word0 = memory.peek_word(addr);
    if (word0[7:0] == 8'h81) begin
      step_record_cycle[int'(word0[15:8])].push_back(longint'(cycle));
      $display("steps: record of tag %0d slot %0d status 0x%02h written at cycle %0d", word0[15:8],
               word0[23:16], word0[31:24], cycle);

      // A tag used again after an abort starts a new run of blocks
      tag_erased[word0[15:8]] = 1'b0;
      step_record_scan++;
    end
  end
  if (step_watch && rst_n && m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tlast) begin
    llr_user_t user;
    user = llr_user_t'(m_axis_llr_tuser);
    step_block_cycle[int'(user.tag)].push_back(longint'(cycle));
  end
end

function automatic int unsigned step_records(input int tag);
  return step_record_cycle.exists(tag) ? step_record_cycle[tag].size() : 0;
endfunction

// ----------------------------------------------------------------------------
// Stream held by slot
// ----------------------------------------------------------------------------
task automatic load_step_stream(input string path, output logic ok);
  int file;
  step_beat_t beat;

  ok   = 1'b1;
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    ok = 1'b0;
    return;
  end
  while ($fscanf(
      file, "%h %h %h\n", beat.user, beat.last, beat.data
  ) == 3) begin
    if (beat.user[SlotStartBit]) step_slot_first.push_back(step_beats.size());
    step_beats.push_back(beat);
  end
  if (!$feof(file)) begin
    fail($sformatf("%s line %0d cannot be parsed", path, step_beats.size() + 1));
    ok = 1'b0;
  end
  $fclose(file);
  step_slot_first.push_back(step_beats.size());
  ul_beats_total = step_beats.size();
  $display("steps: %0d antenna beats in %0d slots", step_beats.size(), step_slot_first.size() - 1);
endtask

task automatic push_step_slot(input int index, output logic ok);
  ok = index >= 0 && index + 1 < step_slot_first.size();
  if (!ok) begin
    fail($sformatf("steps: no slot %0d in the stream", index));
    return;
  end
  step_slot_pushed.push_back(ul_source.beats_queued);
  for (longint unsigned i = step_slot_first[index]; i < step_slot_first[index+1]; i++)
    void'(ul_source.push(step_beats[i].data, '1, step_beats[i].last, step_beats[i].user));
endtask

task automatic load_steps(input string path, output logic ok);
  int file;
  string line;

  ok   = 1'b1;
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    ok = 1'b0;
    return;
  end
  while ($fgets(line, file) != 0) if (line.len() > 1) step_lines.push_back(line);
  $fclose(file);
  $display("steps: %0d steps", step_lines.size());
endtask

// ----------------------------------------------------------------------------
// Step commands
// ----------------------------------------------------------------------------
task automatic wait_step_ring_head(input longint target, output logic ok);
  logic [ApbDataWidth-1:0] head;
  longint unsigned start = cycle;
  do begin
    repeat (StepHeadPoll) @(posedge clk);
    reg_read(RegUlRingHead, head);
  end while (longint'(head[15:0]) < target && !apb.last_timeout && cycle - start < StepWaitCycles);
  ok = longint'(head[15:0]) >= target;
  if (ok) $display("steps: UL_RING_HEAD %0d at cycle %0d", head[15:0], cycle);
  else
    fail($sformatf(
         "steps: UL_RING_HEAD %0d after %0d cycles, %0d descriptors posted",
         head[15:0],
         StepWaitCycles,
         target
         ));
endtask

task automatic wait_step_record(input int tag, input int count, output logic ok);
  longint unsigned start = cycle;
  while (step_records(tag) < count && cycle - start < StepRecordWait) @(posedge clk);
  ok = step_records(tag) >= count;
  if (!ok)
    fail($sformatf(
         "steps: record %0d of tag %0d not written within %0d cycles", count, tag, StepRecordWait));
endtask

// The record of tag a is written before the first LLR block of tag b leaves
function automatic void check_record_before(input int tag, input int other);
  if (step_records(tag) == 0) begin
    fail($sformatf("steps: no record of tag %0d", tag));
    return;
  end
  if (!step_block_cycle.exists(other) || step_block_cycle[other].size() == 0) begin
    fail($sformatf("steps: no LLR block of tag %0d", other));
    return;
  end
  $display("steps: record of tag %0d at cycle %0d, first LLR block of tag %0d at cycle %0d", tag,
           step_record_cycle[tag][0], other, step_block_cycle[other][0]);
  if (step_record_cycle[tag][0] >= step_block_cycle[other][0])
    fail($sformatf(
         "steps: record of tag %0d at cycle %0d, not before the first LLR block of tag %0d at cycle %0d",
         tag,
         step_record_cycle[tag][0],
         other,
         step_block_cycle[other][0]
         ));
endfunction

function automatic string step_words(input string line);
  int length = line.len();
  while (length > 0 && (line[length-1] == "\n" || line[length-1] == " ")) length--;
  return line.substr(0, length - 1);
endfunction

task automatic run_step(input string line, output logic ok);
  string command;
  longint first;
  longint second;
  int fields;

  // A line that ends before the last value makes $sscanf return -1 here, so
  // missing values are padded with -1
  fields = $sscanf({step_words(line), " -1 -1"}, "%s %d %d", command, first, second);
  ok     = 1'b1;
  case (command)
    "post":   reg_write(RegUlRingTail, 32'(first));
    "taken":  wait_step_ring_head(first, ok);
    "slot":   push_step_slot(int'(first), ok);
    "drain":  ul_source.wait_done();
    "beats": begin
      while (longint'(ul_source.beats_sent) < longint'(step_slot_pushed[first]) + second)
      @(posedge clk);
    end
    "start": begin
      wait_slot_start(first, second, ok);
      if (!ok) fail($sformatf("steps: slot start %0d not taken", first));
    end
    "delay":  repeat (first) @(posedge clk);
    "abort": begin
      reg_write(RegCtrl, CtrlEnable | CtrlAbortTag | (32'(first) << 8));
      step_abort_cycle = longint'(cycle);
    end
    "record": wait_step_record(int'(first), int'(second), ok);
    "before": ;
    "hold":   hold_step_slot(int'(first), second, ok);
    "resume": resume_step_slot(int'(first), second, ok);
    "paused": check_paused_abort(int'(first), second);
    default: begin
      fail($sformatf("steps: unknown step %s", line));
      ok = 1'b0;
    end
  endcase
  if (fields != 3) begin
    fail($sformatf("steps: step %s cannot be parsed", line));
    ok = 1'b0;
  end
  $display("steps: %s done at cycle %0d", command, cycle);
endtask

// ----------------------------------------------------------------------------
// Records of a job aborted while it runs
// ----------------------------------------------------------------------------
// The pass in which the abort lands is not seen at the ports, but the pass of
// the job's blocks is. Each alternative names the final pass it belongs to,
// and a record must equal one alternative of the pass its last block carried.
typedef struct {
  int      final_pass;
  record_t record;
} alternative_t;

alternative_t alternatives     [$];
int           step_block_pass  [int];

initial settings["cpl_alternatives"] = 0;

always @(posedge clk) begin
  if (rst_n && m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tlast) begin
    llr_user_t user;
    user = llr_user_t'(m_axis_llr_tuser);
    step_block_pass[int'(user.tag)] = int'(user.pass);
  end
end

task automatic load_alternatives(input string path, output logic ok);
  int file;
  string line;
  string rest;
  alternative_t alternative;
  int offset;

  ok   = 1'b1;
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    ok = 1'b0;
    return;
  end
  while ($fgets(line, file) != 0) begin
    if (line.len() <= 1) continue;
    if ($sscanf(line, "%d", alternative.final_pass) != 1) begin
      fail($sformatf("%s line %0d cannot be parsed", path, alternatives.size() + 1));
      ok = 1'b0;
      break;
    end
    offset = 0;
    while (offset < line.len() && line[offset] != " ") offset++;
    for (int w = 0; w < CplWords; w++) begin
      logic [31:0] word;
      while (offset < line.len() && line[offset] == " ") offset++;
      rest = line.substr(offset, line.len() - 1);
      if ($sscanf(rest, "%h", word) != 1) begin
        fail($sformatf("%s line %0d: word %0d cannot be parsed", path, alternatives.size() + 1,
                       w));
        ok = 1'b0;
        break;
      end
      alternative.record[32*w+:32] = word;
      while (offset < line.len() && line[offset] != " " && line[offset] != "\n") offset++;
    end
    if (!ok) break;
    alternatives.push_back(alternative);
  end
  $fclose(file);
  if (ok && alternatives.size() != setting("cpl_alternatives")) begin
    fail($sformatf("%s holds %0d alternatives, expected %0d", path, alternatives.size(),
                   setting("cpl_alternatives")));
    ok = 1'b0;
  end
endtask

function automatic logic alternative_given(input logic [31:0] word0);
  foreach (alternatives[i]) if (record_word(alternatives[i].record, 0) == word0) return 1'b1;
  return 1'b0;
endfunction

function automatic void check_alternative(input record_t record);
  logic [31:0] word0 = record_word(record, 0);
  int tag = int'(word0[15:8]);
  int final_pass;
  int candidate = -1;

  if (!step_block_pass.exists(tag)) begin
    fail($sformatf("tag %0d slot %0d: record of an aborted job without LLR blocks", tag,
                   word0[23:16]));
    return;
  end
  final_pass = step_block_pass[tag];
  foreach (alternatives[i]) begin
    if (record_word(alternatives[i].record, 0) != word0 || alternatives[i].final_pass != final_pass)
      continue;
    if (candidate < 0) candidate = i;
    if (alternatives[i].record == record) begin
      $display("steps: tag %0d slot %0d aborted with final pass %0d, passes_done %0d", tag,
               word0[23:16], final_pass, record_word(record, 2) & 32'h7);
      return;
    end
  end
  if (candidate < 0) begin
    fail($sformatf("tag %0d slot %0d: final pass %0d has no expected record", tag, word0[23:16],
                   final_pass));
    return;
  end
  for (int w = 1; w < CplWords; w++) begin
    logic [31:0] expected = record_word(alternatives[candidate].record, w);
    if (record_word(record, w) != expected)
      fail($sformatf(
           "tag %0d slot %0d, final pass %0d: completion word %0d (%s) is 0x%08h, expected 0x%08h",
           tag,
           word0[23:16],
           final_pass,
           w,
           word_name(w),
           record_word(record, w),
           expected
           ));
  end
endfunction

// ----------------------------------------------------------------------------
// steps: a case whose descriptors, stream and commands follow steps.txt
// ----------------------------------------------------------------------------
task automatic test_steps();
  string folder;
  logic  ok;
  logic  loaded;

  if (!$value$plusargs("case=%s", folder)) folder = "case";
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
  load_step_stream({folder, "/ul_stream.txt"}, ok);
  loaded &= ok;
  load_steps({folder, "/steps.txt"}, ok);
  loaded &= ok;
  if (setting("cpl_alternatives") > 0) begin
    load_alternatives({folder, "/expect_cpl_alt.txt"}, ok);
    loaded &= ok;
  end
  if (!loaded) return;
  read_descriptors();
  max_cycles = longint'(setting("watchdog_cycles"));
  configure_models();

  apply_reset(16);
  @(posedge clk);
  program_engine();

  llr_check_enabled = 1'b1;
  cpl_tail          = '0;
  collecting        = 1'b1;
  step_watch        = 1'b1;
  fork
    collect_records();
    begin
      foreach (step_lines[i]) begin
        run_step(step_lines[i], ok);
        if (!ok) break;
      end
      if (ok) begin
        ul_source.wait_done();
        wait_outputs();
        repeat (longint'(setting("settle_cycles"))) @(posedge clk);
      end
      collecting = 1'b0;
    end
  join
  if (!ok) return;

  foreach (step_lines[i]) begin
    string command;
    int tag;
    int other;
    void'($sscanf({step_words(step_lines[i]), " -1 -1"}, "%s %d %d", command, tag, other));
    if (command == "before") check_record_before(tag, other);
  end
  check_llr_complete();
  if (records_missing() != 0) fail($sformatf("%0d completion records missing", records_missing()));
  check_final_state();
  $display("steps: %0d LLR blocks (%0d erasures after an abort), %0d completion records",
           blocks_received, erasures_after_abort, records_received);
endtask
