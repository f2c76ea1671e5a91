// ============================================================================
// tb_zm_top_case.svh : case loading, scoreboards and the case test
// ============================================================================

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
// A setting of -1 is absent. Keys without a default are required.
longint                  settings          [string];
string                   required_keys     [$];
logic [AxiAddrWidth-1:0] error_low;
logic [AxiAddrWidth-1:0] error_high;
logic                    error_range_given = 1'b0;

localparam logic [ApbDataWidth-1:0] CompletionMask = 32'h0000_0001;
localparam logic [ApbDataWidth-1:0] SlotDropMask = 32'h0000_0010;
localparam logic [ApbDataWidth-1:0] CplRingErrMask = 32'h0000_0008;
localparam logic [ApbDataWidth-1:0] CplHalted = 32'h0000_0004;
localparam logic [ApbDataWidth-1:0] UlRingErrMask = 32'h0000_0002;
localparam logic [ApbDataWidth-1:0] UlHalted = 32'h0000_0001;
localparam logic [ApbDataWidth-1:0] ErrDetailUlRing = 32'h8000_0002;
localparam logic [ApbDataWidth-1:0] ErrDetailFields = 32'h0000_01ff;
localparam logic [ApbDataWidth-1:0] FlushDoneMask = 32'h0000_0080;
localparam logic [ApbDataWidth-1:0] ErrDetailWrite = 32'h8000_011e;
localparam logic [ApbDataWidth-1:0] CtrlAbortAll = 32'h0000_0004;
localparam logic [ApbDataWidth-1:0] CtrlAbortTag = 32'h0000_0008;
localparam int unsigned CplWords = 48;
localparam int unsigned QueueDepth = 96;
localparam int unsigned AbortAllTag = 256;
localparam int unsigned GammaOne = 16384;
localparam int unsigned GammaTolerance = 16;
localparam int unsigned ReportLimit = 10;
localparam int unsigned DescriptorWaitCycles = 20_000;

initial begin
  required_keys = '{
      "num_ant", "num_layer", "ul_ring_base", "ul_ring_size", "dl_ring_base", "dl_ring_size",
      "cpl_ring_base", "cpl_ring_size", "spill_base", "resid_bound", "pivot_min", "dl_share",
      "ul_desc_count", "slots", "watchdog_cycles"
  };
  settings["dl_desc_count"]      = 0;
  settings["int_enable"]         = 255;
  settings["llr_ready_percent"]  = 100;
  settings["ul_gap_percent"]     = 0;
  settings["axi_latency_min"]    = 1;
  settings["axi_latency_max"]    = 16;
  settings["axi_stall_percent"]  = 0;
  settings["write_error_low"]    = -1;
  settings["write_error_high"]   = -1;
  settings["desc_after_beats"]   = -1;
  settings["ul_desc_late"]       = 0;
  settings["ul_desc_first"]      = -1;
  settings["desc_after_flush"]   = 0;
  settings["cpl_hold"]           = 0;
  settings["cpl_first_tag"]      = -1;
  settings["abort_after_blocks"] = -1;
  settings["abort_tag"]          = AbortAllTag;
  settings["flush_after_blocks"] = -1;
  settings["settle_cycles"]      = 4000;
  settings["stall_cycles"]       = 200_000;
  settings["expect_drop_slots"]  = -1;
  settings["expect_int_status"]  = -1;
  settings["ul_ring_error"]      = 0;
  settings["expect_err_detail"]  = -1;
  settings["expect_err_addr"]    = -1;
  settings["write_error_spill"]  = 0;
  settings["check_failed_words"] = 0;
  settings["stream_beats"]       = -1;
end

function automatic longint setting(input string key);
  return settings.exists(key) ? settings[key] : -1;
endfunction

task automatic load_config(input string path, output logic ok);
  int file;
  string line;
  string key;
  longint value;
  int line_number;
  string known[string];

  ok   = 1'b1;
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    ok = 1'b0;
    return;
  end
  foreach (settings[name]) known[name] = name;
  foreach (required_keys[i]) known[required_keys[i]] = required_keys[i];

  line_number = 0;
  while ($fgets(line, file) != 0) begin
    line_number++;
    if (line.len() <= 1) continue;
    if ($sscanf(line, "%s", key) == 1 && key == "error_range") begin
      logic [AxiAddrWidth-1:0] low;
      logic [AxiAddrWidth-1:0] high;
      if ($sscanf(line, "%s %h %h", key, low, high) != 3) begin
        fail($sformatf("%s line %0d cannot be parsed", path, line_number));
        ok = 1'b0;
      end else begin
        error_low  = low;
        error_high = high;
        error_range_given = 1'b1;
      end
      continue;
    end
    if ($sscanf(line, "%s %d", key, value) != 2) begin
      fail($sformatf("%s line %0d cannot be parsed", path, line_number));
      ok = 1'b0;
      continue;
    end
    if (!known.exists(key)) begin
      fail($sformatf("%s line %0d: unknown key %s", path, line_number, key));
      ok = 1'b0;
      continue;
    end
    settings[key] = value;
  end
  $fclose(file);

  foreach (required_keys[i]) begin
    if (!settings.exists(required_keys[i])) begin
      fail($sformatf("%s: key %s missing", path, required_keys[i]));
      ok = 1'b0;
    end
  end
  if (!ok) return;
  if (setting("num_ant") != NUM_ANT || setting("num_layer") != NUM_LAYER) begin
    fail($sformatf("case is for %0d antennas and %0d layers", setting("num_ant"),
                   setting("num_layer")));
    ok = 1'b0;
  end
endtask

// ----------------------------------------------------------------------------
// Memory image
// ----------------------------------------------------------------------------
task automatic load_memory(input string path, output logic ok);
  int file;
  int fields;
  int count;
  logic [AxiAddrWidth-1:0] addr;
  logic [AxiDataWidth-1:0] data;

  ok   = 1'b1;
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    ok = 1'b0;
    return;
  end
  count = 0;
  forever begin
    fields = $fscanf(file, "%h %h\n", addr, data);
    if (fields != 2) break;
    if (addr[5:0] != 6'd0) fail($sformatf("%s line %0d: address not 64-byte aligned", path,
                                          count + 1));
    memory.poke_beat(addr, data);
    count++;
  end
  if (!$feof(file)) begin
    fail($sformatf("%s line %0d cannot be parsed", path, count + 1));
    ok = 1'b0;
  end
  $fclose(file);
  $display("case: %0d memory beats", count);
