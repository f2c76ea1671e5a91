// ============================================================================
// tb_zm_top_downlink.svh : downlink stream, dliq scoreboard and commands
// ============================================================================

localparam logic [ApbDataWidth-1:0] DlErrMask = 32'h0000_0040;
localparam logic [DliqUserWidth-1:0] DliqSlotStart = DliqUserWidth'(1 << 8);
localparam logic [DliqUserWidth-1:0] DliqError = DliqUserWidth'(1 << 9);
localparam int unsigned DlDescriptorWaitCycles = 400_000;
localparam int unsigned DlHeadSettleCycles = 20_000;
localparam int unsigned DliqGroups = NUM_ANT / 16;
localparam longint unsigned DliqSlotBeats = longint'(SlotSymbols) * Subcarriers * DliqGroups;

initial begin
  settings["dl_in_beats"]          = 0;
  settings["dl_first_jobs"]        = -1;
  settings["dliq_beats"]           = 0;
  settings["expect_dl_err"]        = -1;
  settings["dl_tail_slot"]         = -1;
  settings["dl_abort_tag"]         = -1;
  settings["dl_abort_after_beats"] = -1;
  settings["dl_flush_after_beats"] = -1;
  settings["dl_gap_percent"]       = 0;
  settings["dliq_ready_percent"]   = 100;
end

// ----------------------------------------------------------------------------
// Expected antenna beats
// ----------------------------------------------------------------------------
logic [    AxisWidth-1:0] dliq_expect_data [$];
logic [DliqUserWidth-1:0] dliq_expect_user [$];
logic                     dliq_expect_last [$];
longint unsigned          dliq_received;
int unsigned              dliq_mismatches;
logic                     dliq_tail;
longint unsigned          dliq_tail_beats;
logic                     dliq_check_enabled;

initial begin
  dliq_received      = 0;
  dliq_mismatches    = 0;
  dliq_tail          = 1'b0;
  dliq_tail_beats    = 0;
  dliq_check_enabled = 1'b0;
end

// A case without the file expects no downlink output
task automatic load_expect_dliq(input string path, output logic ok);
  int file;
  int fields;
  logic [DliqUserWidth-1:0] user;
  logic last;
  logic [AxisWidth-1:0] data;

  ok   = 1'b1;
  file = $fopen(path, "r");
  if (file == 0) begin
    if (setting("dliq_beats") > 0) begin
      fail($sformatf("cannot open %s", path));
      ok = 1'b0;
    end
    return;
  end
  forever begin
    fields = $fscanf(file, "%h %h %h\n", user, last, data);
    if (fields != 3) break;
    dliq_expect_user.push_back(user);
    dliq_expect_last.push_back(last);
    dliq_expect_data.push_back(data);
  end
  if (!$feof(file)) begin
    fail($sformatf("%s line %0d cannot be parsed", path, dliq_expect_data.size() + 1));
    ok = 1'b0;
  end
  $fclose(file);
  if (longint'(dliq_expect_data.size()) != setting("dliq_beats")) begin
    fail($sformatf("%s holds %0d beats, the configuration %0d", path, dliq_expect_data.size(),
                   setting("dliq_beats")));
    ok = 1'b0;
  end
  $display("case: %0d expected downlink antenna beats", dliq_expect_data.size());
endtask

// Tags of the posted downlink jobs, whose records are compared word by word
function automatic void read_dl_descriptors();
  longint unsigned base = longint'(setting("dl_ring_base"));
  longint unsigned size = longint'(setting("dl_ring_size"));
  for (longint i = 0; i < setting("dl_desc_count"); i++) begin
    logic [AxiAddrWidth-1:0] addr = base + (size != 0 ? i % size : i) * DescBytes;
    logic [31:0] word0 = memory.peek_word(addr);
    if (word0[7:0] == 8'h11) dl_job_tags[record_key({word0[31:8], 8'h91})] = 1;
  end
endfunction

// ----------------------------------------------------------------------------
// dliq scoreboard
// ----------------------------------------------------------------------------
function automatic void dliq_error(input string message);
  dliq_mismatches++;
  if (dliq_mismatches <= ReportLimit) fail(message);
  else failures++;
endfunction

function automatic string dliq_position(input longint unsigned index);
  longint unsigned position = index % DliqSlotBeats;
  return $sformatf("beat %0d (symbol %0d, subcarrier %0d, group %0d)", index,
                   position / (Subcarriers * DliqGroups), position / DliqGroups % Subcarriers,
                   position % DliqGroups);