endtask

// ----------------------------------------------------------------------------
// Antenna stream
// ----------------------------------------------------------------------------
longint unsigned ul_beats_total;

task automatic load_ul_stream(input string path, output logic ok);
  int file;
  int fields;
  logic [UlUserWidth-1:0] user;
  logic last;
  logic [AxisWidth-1:0] data;
  longint unsigned count;

  ok   = 1'b1;
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    ok = 1'b0;
    return;
  end
  count = 0;
  forever begin
    fields = $fscanf(file, "%h %h %h\n", user, last, data);
    if (fields != 3) break;
    void'(ul_source.push(data, '1, last, user));
    count++;
  end
  if (!$feof(file)) begin
    fail($sformatf("%s line %0d cannot be parsed", path, count + 1));
    ok = 1'b0;
  end
  $fclose(file);
  ul_beats_total += count;
  $display("case: %0d antenna beats", count);
endtask

// One well-framed slot of random samples: 14 symbols of NUM_ANT/16 groups of
// 3,276 beats, the slot start on the first beat
localparam int unsigned Subcarriers = 3276;
localparam int unsigned SlotSymbols = 14;

function automatic longint unsigned queue_random_slot(input logic [SlotNumWidth-1:0] slot);
  ul_user_t user;
  longint unsigned count = 0;
  for (int symbol = 0; symbol < SlotSymbols; symbol++) begin
    for (int group = 0; group < NUM_ANT / 16; group++) begin
      for (int sc = 0; sc < Subcarriers; sc++) begin
        user = '0;
        for (int lane = 0; lane < 16; lane++) user.exponent[4*lane+:4] = 4'($urandom_range(15));
        user.slot_start = symbol == 0 && group == 0 && sc == 0;
        user.slot_num   = user.slot_start ? slot : '0;
        void'(ul_source.push(random_beat(), '1, sc == Subcarriers - 1, UlUserWidth'(user)));
        count++;
      end
    end
  end
  return count;
endfunction

// Hand-made cases may list slot numbers in ul_slots.txt, one decimal number
// a line, in place of ul_stream.txt
task automatic load_ul_slots(input string path, output logic ok);
  int file;
  int slot;
  int count;
  ok   = 1'b1;
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    ok = 1'b0;
    return;
  end
  count = 0;
  while ($fscanf(file, "%d\n", slot) == 1) begin
    ul_beats_total += queue_random_slot(SlotNumWidth'(slot));
    count++;
  end
  if (!$feof(file)) begin
    fail($sformatf("%s line %0d cannot be parsed", path, count + 1));
    ok = 1'b0;
  end
  $fclose(file);
  $display("case: %0d random slots", count);
endtask

// ----------------------------------------------------------------------------
// Expected LLR blocks
// ----------------------------------------------------------------------------
typedef struct {
  int unsigned tag;
  int unsigned symbol;
  int unsigned layer;
  int unsigned pass;
  int unsigned erasure;
  int unsigned error;
  int unsigned nbytes;
  int unsigned offset;
} block_t;

block_t          expected_blocks       [$];
byte unsigned    expected_bytes        [$];
int              expected_order        [256][$];
int unsigned     expected_count        [int];
int unsigned     received_count        [int];
longint unsigned blocks_received;
longint unsigned blocks_expected;
int unsigned     llr_mismatches;

function automatic int block_key(input int unsigned tag, input int unsigned symbol,
                                 input int unsigned layer);
  return int'(tag << 8 | symbol << 4 | layer);
endfunction

function automatic int hex_digit(input byte character);
  if (character >= "0" && character <= "9") return character - "0";
  if (character >= "a" && character <= "f") return character - "a" + 10;
  return -1;
endfunction

task automatic load_expect_llr(input string path, output logic ok);
  int file;
  string line;
  string hex;
  block_t block;
  int line_number;
  int high;
  int low;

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
    if ($sscanf(line, "%d %d %d %d %d %d %d %s", block.tag, block.symbol, block.layer,
                block.pass, block.erasure, block.error, block.nbytes, hex) != 8
        || hex.len() != 2 * block.nbytes || block.tag > 255) begin
      fail($sformatf("%s line %0d cannot be parsed", path, line_number));
      ok = 1'b0;
      continue;
    end
    block.offset = expected_bytes.size();
    for (int i = 0; i < block.nbytes; i++) begin
      high = hex_digit(hex[2*i]);
      low  = hex_digit(hex[2*i+1]);
      if (high < 0 || low < 0) begin
        fail($sformatf("%s line %0d: bad hex digit", path, line_number));
        ok = 1'b0;
        break;
      end
      expected_bytes.push_back(byte'(high * 16 + low));
    end
    expected_order[block.tag].push_back(expected_blocks.size());
    expected_blocks.push_back(block);
    expected_count[block_key(block.tag, block.symbol, block.layer)]++;
  end
  $fclose(file);
  blocks_expected = expected_blocks.size();
  $display("case: %0d expected LLR blocks", blocks_expected);
endtask

// ----------------------------------------------------------------------------
// Erasure pass of a job aborted about the start of its first pass
// ----------------------------------------------------------------------------
// Each line names a tag, a pass its erasures may carry and the passes_done of
// its record for that pass. The first erasure of the tag picks the pass, and
// every later block of the tag must carry the same one.
int erasure_pass_done  [int];
int erasure_pass_tags  [int];
int erasure_pass_taken [int];

initial settings["pass_alternatives"] = 0;

function automatic int pass_key(input int unsigned tag, input int unsigned pass);
  return int'(tag << 2 | pass);
endfunction

task automatic load_pass_alternatives(input string path, output logic ok);
  int file;
  string line;
  int tag;
  int pass;
  int passes_done;
  int count;

  ok    = 1'b1;
  count = 0;
  file  = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("cannot open %s", path));
    ok = 1'b0;
    return;
  end
  while ($fgets(line, file) != 0) begin
    if (line.len() <= 1) continue;
    count++;
    if ($sscanf(line, "%d %d %d", tag, pass, passes_done) != 3 || tag < 0 || tag > 255
        || pass < 0 || pass > 3 || erasure_pass_done.exists(pass_key(tag, pass))) begin
      fail($sformatf("%s line %0d cannot be parsed", path, count));
      ok = 1'b0;
      break;
    end
    erasure_pass_done[pass_key(tag, pass)] = passes_done;
    erasure_pass_tags[tag] = 1;
  end
  $fclose(file);
  if (ok && count != setting("pass_alternatives")) begin
    fail($sformatf("%s holds %0d alternatives, expected %0d", path, count,
                   setting("pass_alternatives")));
    ok = 1'b0;
  end
endtask

// Pass that an expected erasure of the tag must carry
function automatic int unsigned erasure_pass(input int unsigned tag, input int unsigned pass,
                                             input int unsigned listed);
  if (!erasure_pass_tags.exists(tag)) return listed;
  if (erasure_pass_taken.exists(tag)) return erasure_pass_taken[tag];
  if (!erasure_pass_done.exists(pass_key(tag, pass))) return listed;
  erasure_pass_taken[tag] = pass;
  $display("case: tag %0d sends its erasures in pass %0d", tag, pass);
  return pass;
endfunction

// ----------------------------------------------------------------------------
// LLR monitor and scoreboard
// ----------------------------------------------------------------------------
byte unsigned current_bytes       [$];
logic         llr_check_enabled;
logic         tag_erased          [256];
logic         tag_input_error     [256];
int unsigned  erasures_after_abort;
int unsigned  erasures_after_framing;

initial begin
  blocks_received      = 0;
  llr_mismatches       = 0;
  erasures_after_abort = 0;
  erasures_after_framing = 0;
  foreach (tag_erased[tag]) tag_erased[tag] = 1'b0;
  foreach (tag_input_error[tag]) tag_input_error[tag] = 1'b0;
  llr_check_enabled = 1'b0;
  ul_beats_total    = 0;
end

function automatic void llr_error(input string message);
  llr_mismatches++;
  if (llr_mismatches <= ReportLimit) fail(message);
  else failures++;
endfunction

function automatic logic erasure_tail_allowed(input int unsigned tag);
  if (setting("flush_after_blocks") >= 0 || setting("flush_at_slot_start") >= 0) return 1'b1;
  if (setting("abort_in_steps") > 0) return tag == setting("abort_tag");
  if (setting("abort_after_blocks") < 0 && setting("abort_at_slot_start") < 0) return 1'b0;
  return tag == setting("abort_tag") || setting("abort_tag") == AbortAllTag;
endfunction

function automatic void check_block(input llr_user_t user);
  block_t expected;
  int key;
  int first_difference;

  key = block_key(user.tag, user.symbol, user.layer);
  blocks_received++;
  received_count[key]++;
  if (!expected_count.exists(key) || received_count[key] > expected_count[key]) begin
    llr_error($sformatf("LLR block tag %0d symbol %0d layer %0d not expected or repeated",
                        user.tag, user.symbol, user.layer));
    return;
  end
  if (expected_order[user.tag].size() == 0) begin
    llr_error($sformatf("LLR block tag %0d after the last expected one", user.tag));
    return;
  end

  expected = expected_blocks[expected_order[user.tag].pop_front()];

  // Blocks of a job whose slot had a framing error that were not in flight
  // leave as erasures with error set
  if (tag_input_error[user.tag] && (user.erasure || tag_erased[user.tag]) && !expected.erasure)
  begin
    tag_erased[user.tag] = 1'b1;
    if (user.symbol != expected.symbol || user.layer != expected.layer || !user.erasure
        || !user.error || user.pass != expected.pass || current_bytes.size() != expected.nbytes)
    begin
      llr_error($sformatf(
                "tag %0d: block symbol %0d layer %0d pass %0d erasure %0d error %0d %0d bytes after the framing error, expected an erasure with error of symbol %0d layer %0d pass %0d %0d bytes",
                user.tag, user.symbol, user.layer, user.pass, user.erasure, user.error,
                current_bytes.size(), expected.symbol, expected.layer, expected.pass,
                expected.nbytes));
    end
    erasures_after_framing++;
    return;
  end

  // Blocks of an aborted or flushed job that were not in flight leave as
  // erasures of a normal block's symbol, layer and length
  if (erasure_tail_allowed(user.tag) && (user.erasure || tag_erased[user.tag])
      && !expected.erasure) begin
    tag_erased[user.tag] = 1'b1;
    if (user.symbol != expected.symbol || user.layer != expected.layer || !user.erasure
        || user.error || current_bytes.size() != expected.nbytes) begin
      llr_error($sformatf(
                "tag %0d: block symbol %0d layer %0d erasure %0d error %0d %0d bytes after the abort, expected an erasure of symbol %0d layer %0d %0d bytes",
                user.tag, user.symbol, user.layer, user.erasure, user.error,
                current_bytes.size(), expected.symbol, expected.layer, expected.nbytes));
    end
    erasures_after_abort++;
    return;
  end

  if (user.symbol != expected.symbol || user.layer != expected.layer) begin
    llr_error($sformatf("tag %0d: block symbol %0d layer %0d, expected symbol %0d layer %0d",
                        user.tag, user.symbol, user.layer, expected.symbol, expected.layer));
    return;
  end
  if (expected.erasure) expected.pass = erasure_pass(user.tag, user.pass, expected.pass);
  if (user.pass != expected.pass || user.erasure != expected.erasure
      || user.error != expected.error) begin
    llr_error($sformatf(
              "tag %0d symbol %0d layer %0d: pass %0d erasure %0d error %0d, expected %0d %0d %0d",
              user.tag, user.symbol, user.layer, user.pass, user.erasure, user.error,
              expected.pass, expected.erasure, expected.error));
  end
  if (current_bytes.size() != expected.nbytes) begin
    llr_error($sformatf("tag %0d symbol %0d layer %0d: %0d bytes, expected %0d", user.tag,
                        user.symbol, user.layer, current_bytes.size(), expected.nbytes));
    return;
  end
  first_difference = -1;
  for (int i = 0; i < expected.nbytes; i++) begin
    if (current_bytes[i] != expected_bytes[expected.offset+i]) begin
      first_difference = i;
      break;
    end
  end
  if (first_difference >= 0) begin
    llr_error($sformatf("tag %0d symbol %0d layer %0d: LLR byte %0d is %0d, expected %0d",
                        user.tag, user.symbol, user.layer, first_difference,
                        $signed(current_bytes[first_difference]),
                        $signed(expected_bytes[expected.offset+first_difference])));
  end
endfunction

always @(posedge clk) begin
  if (rst_n && m_axis_llr_tvalid && m_axis_llr_tready) begin
    for (int i = 0; i < AxisKeepWidth; i++) begin
      if (m_axis_llr_tkeep[i]) current_bytes.push_back(m_axis_llr_tdata[8*i+:8]);
    end
    if (m_axis_llr_tlast) begin
      if (llr_check_enabled) check_block(llr_user_t'(m_axis_llr_tuser));
      else blocks_received++;
      current_bytes.delete();
    end
  end
end

function automatic void check_llr_complete();
  foreach (expected_order[tag]) begin
    if (expected_order[tag].size() != 0) begin
      block_t next = expected_blocks[expected_order[tag][0]];
      fail($sformatf("tag %0d: %0d LLR blocks missing, the first symbol %0d layer %0d", tag,
                     expected_order[tag].size(), next.symbol, next.layer));
    end
  end
  foreach (expected_count[key]) begin
    if (!received_count.exists(key) || received_count[key] != expected_count[key]) begin
      fail($sformatf("tag %0d symbol %0d layer %0d: %0d LLR sets, expected %0d", key >> 8,
                     (key >> 4) & 15, key & 15,
                     received_count.exists(key) ? received_count[key] : 0, expected_count[key]));
    end
  end
  if (current_bytes.size() != 0) fail("LLR block without TLAST at the end of the test");
endfunction

// ----------------------------------------------------------------------------
// Expected completion records
// ----------------------------------------------------------------------------
typedef logic [CplWords*32-1:0] record_t;

record_t     expected_records [$];
logic        record_matched   [$];
int unsigned records_received;
int unsigned job_layers       [int];
int          dl_job_tags      [int];

function automatic logic [31:0] record_word(input record_t record, input int unsigned word);
  return record[32*word+:32];
endfunction

function automatic int record_key(input logic [31:0] word0);
  return int'(word0[23:0]);
endfunction

task automatic load_expect_cpl(input string path, output logic ok);
  int file;
  string line;
  string rest;
  record_t record;
  logic [31:0] word;
  int line_number;
  int offset;
  int used;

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
    offset = 0;
    for (int w = 0; w < CplWords; w++) begin
      while (offset < line.len() && line[offset] == " ") offset++;
      rest = line.substr(offset, line.len() - 1);
      if ($sscanf(rest, "%h", word) != 1) begin
        fail($sformatf("%s line %0d: word %0d cannot be parsed", path, line_number, w));
        ok = 1'b0;
        break;
      end
      record[32*w+:32] = word;
      used = 0;
      while (offset + used < line.len() && line[offset+used] != " "
             && line[offset+used] != "\n") used++;
      offset += used;
    end
    expected_records.push_back(record);
    record_matched.push_back(1'b0);
    if (record[7:0] == 8'h81 && record[31:24] == 8'h03) tag_input_error[record[15:8]] = 1'b1;
  end
  $fclose(file);
  $display("case: %0d expected completion records", expected_records.size());
endtask

// Layer counts of the posted uplink jobs, for the gamma check
function automatic void read_descriptors();
  longint unsigned base = longint'(setting("ul_ring_base"));
  longint unsigned size = longint'(setting("ul_ring_size"));
  for (longint i = 0; i < setting("ul_desc_count"); i++) begin
    logic [AxiAddrWidth-1:0] addr = base + (size != 0 ? i % size : i) * DescBytes;
    logic [31:0] word0 = memory.peek_word(addr);
    logic [31:0] word2 = memory.peek_word(addr + 8);
    if (word0[7:0] == 8'h01) job_layers[record_key({word0[31:8], 8'h81})] = int'(word2[4:0]);
  end
endfunction

// ----------------------------------------------------------------------------
// Completion record check
// ----------------------------------------------------------------------------
function automatic string word_name(input int unsigned word);
  if (word == 0) return "header";
  if (word == 1) return "counts";
  if (word == 2) return "passes";
  if (word == 3) return "reserved";
  if (word < 12) return $sformatf("delta of layers %0d and %0d", 2 * (word - 4), 2 * (word - 4) + 1);
  if (word < 20) return $sformatf("kappa of layers %0d and %0d", 2 * (word - 12), 2 * (word - 12) + 1);
  if (word < 28) return $sformatf("gamma of layers %0d and %0d", 2 * (word - 20), 2 * (word - 20) + 1);
  if (word < 36) return $sformatf("sinr_log2 of layers %0d and %0d", 2 * (word - 28), 2 * (word - 28) + 1);
  return "reserved";
endfunction

int unsigned gamma_checked;

function automatic void check_gamma(input record_t record);
  logic [31:0] word0 = record_word(record, 0);
  int key = record_key(word0);
  if (word0[7:0] != 8'h81 || word0[31:24] != 8'h00 || !job_layers.exists(key)) return;
  for (int layer = 0; layer < job_layers[key] && layer < 16; layer++) begin
    int gamma = int'(record[20*32+16*layer+:16]);
    gamma_checked++;
    if (gamma > GammaOne + GammaTolerance || gamma < GammaOne - GammaTolerance) begin
      fail($sformatf("tag %0d slot %0d layer %0d: gamma 0x%04h not within 2^-10 of 1",
                     word0[15:8], word0[23:16], layer, gamma));
    end
  end
endfunction

// Failed job whose first-pass weights were not complete: passes_done as the
// model gives it, every count and figure zero
function automatic logic failed_without_weights(input record_t record, input record_t expected);
  if (record_word(record, 1) != 32'h0) return 1'b0;
  if (record_word(record, 2) != (record_word(expected, 2) & 32'h0000_ffff)) return 1'b0;
  for (int w = 3; w < CplWords; w++) if (record_word(record, w) != 32'h0) return 1'b0;
  return 1'b1;
endfunction

// passes_done of the record against the pass the erasures carried
function automatic void check_erasure_pass_record(input record_t record);
  logic [31:0] word0 = record_word(record, 0);
  int tag = int'(word0[15:8]);
  int expected;
  if (!erasure_pass_tags.exists(tag)) return;
  if (!erasure_pass_taken.exists(tag)) begin
    fail($sformatf("tag %0d slot %0d: record before any erasure of the job", tag, word0[23:16]));
    return;
  end
  expected = erasure_pass_done[pass_key(tag, erasure_pass_taken[tag])];
  if (int'(record_word(record, 2) & 32'h7) != expected)
    fail($sformatf("tag %0d slot %0d: passes_done %0d with erasures in pass %0d, expected %0d",
                   tag, word0[23:16], record_word(record, 2) & 32'h7,
                   erasure_pass_taken[tag], expected));
endfunction

// Records held back by a full completion ring
logic        cpl_released = 1'b0;
int unsigned records_before_release;

function automatic void check_record(input record_t record);
  logic [31:0] word0 = record_word(record, 0);
  int index = -1;
  records_received++;
  if (cpl_released && records_received == records_before_release + 1
      && setting("cpl_first_tag") >= 0 && word0[15:8] != 8'(setting("cpl_first_tag")))
    fail($sformatf("record of tag %0d written first after the ring was freed, expected tag %0d",
                   word0[15:8], setting("cpl_first_tag")));
  foreach (expected_records[i]) begin
    if (!record_matched[i]
        && (record_word(expected_records[i], 0) & 32'h00ff_ffff) == (word0 & 32'h00ff_ffff)) begin
      index = i;
      break;
    end
  end
  if (index < 0) begin
    fail($sformatf("completion record 0x%08h (type 0x%02h tag %0d slot %0d) not expected", word0,
                   word0[7:0], word0[15:8], word0[23:16]));
    return;
  end
  record_matched[index] = 1'b1;
  report_figures(record);
  if (word0[31:24] != record_word(expected_records[index], 0) >> 24)
    fail($sformatf("tag %0d slot %0d: status 0x%02h, expected 0x%02h", word0[15:8], word0[23:16],
                   word0[31:24], record_word(expected_records[index], 0) >> 24));
  check_erasure_pass_record(record);
  // Only records of jobs that ended OK carry figures the model predicts, and
  // those of failed jobs where the case says so
  if (word0[31:24] != 8'h00 && setting("check_failed_words") <= 0) return;
  if (!job_layers.exists(record_key(word0)) && !dl_job_tags.exists(record_key(word0))) return;
  if (alternative_given(word0)) begin
    check_alternative(record);
    return;
  end
  if (word0[31:24] != 8'h00 && failed_without_weights(record, expected_records[index])) begin
    $display("tag %0d slot %0d: failed before its first-pass weights, figures zero", word0[15:8],
             word0[23:16]);
    return;
  end
  for (int w = 1; w < CplWords; w++) begin
    logic [31:0] expected = record_word(expected_records[index], w);
    if (record_word(record, w) != expected) begin
      fail($sformatf("tag %0d slot %0d: completion word %0d (%s) is 0x%08h, expected 0x%08h",
                     word0[15:8], word0[23:16], w, word_name(w), record_word(record, w),
                     expected));
    end
  end
  check_gamma(record);
endfunction

function automatic int unsigned records_missing();
  int unsigned count = 0;
  foreach (record_matched[i]) if (!record_matched[i]) count++;
  return count;
endfunction

// ----------------------------------------------------------------------------
// Register access shared by processes
// ----------------------------------------------------------------------------
// Several processes use the one APB manager, so each transfer takes a lock.
// Taking it needs no timing control between the test and the set, so two
// processes cannot both hold it.
logic apb_busy = 1'b0;

task automatic reg_write(input logic [ApbAddrWidth-1:0] addr,
                         input logic [ApbDataWidth-1:0] data);
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  apb.write(addr, data);
  apb_busy = 1'b0;
endtask

task automatic reg_read(input logic [ApbAddrWidth-1:0] addr,
                        output logic [ApbDataWidth-1:0] data);
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  apb.read(addr, data);
  apb_busy = 1'b0;
endtask

task automatic reg_write64(input logic [ApbAddrWidth-1:0] addr, input longint value);
  reg_write(addr, value[31:0]);
  reg_write(addr + 4, value[63:32]);
endtask

// ----------------------------------------------------------------------------
// Completion collector
// ----------------------------------------------------------------------------
logic [15:0] cpl_tail;
logic        collecting;
int unsigned cpl_halts = 0;

// The write error covers one ring entry. It is lifted before the ring is
// resumed, so the held record is written again at the same HEAD.
task automatic resume_completion_ring();
  logic [ApbDataWidth-1:0] data;
  longint low = setting("write_error_low");
  longint entry;
  cpl_halts++;
  $display("case: completion ring halted at cycle %0d", cycle);
  if (low < 0 || setting("write_error_spill") > 0 || cpl_halts > 1)
    fail("completion ring halted without a planned write error");
  reg_read(RegStatus, data);
  if ((data & CplHalted) == '0) fail($sformatf("STATUS 0x%08h without CPL_HALTED", data));
  reg_read(RegErrDetail, data);
  if (data != ErrDetailWrite)
    fail($sformatf("ERR_DETAIL 0x%08h, expected 0x%08h", data, ErrDetailWrite));
  reg_read(RegErrAddrLo, data);
  if (data != 32'(low)) fail($sformatf("ERR_ADDR_LO 0x%08h, expected 0x%08h", data, 32'(low)));
  entry = (low - setting("cpl_ring_base")) / CplBytes;
  reg_read(RegCplRingHead, data);
  if (longint'(data[15:0]) != entry)
    fail($sformatf("CPL_RING_HEAD %0d while halted, expected %0d", data[15:0], entry));
  memory.set_write_error('1, '0);
  reg_write(RegIntStatus, CplRingErrMask);
endtask

// The read error covers one descriptor. It is lifted before the ring is
// resumed, so the descriptor is read again from the same HEAD.
int unsigned ul_halts = 0;

task automatic resume_job_ring();
  logic [ApbDataWidth-1:0] data;
  longint entry;
  ul_halts++;
  $display("case: uplink job ring halted at cycle %0d", cycle);
  if (setting("ul_ring_error") <= 0 || !error_range_given || ul_halts > 1)
    fail("uplink job ring halted without a planned read error");
  if ((setting("int_enable") & UlRingErrMask) != 0 && irq !== 1'b1)
    fail("irq low while UlRingErr is set and enabled");
  reg_read(RegStatus, data);
  if ((data & UlHalted) == '0) fail($sformatf("STATUS 0x%08h without UL_HALTED", data));
  reg_read(RegErrDetail, data);
  if (data != ErrDetailUlRing)
    fail($sformatf("ERR_DETAIL 0x%08h, expected 0x%08h", data, ErrDetailUlRing));
  reg_read(RegErrAddrLo, data);
  if (data != 32'(error_low))
    fail($sformatf("ERR_ADDR_LO 0x%08h, expected 0x%08h", data, 32'(error_low)));
  entry = (longint'(error_low) - setting("ul_ring_base")) / DescBytes;
  reg_read(RegUlRingHead, data);
  if (longint'(data[15:0]) != entry)
    fail($sformatf("UL_RING_HEAD %0d while halted, expected %0d", data[15:0], entry));
  memory.set_read_error('1, '0);
  reg_write(RegIntStatus, UlRingErrMask);
endtask

task automatic collect_records();
  logic tail_held = 1'b0;
  logic [ApbDataWidth-1:0] head;
  logic [ApbDataWidth-1:0] status;
  longint unsigned base = longint'(setting("cpl_ring_base"));
  longint unsigned size = longint'(setting("cpl_ring_size"));

  while (collecting) begin
    repeat (200) @(posedge clk);
    if (setting("cpl_hold") > 0 && cpl_released && tail_held) begin
      reg_write(RegCplRingTail, 32'(cpl_tail));
      tail_held = 1'b0;
    end

    // Clear the status before HEAD is read, so that a record written between
    // the two reads sets the bit again and is not lost to the W1C write
    reg_read(RegIntStatus, status);
    if ((status & CplRingErrMask) != '0) resume_completion_ring();
    if ((status & UlRingErrMask) != '0) resume_job_ring();
    if ((status & CompletionMask) == '0) begin
      reg_read(RegCplRingHead, head);
      if (head[15:0] == cpl_tail) continue;
      reg_read(RegIntStatus, status);
      if ((status & CompletionMask) == '0) fail("CPL_RING_HEAD advanced without Completion status");
    end
    reg_write(RegIntStatus, CompletionMask);
    reg_read(RegCplRingHead, head);
    while (cpl_tail != head[15:0]) begin
      record_t record;
      logic [AxiAddrWidth-1:0] addr = base + (size != 0 ? cpl_tail % size : 0) * CplBytes;
      for (int w = 0; w < CplWords; w++) record[32*w+:32] = memory.peek_word(addr + 4 * w);
      check_record(record);
      cpl_tail++;
    end
    if (setting("cpl_hold") > 0 && !cpl_released) tail_held = 1'b1;
    else reg_write(RegCplRingTail, 32'(cpl_tail));
  end
endtask

// ----------------------------------------------------------------------------
// Commands at a block count
// ----------------------------------------------------------------------------
task automatic abort_at_block();
  longint count = setting("abort_after_blocks");
  longint tag = setting("abort_tag");
  if (count < 0) return;
  while (blocks_received < count && collecting) @(posedge clk);
  if (!collecting) begin
    if (failures == 0) fail($sformatf("abort not issued, %0d blocks of %0d", blocks_received, count));
    return;
  end
  if (tag == AbortAllTag) reg_write(RegCtrl, CtrlEnable | CtrlAbortAll);
  else reg_write(RegCtrl, CtrlEnable | CtrlAbortTag | (32'(tag) << 8));
  $display("case: abort of %s after %0d blocks at cycle %0d",
           tag == AbortAllTag ? "every job" : $sformatf("tag %0d", tag), blocks_received, cycle);
endtask

task automatic flush_at_block();
  longint count = setting("flush_after_blocks");
  logic [ApbDataWidth-1:0] data;
  if (count < 0) return;
  while (blocks_received < count && collecting) @(posedge clk);
  if (!collecting) begin
    if (failures == 0) fail($sformatf("flush not issued, %0d blocks of %0d", blocks_received, count));
    return;
  end
  reg_write(RegCtrl, CtrlEnable | CtrlFlush);
  $display("case: flush after %0d blocks at cycle %0d", blocks_received, cycle);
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

// The last ul_desc_late descriptors are held back until the end of the stream.
// Ring entries that wrap onto taken ones are written just before they are
// posted.
task automatic post_descriptors(input string folder = "");
  longint after = setting("desc_after_beats");
  logic ok;
  int file;
  if (after >= 0) begin
    while (ul_source.beats_sent < after) @(posedge clk);
    file = folder != "" ? $fopen({folder, "/memory_late.txt"}, "r") : 0;
    if (file != 0) begin
      $fclose(file);
      load_memory({folder, "/memory_late.txt"}, ok);
      read_descriptors();
    end
    $display("case: descriptors posted after %0d antenna beats", ul_source.beats_sent);
  end
  reg_write(RegUlRingTail, 32'(setting("ul_desc_count") - setting("ul_desc_late")));
  if (setting("dl_desc_count") > 0)
    reg_write(RegDlRingTail, 32'(setting("dl_desc_count") - setting("dl_desc_late")));
endtask

// The ring holds cpl_hold records and CPL_RING_TAIL stays at zero, so the
// records of the last job and of the late rejections are pending together
// when the ring is freed.
localparam int unsigned HoldQuietCycles = 50_000;
localparam int unsigned HoldSettleCycles = 2_000;

task automatic post_into_full_ring();
  logic [ApbDataWidth-1:0] head;
  longint unsigned last_change = cycle;
  longint unsigned last_beats = llr_sink.beats_received;
  longint unsigned posted;
  while ((records_received < setting("cpl_hold") || blocks_received < blocks_expected)
         && cycle - last_change < HoldQuietCycles) begin
    @(posedge clk);
    if (llr_sink.beats_received != last_beats) begin
      last_change = cycle;
      last_beats  = llr_sink.beats_received;
    end
  end
  if (records_received != setting("cpl_hold"))
    fail($sformatf("%0d records in a ring of %0d held entries", records_received,
                   setting("cpl_hold")));
  reg_write(RegUlRingTail, 32'(setting("ul_desc_count")));
  posted = cycle;
  do begin
    repeat (100) @(posedge clk);
    reg_read(RegUlRingHead, head);
  end while (longint'(head[15:0]) < setting("ul_desc_count") && !apb.last_timeout
             && cycle - posted < DescriptorWaitCycles);
  if (longint'(head[15:0]) < setting("ul_desc_count"))
    fail($sformatf("UL_RING_HEAD %0d after the late descriptors", head[15:0]));
  repeat (HoldSettleCycles) @(posedge clk);
  records_before_release = records_received;
  cpl_released = 1'b1;
  $display("case: %0d late descriptors taken, completion ring freed at cycle %0d",
           setting("ul_desc_late"), cycle);
endtask

task automatic post_late_descriptors();
  longint late = setting("ul_desc_late");
  longint unsigned last_change = cycle;
  int unsigned last_records = records_received;
  if (late <= 0 || setting("desc_after_flush") > 0) return;
  if (setting("cpl_hold") > 0) begin
    post_into_full_ring();
    return;
  end
  while (records_received + late < expected_records.size()
         && cycle - last_change < longint'(setting("stall_cycles"))) begin
    @(posedge clk);
    if (records_received != last_records) begin
      last_change  = cycle;
      last_records = records_received;
    end
  end
  reg_write(RegUlRingTail, 32'(setting("ul_desc_count")));
  $display("case: %0d late descriptors posted at cycle %0d", late, cycle);
endtask

// ----------------------------------------------------------------------------
// Setup
// ----------------------------------------------------------------------------
task automatic program_engine();
  reg_write64(RegUlRingBaseLo, setting("ul_ring_base"));
  reg_write(RegUlRingSize, 32'(setting("ul_ring_size")));
  reg_write64(RegDlRingBaseLo, setting("dl_ring_base"));
  reg_write(RegDlRingSize, 32'(setting("dl_ring_size")));
  reg_write64(RegCplRingBaseLo, setting("cpl_ring_base"));
  reg_write(RegCplRingSize, 32'(setting("cpl_ring_size")));
  reg_write64(RegSpillBaseLo, setting("spill_base"));
  reg_write(RegResidBound, 32'(setting("resid_bound")));
  reg_write(RegPivotMin, 32'(setting("pivot_min")));
  reg_write(RegDlShare, 32'(setting("dl_share")));
  reg_write(RegIntEnable, 32'(setting("int_enable")));
  reg_write(RegCtrl, CtrlEnable);
endtask

function automatic void configure_models();
  memory.read_latency_min  = int'(setting("axi_latency_min"));
  memory.read_latency_max  = int'(setting("axi_latency_max"));
  memory.write_latency_min = int'(setting("axi_latency_min"));
  memory.write_latency_max = int'(setting("axi_latency_max"));
  memory.stall_percent     = int'(setting("axi_stall_percent"));
  if (error_range_given) memory.set_read_error(error_low, error_high);
  if (setting("write_error_low") >= 0)
    memory.set_write_error(setting("write_error_low"), setting("write_error_high"));
  llr_sink.stall_percent = 100 - int'(setting("llr_ready_percent"));
  ul_source.gap_percent  = int'(setting("ul_gap_percent"));
  dliq_sink.stall_percent = 100 - int'(setting("dliq_ready_percent"));
  dl_source.gap_percent   = int'(setting("dl_gap_percent"));
endfunction

// Descriptors must be queued before their slot starts, or the slot is dropped
task automatic wait_descriptors_taken(input longint posted, output logic ok);
  logic [ApbDataWidth-1:0] head;
  longint target = posted;
  longint unsigned start = cycle;
  if (target > QueueDepth) target = QueueDepth;
  do begin
    repeat (100) @(posedge clk);
    reg_read(RegUlRingHead, head);
  end while (longint'(head[15:0]) < target && !apb.last_timeout
             && cycle - start < DescriptorWaitCycles);
  $display("case: %0d descriptors taken at cycle %0d", head[15:0], cycle);
  ok = longint'(head[15:0]) >= target;
  if (!ok) fail($sformatf("UL_RING_HEAD %0d after %0d cycles, %0d descriptors posted", head[15:0],
                          DescriptorWaitCycles, target));
endtask

// The outputs of a case are complete, or nothing has moved for stall_cycles
task automatic wait_outputs();
  longint unsigned last_change = cycle;
  longint unsigned last_beats = llr_sink.beats_received;
  int unsigned     last_records = records_received;
  longint unsigned last_dliq = dliq_sink.beats_received;
  while ((blocks_received < blocks_expected || records_missing() != 0 || dliq_outstanding())
         && cycle - last_change < longint'(setting("stall_cycles"))) begin
    @(posedge clk);
    if (llr_sink.beats_received != last_beats || records_received != last_records
        || dliq_sink.beats_received != last_dliq) begin
      last_change  = cycle;
      last_beats   = llr_sink.beats_received;
      last_records = records_received;
      last_dliq    = dliq_sink.beats_received;
    end
  end
  if (blocks_received < blocks_expected || records_missing() != 0 || dliq_outstanding())
    fail($sformatf(
         "no output for %0d cycles, %0d of %0d LLR blocks, %0d records and %0d of %0d downlink antenna beats missing",
         setting("stall_cycles"), blocks_expected - blocks_received, blocks_expected,
         records_missing(), dliq_expected_count() - dliq_sink.beats_received,
         dliq_expected_count()));
endtask

// ----------------------------------------------------------------------------
// Final register checks
// ----------------------------------------------------------------------------
task automatic check_final_state();
  logic [ApbDataWidth-1:0] data;
  logic [ApbDataWidth-1:0] enable;
  longint expected;

  reg_read(RegUlRingHead, data);
  if (data[15:0] != 16'(setting("ul_desc_count")))
    fail($sformatf("UL_RING_HEAD %0d, expected %0d", data[15:0], setting("ul_desc_count")));
  reg_read(RegCplRingHead, data);
  if (data[15:0] != cpl_tail) fail($sformatf("CPL_RING_HEAD %0d after the last record", data));

  if (setting("write_error_low") >= 0 && setting("write_error_spill") <= 0 && cpl_halts != 1)
    fail($sformatf("%0d completion ring halts, expected one", cpl_halts));
  if (setting("ul_ring_error") > 0 && ul_halts != 1)
    fail($sformatf("%0d uplink job ring halts, expected one", ul_halts));

  // Error capture, released by the collector's INT_STATUS writes
  expected = setting("expect_err_detail");
  reg_read(RegErrDetail, data);
  if (expected >= 0 && (data & ErrDetailFields) != 32'(expected))
    fail($sformatf("ERR_DETAIL 0x%08h, expected fields 0x%03h", data, expected));
  expected = setting("expect_err_addr");
  reg_read(RegErrAddrLo, data);
  if (expected >= 0 && data != 32'(expected))
    fail($sformatf("ERR_ADDR_LO 0x%08h, expected 0x%08h", data, 32'(expected)));
  if (setting("flush_after_blocks") >= 0 || setting("flush_at_slot_start") >= 0) begin
    reg_read(RegIntStatus, data);
    if ((data & FlushDoneMask) == '0) fail($sformatf("INT_STATUS 0x%08h without FlushDone", data));
  end

  expected = setting("expect_drop_slots");
  reg_read(RegCntDropSlots, data);
  $display("case: CNT_DROP_SLOTS %0d", data);
  if (expected >= 0 && data != 32'(expected))
    fail($sformatf("CNT_DROP_SLOTS %0d, expected %0d", data, expected));

  expected = setting("expect_int_status");
  reg_read(RegIntStatus, data);
  reg_read(RegIntEnable, enable);
  $display("case: INT_STATUS 0x%08h", data);
  if (expected >= 0 && data != 32'(expected))
    fail($sformatf("INT_STATUS 0x%08h, expected 0x%08h", data, expected));
  repeat (2) @(posedge clk);
  if (irq !== ((data & enable) != '0)) fail($sformatf("irq %b with INT_STATUS 0x%08h and INT_ENABLE 0x%08h", irq, data, enable));
endtask

// Descriptors posted late go to the ring once their beat count has been sent
task automatic send_antenna_stream(input string folder, output logic ok);
  int file = $fopen({folder, "/ul_slots.txt"}, "r");
  if (file != 0) begin
    $fclose(file);
    load_ul_slots({folder, "/ul_slots.txt"}, ok);
  end else begin
    load_ul_stream({folder, "/ul_stream.txt"}, ok);
  end
  if (setting("desc_after_beats") >= 0) post_descriptors(folder);
  ul_source.wait_done();
  $display("case: %0d antenna beats sent by cycle %0d", ul_source.beats_sent, cycle);
endtask

// ----------------------------------------------------------------------------
// case: one case directory run end to end
// ----------------------------------------------------------------------------
task automatic test_case();
  string folder;
  logic ok;
  logic loaded;
  longint unsigned settle;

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
  if (setting("pass_alternatives") > 0) begin
    load_pass_alternatives({folder, "/expect_pass_alt.txt"}, ok);
    loaded &= ok;
  end
  load_expect_dliq({folder, "/expect_dliq.txt"}, ok);
  loaded &= ok;
  if (!loaded) return;
  read_descriptors();
  read_dl_descriptors();
  max_cycles = longint'(setting("watchdog_cycles"));
  configure_models();

  apply_reset(16);
  @(posedge clk);
  program_engine();

  // Stream after the descriptors are queued, unless they are to come late
  llr_check_enabled  = 1'b1;
  dliq_check_enabled = 1'b1;
  cpl_tail           = '0;
  collecting        = 1'b1;
  fork
    collect_records();
    abort_at_block();
    flush_at_block();
    llr_hold_at_block();
    abort_at_slot_start();
    flush_at_slot_start();
    dl_flush_at_read();
    dl_flush_at_output();
    send_downlink(folder);
    dl_abort_at_beat();
    dl_flush_at_beat();
    begin
      ok = 1'b1;
      if (setting("desc_after_beats") < 0) begin
        post_descriptors();
        wait_descriptors_taken(setting("ul_desc_count") - setting("ul_desc_late"), ok);
      end else if (setting("ul_desc_first") > 0) begin
        reg_write(RegUlRingTail, 32'(setting("ul_desc_first")));
        wait_descriptors_taken(setting("ul_desc_first"), ok);
      end
      if (ok) send_antenna_stream(folder, ok);
      if (ok) begin
        post_late_descriptors();
        wait_outputs();
        settle = longint'(setting("settle_cycles"));
        repeat (settle) @(posedge clk);
      end
      collecting = 1'b0;
    end
  join
  if (!ok) return;

  check_llr_complete();
  if (records_missing() != 0) fail($sformatf("%0d completion records missing", records_missing()));
  if (setting("stream_beats") >= 0) begin
    if (ul_beats_total != setting("stream_beats"))
      fail($sformatf("%0d antenna beats, expected %0d", ul_beats_total, setting("stream_beats")));
  end else if (ul_beats_total != setting("slots") * SlotSymbols * (NUM_ANT / 16) * Subcarriers)
    fail($sformatf("%0d antenna beats for %0d slots", ul_beats_total, setting("slots")));
  check_final_state();
  check_downlink_final();
  $display("case: %0d LLR blocks (%0d erasures after an abort, %0d after a framing error), %0d completion records, %0d gamma values checked",
           blocks_received, erasures_after_abort, erasures_after_framing, records_received,
           gamma_checked);
endtask