endfunction

// The slot named by dl_tail_slot may end in zeros with error from any beat
// on, because the abort or flush that fails it lands at a time of the
// engine's choosing.
function automatic void check_dliq_beat(input logic [AxisWidth-1:0] data, input logic last,
                                        input logic [DliqUserWidth-1:0] user);
  logic [    AxisWidth-1:0] expected_data;
  logic [DliqUserWidth-1:0] expected_user;
  logic                     expected_last;
  longint unsigned          index = dliq_received;
  logic                     tail_allowed;

  dliq_received++;
  if (index >= longint'(dliq_expect_data.size())) begin
    dliq_error($sformatf("downlink antenna beat %0d not expected, tuser 0x%04h", index, user));
    return;
  end
  expected_data = dliq_expect_data[index];
  expected_user = dliq_expect_user[index];
  expected_last = dliq_expect_last[index];
  if (index % DliqSlotBeats == 0) dliq_tail = 1'b0;

  tail_allowed = setting("dl_tail_slot") >= 0 && expected_user[7:0] == 8'(setting("dl_tail_slot"));
  if (tail_allowed && !dliq_tail && (user & DliqError) != '0 && (expected_user & DliqError) == '0)
  begin
    dliq_tail = 1'b1;
    $display("case: downlink error tail from %s at cycle %0d", dliq_position(index), cycle);
  end
  if (dliq_tail) begin
    dliq_tail_beats++;
    expected_user |= DliqError;
    expected_data = '0;
  end

  if (user != expected_user) begin
    dliq_error($sformatf("dliq %s: tuser 0x%04h, expected 0x%04h", dliq_position(index), user,
                         expected_user));
    return;
  end
  if (last != expected_last) begin
    dliq_error($sformatf("dliq %s: tlast %0d, expected %0d", dliq_position(index), last,
                         expected_last));
    return;
  end
  for (int lane = 0; lane < 16; lane++) begin
    if (data[32*lane+:32] != expected_data[32*lane+:32]) begin
      dliq_error($sformatf(
                 "dliq %s lane %0d (antenna %0d): expected I %0d Q %0d, seen I %0d Q %0d",
                 dliq_position(index), lane, 16 * (index % DliqGroups) + lane,
                 $signed(expected_data[32*lane+:16]), $signed(expected_data[32*lane+16+:16]),
                 $signed(data[32*lane+:16]), $signed(data[32*lane+16+:16])));
      return;
    end
  end
endfunction

always @(posedge clk) begin
  if (rst_n && m_axis_dliq_tvalid && m_axis_dliq_tready) begin
    if (dliq_check_enabled) check_dliq_beat(m_axis_dliq_tdata, m_axis_dliq_tlast,
                                            m_axis_dliq_tuser);
    else dliq_received++;
    if (dliq_sink.pending() > 1024) dliq_sink.flush();
  end
end

function automatic longint unsigned dliq_expected_count();
  return longint'(dliq_expect_data.size());
endfunction

function automatic logic dliq_outstanding();
  return dliq_sink.beats_received < dliq_expected_count();
endfunction

// ----------------------------------------------------------------------------
// Symbol stream
// ----------------------------------------------------------------------------
// The stream starts once every downlink descriptor has been taken, because a
// slot start with no queued job would be discarded. A downlink queue that
// holds fewer jobs is accepted once HEAD has passed the jobs of the first
// slot of the stream and has not moved for DlHeadSettleCycles.
task automatic send_downlink(input string folder);
  int file;
  int fields;
  logic [DlUserWidth-1:0] user;
  logic last;
  logic [AxisWidth-1:0] data;
  logic [ApbDataWidth-1:0] head;
  longint unsigned count;
  longint unsigned start;
  longint unsigned moved;
  logic [15:0] last_head;
  longint first_jobs = setting("dl_first_jobs");

  if (setting("dl_desc_count") <= 0) return;
  if (setting("dl_start_after_error") >= 0 || setting("dl_hold_from_slot") >= 0) begin
    send_downlink_placed(folder);
    return;
  end
  if (first_jobs < 0) first_jobs = setting("dl_desc_count");
  start     = cycle;
  moved     = cycle;
  last_head = '0;
  do begin
    repeat (100) @(posedge clk);
    reg_read(RegDlRingHead, head);
    if (head[15:0] != last_head) moved = cycle;
    last_head = head[15:0];
  end while (longint'(head[15:0]) < setting("dl_desc_count") && !apb.last_timeout
             && !(longint'(head[15:0]) >= first_jobs && cycle - moved >= DlHeadSettleCycles)
             && cycle - start < DlDescriptorWaitCycles && collecting);
  $display("case: %0d downlink descriptors taken at cycle %0d", head[15:0], cycle);
  if (longint'(head[15:0]) < first_jobs) begin
    fail($sformatf("DL_RING_HEAD %0d after %0d cycles, %0d descriptors posted", head[15:0],
                   cycle - start, setting("dl_desc_count")));
    return;
  end

  file = $fopen({folder, "/dl_stream.txt"}, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s/dl_stream.txt", folder));
    return;
  end
  count = 0;
  forever begin
    fields = $fscanf(file, "%h %h %h\n", user, last, data);
    if (fields != 3) break;
    void'(dl_source.push(data, '1, last, user));
    count++;
  end
  if (!$feof(file)) fail($sformatf("%s/dl_stream.txt line %0d cannot be parsed", folder, count + 1));
  $fclose(file);
  if (longint'(count) != setting("dl_in_beats"))
    fail($sformatf("%0d downlink symbol beats, the configuration %0d", count,
                   setting("dl_in_beats")));
  while (dl_source.beats_sent < count && collecting) @(posedge clk);
  $display("case: %0d of %0d downlink symbol beats sent by cycle %0d", dl_source.beats_sent,
           count, cycle);
endtask

// ----------------------------------------------------------------------------
// Commands at a dliq beat count
// ----------------------------------------------------------------------------
task automatic dl_abort_at_beat();
  longint count = setting("dl_abort_after_beats");
  if (count < 0) return;
  while (dliq_received < count && collecting) @(posedge clk);
  if (!collecting) begin
    fail($sformatf("downlink abort not issued, %0d beats of %0d", dliq_received, count));
    return;
  end
  reg_write(RegCtrl, CtrlEnable | CtrlAbortTag | (32'(setting("dl_abort_tag")) << 8));
  $display("case: abort of downlink tag %0d after %0d antenna beats at cycle %0d",
           setting("dl_abort_tag"), dliq_received, cycle);
endtask

task automatic dl_flush_at_beat();
  longint count = setting("dl_flush_after_beats");
  logic [ApbDataWidth-1:0] data;
  if (count < 0) return;
  while (dliq_received < count && collecting) @(posedge clk);
  if (!collecting) begin
    fail($sformatf("downlink flush not issued, %0d beats of %0d", dliq_received, count));
    return;
  end
  reg_write(RegCtrl, CtrlEnable | CtrlFlush);
  $display("case: flush after %0d antenna beats at cycle %0d", dliq_received, cycle);
  do begin
    repeat (50) @(posedge clk);
    reg_read(RegCtrl, data);
  end while ((data & CtrlFlush) != '0 && !apb.last_timeout && collecting);
  if ((data & CtrlFlush) != '0) fail("CTRL.FLUSH still set at the end of the case");
  $display("case: flush done at cycle %0d", cycle);
endtask

// ----------------------------------------------------------------------------
// Final downlink checks
// ----------------------------------------------------------------------------
task automatic check_downlink_final();
  logic [ApbDataWidth-1:0] data;
  reg_read(RegDlRingHead, data);
  if (longint'(data[15:0]) != setting("dl_desc_count"))
    fail($sformatf("DL_RING_HEAD %0d, expected %0d", data[15:0], setting("dl_desc_count")));
  if (longint'(dl_source.beats_sent) != setting("dl_in_beats"))
    fail($sformatf("%0d downlink symbol beats taken, %0d sent", dl_source.beats_sent,
                   setting("dl_in_beats")));
  if (dliq_received != longint'(dliq_expect_data.size()))
    fail($sformatf("%0d downlink antenna beats, expected %0d", dliq_received,
                   dliq_expect_data.size()));
  reg_read(RegIntStatus, data);
  if (setting("expect_dl_err") >= 0 && ((data & DlErrMask) != '0) != (setting("expect_dl_err") > 0))
    fail($sformatf("INT_STATUS 0x%08h, DlErr expected %0d", data, setting("expect_dl_err")));
  if (setting("dl_flush_after_beats") >= 0 && (data & FlushDoneMask) == '0)
    fail($sformatf("INT_STATUS 0x%08h without FlushDone", data));
  $display("case: %0d downlink antenna beats (%0d in an error tail), %0d mismatches",
           dliq_received, dliq_tail_beats, dliq_mismatches);
endtask
