// ============================================================================
// tb_ingest.sv : zm_ingest unit testbench
// ============================================================================

module tb_ingest
  import zm_pkg::*;
  import zm_ingest_pkg::*;
#(
    parameter int unsigned NUM_ANT        = 64,
    parameter int unsigned NUM_SUBCARRIER = NumSubcarrier
);

  localparam int unsigned NumGroup = NUM_ANT / AntPerBeat;
  localparam int unsigned NumPrbParam = NUM_SUBCARRIER / ScPerPrb;
  localparam int unsigned MaxRelease = 4096;

  typedef struct {
    bit                     reset;
    int unsigned            gap;
    bit                     last;
    bit                     start;
    bit [SlotNumWidth-1:0]  slot_num;
    int unsigned            mark;
    bit [GroupExpWidth-1:0] exponent;
    bit [AxisWidth-1:0]     data;
  } stream_entry_t;

  logic          clk;
  logic          rst_n = 1'b0;

  // --------------------------------------------------------------------------
  // Settings and stimulus
  // --------------------------------------------------------------------------
  int unsigned   setting       [string];
  stream_entry_t stream        [$];
  bit            answer_accept [$];
  bit            answer_buffer [$];
  int unsigned   release_after [$];
  int unsigned   release_delay [$];
  region_t       release_target[$];
  int unsigned   max_cycles;
  int unsigned   answer_wait;
  int unsigned   answer_fixed;
  int unsigned   mem_ops;
  int unsigned   mem_regions;
  int            event_file;
  int            read_file;

  function automatic int unsigned get(input string name, input int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    if (setting.exists(name)) return setting[name];
    return fallback;
  endfunction

  initial begin
    int            file;
    string         name;
    string         kind;
    int unsigned   value;
    stream_entry_t entry;
    int unsigned   accept;
    int unsigned   buffer;
    int unsigned   after;
    int unsigned   delay;
    int unsigned   symbol;

    file = $fopen("tb_config.txt", "r");
    if (file != 0) begin
      while ($fscanf(file, "%s %d", name, value) == 2) setting[name] = value;
      $fclose(file);
    end
    max_cycles   = get("max_cycles", 2000000);
    answer_wait  = get("answer_wait", 4);
    answer_fixed = get("answer_fixed", 0);
    mem_ops      = get("mem_ops", 0);
    mem_regions  = get("mem_regions", 2);

    file         = $fopen("stream.txt", "r");
    if (file == 0) $fatal(1, "stream.txt missing");
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      entry = '{default: 0};
      if (kind == "X") begin
        entry.reset = 1'b1;
      end else if ($fscanf(
              file,
              "%d %d %d %d %d %h %h",
              entry.gap,
              entry.last,
              entry.start,
              entry.slot_num,
              entry.mark,
              entry.exponent,
              entry.data
          ) != 7) begin
        $fatal(1, "stream.txt: unparsed beat %0d", stream.size());
      end
      stream.push_back(entry);
    end
    $fclose(file);

    file = $fopen("answers.txt", "r");
    if (file != 0) begin
      while ($fscanf(
          file, "%d %d", accept, buffer
      ) == 2) begin
        answer_accept.push_back(accept[0]);
        answer_buffer.push_back(buffer[0]);
      end
      $fclose(file);
    end

    file = $fopen("release.txt", "r");
    if (file != 0) begin
      while ($fscanf(
          file, "%d %d %d %d", after, delay, buffer, symbol
      ) == 4) begin
        release_after.push_back(after);
        release_delay.push_back(delay);
        release_target.push_back('{buffer: buffer[0], symbol: SymbolWidth'(symbol)});
      end
      $fclose(file);
    end

    event_file = $fopen("events.txt", "w");
    read_file  = $fopen("readback.txt", "w");
  end

  // --------------------------------------------------------------------------
  // Clock, cycle count and watchdog
  // --------------------------------------------------------------------------
  int unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  zm_stream_if #(
      .payload_t(ul_beat_t)
  ) ul (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(slot_query_t)
  ) query (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(slot_answer_t)
  ) answer (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH($bits(slot_beat_addr_t)),
      .DATA_WIDTH(AxisWidth)
  ) ant_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH($bits(slot_exp_addr_t)),
      .DATA_WIDTH(ExpWordWidth)
  ) exp_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH($bits(slot_row_addr_t)),
      .DATA_WIDTH(MfWordWidth)
  ) mf_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH($bits(slot_row_addr_t)),
      .DATA_WIDTH(MfWordWidth)
  ) mf_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH($bits(slot_row_addr_t)),
      .DATA_WIDTH(MfWordWidth)
  ) fb_mf_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH($bits(slot_row_addr_t)),
      .DATA_WIDTH(SoftWordWidth)
  ) soft_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH($bits(slot_row_addr_t)),
      .DATA_WIDTH(SoftWordWidth)
  ) soft_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic        release_valid;
  region_t     release_region;
  logic        symbol_done_valid;
  region_t     symbol_done;
  logic        slot_event_valid;
  slot_event_t slot_event;

  zm_ingest #(
      .NUM_ANT       (NUM_ANT),
      .NUM_SUBCARRIER(NUM_SUBCARRIER)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ul               (ul),
      .query            (query),
      .answer           (answer),
      .release_valid    (release_valid),
      .release_region   (release_region),
      .symbol_done_valid(symbol_done_valid),
      .symbol_done      (symbol_done),
      .slot_event_valid (slot_event_valid),
      .slot_event       (slot_event),
      .ant_rd           (ant_rd),
      .exp_rd           (exp_rd),
      .mf_wr            (mf_wr),
      .mf_rd            (mf_rd),
      .fb_mf_rd         (fb_mf_rd),
      .soft_wr          (soft_wr),
      .soft_rd          (soft_rd)
  );

  // --------------------------------------------------------------------------
  // Antenna stream source
  // --------------------------------------------------------------------------
  int unsigned beat_index = 0;
  int unsigned gap_left = 0;
  int unsigned reset_step = 0;
  bit          stream_done = 1'b0;
  int unsigned last_take = 0;
  int unsigned port_marks         [$];
  int unsigned port_stalls = 0;

  initial begin
    ul.valid = 1'b0;
    ul.last  = 1'b0;
    ul.data  = '0;
  end

  task automatic present(input int unsigned index);
    ul.valid                <= 1'b1;
    ul.last                 <= stream[index].last;
    ul.data.data            <= stream[index].data;
    ul.data.user            <= '0;
    ul.data.user.exponent   <= stream[index].exponent;
    ul.data.user.slot_start <= stream[index].start;
    ul.data.user.slot_num   <= stream[index].slot_num;
  endtask

  always @(posedge clk) begin
    if (cycle == 3) begin
      if (stream.size() != 0) gap_left = stream[0].gap;
      rst_n <= 1'b1;
    end else if (reset_step != 0) begin
      // Reset for three cycles, then offer the next beat in the first cycle after it
      reset_step = reset_step + 1;
      if (reset_step == 3) rst_n <= 1'b0;
      if (reset_step == 6) begin
        rst_n <= 1'b1;
        $fwrite(event_file, "X %0d\n", cycle + 1);
        beat_index = beat_index + 1;
        reset_step = 0;
        if (beat_index < stream.size()) present(beat_index);
      end
    end else if (rst_n && cycle > 4) begin
      if (ul.valid && ul.ready) begin
        if (stream[beat_index].mark != 0) begin
          $fwrite(event_file, "M %0d %0d\n", cycle, stream[beat_index].mark);
        end
        port_marks.push_back(stream[beat_index].mark);
        last_take  = cycle;
        beat_index = beat_index + 1;
        ul.valid <= 1'b0;
        if (beat_index < stream.size()) gap_left = stream[beat_index].gap;
      end
      if (!ul.valid || ul.ready) begin
        if (beat_index >= stream.size()) begin
          stream_done = 1'b1;
        end else if (stream[beat_index].reset) begin
          reset_step = 1;
        end else if (gap_left == 0) begin
          present(beat_index);
        end else begin
          gap_left = gap_left - 1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Port stalls and beats taken by the framer
  // --------------------------------------------------------------------------
  // Region waits are timed where the framer takes a beat, behind the input
  // FIFO. Reset empties the FIFO, so the marks it held are dropped with it.
  always @(posedge clk) begin
    if (rst_n && ul.valid && !ul.ready) port_stalls = port_stalls + 1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      port_marks.delete();
    end else if (u_dut.frame_ul.valid && u_dut.frame_ul.ready) begin
      if (port_marks.size() == 0) begin
        $display("TEST FAILED: framer took a beat the port never took at cycle %0d", cycle);
        tb_failed = 1'b1;
      end else begin
        if (port_marks[0] != 0) $fwrite(event_file, "N %0d %0d\n", cycle, port_marks[0]);
        void'(port_marks.pop_front());
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scheduler model: answers, releases and event log
  // --------------------------------------------------------------------------
  int unsigned answer_count = 0;
  int unsigned answer_timer = 0;
  bit          answer_pending = 1'b0;
  int unsigned done_count = 0;
  int unsigned release_index = 0;
  int unsigned release_timer = 0;
  bit          release_armed = 1'b0;
  bit          held                  [NumSlotBuf][NumSymbol];
  bit          tb_failed = 1'b0;

  // Mutant runs end at the first failing check
  bit          stop_on_fail;

  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(tb_failed) begin
    if (stop_on_fail && tb_failed) begin
      $display("TEST FAILED stopped at the first failing check");
      $finish;
    end
  end

  initial begin
    query.ready = 1'b0;
    answer.valid = 1'b0;
    answer.last = 1'b1;
    answer.data = '0;
    release_valid = 1'b0;
    release_region = '0;
    foreach (held[b, s]) held[b][s] = 1'b0;
  end

  always @(posedge clk) begin
    release_valid <= 1'b0;
    if (!rst_n) begin
      answer_pending = 1'b0;
      answer.valid <= 1'b0;
      query.ready  <= 1'b0;
      foreach (held[b, s]) held[b][s] = 1'b0;
    end else begin
      query.ready <= !answer_pending;
      if (query.valid && query.ready) begin
        $fwrite(event_file, "Q %0d %0d\n", cycle, query.data.slot_num);
        answer_pending = 1'b1;
        answer_timer   = answer_fixed != 0 ? answer_wait : $urandom_range(answer_wait, 0);
        query.ready <= 1'b0;
      end else if (answer.valid && answer.ready) begin
        answer.valid <= 1'b0;
        answer_pending = 1'b0;
      end else if (answer_pending && !answer.valid) begin
        if (answer_timer == 0) begin
          if (answer_count >= answer_accept.size()) begin
            $display("TEST FAILED: more queries than answers");
            tb_failed = 1'b1;
          end else begin
            answer.valid       <= 1'b1;
            answer.data.accept <= answer_accept[answer_count];
            answer.data.buffer <= answer_buffer[answer_count];
            answer_count = answer_count + 1;
          end
        end else begin
          answer_timer = answer_timer - 1;
        end
      end

      if (slot_event_valid) begin
        $fwrite(event_file, "E %0d %0d %0d %0d\n", cycle, slot_event.kind, slot_event.buffer,
                slot_event.slot_num);
      end
      if (symbol_done_valid) begin
        $fwrite(event_file, "D %0d %0d %0d\n", cycle, symbol_done.buffer, symbol_done.symbol);
        held[symbol_done.buffer][symbol_done.symbol] = 1'b1;
        done_count = done_count + 1;
      end

      if (release_index < release_after.size()) begin
        if (!release_armed && done_count >= release_after[release_index]) begin
          release_armed = 1'b1;
          release_timer = release_delay[release_index];
        end
        if (release_armed) begin
          if (release_timer == 0) begin
            release_valid  <= 1'b1;
            release_region <= release_target[release_index];
            held[release_target[release_index].buffer][release_target[release_index].symbol] = 1'b0;
            $fwrite(event_file, "R %0d %0d %0d\n", cycle + 1, release_target[release_index].buffer,
                    release_target[release_index].symbol);
            release_index = release_index + 1;
            release_armed = 1'b0;
          end else begin
            release_timer = release_timer - 1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Matched-filter and soft-symbol ports with their own scoreboard
  // --------------------------------------------------------------------------
  bit             [  MfWordWidth-1:0] mf_image             [int];
  bit             [SoftWordWidth-1:0] soft_image           [int];
  bit             [  MfWordWidth-1:0] mf_expect            [$];
  bit             [SoftWordWidth-1:0] soft_expect          [$];
  int unsigned                        mf_keys              [$];
  int unsigned                        soft_keys            [$];
  int unsigned                        ops_done = 0;
  int unsigned                        mem_checks = 0;
  bit                                 mem_running = 1'b0;
  bit                                 mem_final = 1'b0;
  int unsigned                        mf_final_index = 0;
  int unsigned                        soft_final_index = 0;
  int unsigned                        fb_final_index = 0;
  int unsigned                        fb_checks = 0;
  int unsigned                        fb_waits = 0;
  int unsigned                        fb_follows = 0;
  int unsigned                        soft_follows = 0;
  bit             [  MfWordWidth-1:0] fb_expect            [$];
  bit                                 mf_written = 1'b0;
  bit                                 soft_written = 1'b0;
  slot_row_addr_t                     mf_written_addr;
  slot_row_addr_t                     soft_written_addr;

  function automatic slot_row_addr_t random_row();
    slot_row_addr_t addr;
    int unsigned region;
    region          = $urandom_range(mem_regions - 1, 0);
    addr.buffer     = region >= NumSymbol;
    addr.symbol     = SymbolWidth'(region % NumSymbol);
    addr.subcarrier = ScWidth'($urandom_range(NUM_SUBCARRIER - 1, 0));
    return addr;
  endfunction

  function automatic bit [MfWordWidth-1:0] random_word();
    bit [MfWordWidth-1:0] word;
    for (int i = 0; i < MfWordWidth; i += 8) word[i+:8] = 8'($urandom());
    return word;
  endfunction

  initial begin
    mf_wr.req      = 1'b0;
    mf_wr.write    = 1'b1;
    mf_wr.addr     = '0;
    mf_wr.wdata    = '0;
    mf_rd.req      = 1'b0;
    mf_rd.write    = 1'b0;
    mf_rd.addr     = '0;
    mf_rd.wdata    = '0;
    soft_wr.req    = 1'b0;
    soft_wr.write  = 1'b1;
    soft_wr.addr   = '0;
    soft_wr.wdata  = '0;
    soft_rd.req    = 1'b0;
    soft_rd.write  = 1'b0;
    soft_rd.addr   = '0;
    soft_rd.wdata  = '0;
    fb_mf_rd.req   = 1'b0;
    fb_mf_rd.write = 1'b0;
    fb_mf_rd.addr  = '0;
    fb_mf_rd.wdata = '0;
  end

  always @(posedge clk) begin
    if (rst_n && mem_running) begin
      if (mf_wr.req && mf_wr.gnt) begin
        if (!mf_image.exists(int'(mf_wr.addr))) mf_keys.push_back(int'(mf_wr.addr));
        mf_image[int'(mf_wr.addr)] = mf_wr.wdata;
      end
      if (soft_wr.req && soft_wr.gnt) begin
        if (!soft_image.exists(int'(soft_wr.addr))) soft_keys.push_back(int'(soft_wr.addr));
        soft_image[int'(soft_wr.addr)] = soft_wr.wdata;
      end
      if (mf_rd.req && mf_rd.gnt) mf_expect.push_back(mf_image[int'(mf_rd.addr)]);
      if (soft_rd.req && soft_rd.gnt) soft_expect.push_back(soft_image[int'(soft_rd.addr)]);
      if (fb_mf_rd.req && fb_mf_rd.gnt) fb_expect.push_back(mf_image[int'(fb_mf_rd.addr)]);
      if (fb_mf_rd.req && !fb_mf_rd.gnt) fb_waits = fb_waits + 1;
      if (fb_mf_rd.req && fb_mf_rd.gnt && mf_written && fb_mf_rd.addr == mf_written_addr) begin
        fb_follows = fb_follows + 1;
      end
      if (soft_rd.req && soft_rd.gnt && soft_written && soft_rd.addr == soft_written_addr) begin
        soft_follows = soft_follows + 1;
      end
      mf_written        = mf_wr.req && mf_wr.gnt;
      mf_written_addr   = mf_wr.addr;
      soft_written      = soft_wr.req && soft_wr.gnt;
      soft_written_addr = soft_wr.addr;

      if (mf_rd.rvalid) begin
        if (mf_expect.size() == 0 || mf_rd.rdata !== mf_expect[0]) begin
          $display("TEST FAILED: mf read data differs at cycle %0d", cycle);
          tb_failed = 1'b1;
        end
        if (mf_expect.size() != 0) void'(mf_expect.pop_front());
        mem_checks = mem_checks + 1;
      end
      if (soft_rd.rvalid) begin
        if (soft_expect.size() == 0 || soft_rd.rdata !== soft_expect[0]) begin
          $display("TEST FAILED: soft-symbol read data differs at cycle %0d", cycle);
          tb_failed = 1'b1;
        end
        if (soft_expect.size() != 0) void'(soft_expect.pop_front());
        mem_checks = mem_checks + 1;
      end
      if (fb_mf_rd.rvalid) begin
        if (fb_expect.size() == 0 || fb_mf_rd.rdata !== fb_expect[0]) begin
          $display("TEST FAILED: feedback mf read data differs at cycle %0d", cycle);
          tb_failed = 1'b1;
        end
        if (fb_expect.size() != 0) void'(fb_expect.pop_front());
        mem_checks = mem_checks + 1;
        fb_checks  = fb_checks + 1;
      end

      // New requests where the last one was granted or none was made
      if (!mf_wr.req || mf_wr.gnt) begin
        mf_wr.req <= 1'b0;
        if (!mem_final && ops_done < mem_ops && $urandom_range(99, 0) < 40) begin
          slot_row_addr_t addr;
          addr = random_row();
          mf_wr.req   <= 1'b1;
          mf_wr.addr  <= addr;
          mf_wr.wdata <= random_word();
          ops_done = ops_done + 1;
        end
      end
      if (!soft_wr.req || soft_wr.gnt) begin
        soft_wr.req <= 1'b0;
        if (!mem_final && ops_done < mem_ops && $urandom_range(99, 0) < 40) begin
          slot_row_addr_t addr;
          addr = random_row();
          soft_wr.req   <= 1'b1;
          soft_wr.addr  <= addr;
          soft_wr.wdata <= SoftWordWidth'(random_word());
          ops_done = ops_done + 1;
        end
      end
      if (!mf_rd.req || mf_rd.gnt) begin
        mf_rd.req <= 1'b0;
        if (mem_final) begin
          if (mf_final_index < mf_keys.size()) begin
            mf_rd.req  <= 1'b1;
            mf_rd.addr <= $bits(slot_row_addr_t)'(mf_keys[mf_final_index]);
            mf_final_index = mf_final_index + 1;
          end
        end else if (mf_keys.size() != 0 && $urandom_range(99, 0) < 50) begin
          mf_rd.req  <= 1'b1;
          mf_rd.addr <= $bits(slot_row_addr_t)'(mf_keys[$urandom_range(mf_keys.size()-1, 0)]);
        end
      end
      if (!fb_mf_rd.req || fb_mf_rd.gnt) begin
        fb_mf_rd.req <= 1'b0;
        if (mem_final) begin
          if (fb_final_index < mf_keys.size()) begin
            fb_mf_rd.req  <= 1'b1;
            fb_mf_rd.addr <= $bits(slot_row_addr_t)'(mf_keys[fb_final_index]);
            fb_final_index = fb_final_index + 1;
          end
        end else if (mf_written && $urandom_range(1, 0) == 0) begin
          fb_mf_rd.req  <= 1'b1;
          fb_mf_rd.addr <= mf_written_addr;
        end else if (mf_keys.size() != 0 && $urandom_range(99, 0) < 50) begin
          fb_mf_rd.req  <= 1'b1;
          fb_mf_rd.addr <= $bits(slot_row_addr_t)'(mf_keys[$urandom_range(mf_keys.size()-1, 0)]);
        end
      end
      if (!soft_rd.req || soft_rd.gnt) begin
        soft_rd.req <= 1'b0;
        if (mem_final) begin
          if (soft_final_index < soft_keys.size()) begin
            soft_rd.req  <= 1'b1;
            soft_rd.addr <= $bits(slot_row_addr_t)'(soft_keys[soft_final_index]);
            soft_final_index = soft_final_index + 1;
          end
        end else if (soft_written && $urandom_range(1, 0) == 0) begin
          // Row written in this cycle, read in the next
          soft_rd.req  <= 1'b1;
          soft_rd.addr <= soft_written_addr;
        end else if (soft_keys.size() != 0 && $urandom_range(99, 0) < 50) begin
          soft_rd.req <= 1'b1;
          soft_rd.addr <= $bits(slot_row_addr_t)'(soft_keys[$urandom_range(soft_keys.size()-1, 0)]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read back every held region through the antenna and exponent ports
  // --------------------------------------------------------------------------
  slot_beat_addr_t ant_pending[$];
  slot_exp_addr_t  exp_pending[$];

  initial begin
    ant_rd.req   = 1'b0;
    ant_rd.write = 1'b0;
    ant_rd.addr  = '0;
    ant_rd.wdata = '0;
    exp_rd.req   = 1'b0;
    exp_rd.write = 1'b0;
    exp_rd.addr  = '0;
    exp_rd.wdata = '0;
  end

  always @(posedge clk) begin
    if (ant_rd.req && ant_rd.gnt) ant_pending.push_back(ant_rd.addr);
    if (exp_rd.req && exp_rd.gnt) exp_pending.push_back(exp_rd.addr);
    if (ant_rd.rvalid) begin
      slot_beat_addr_t addr;
      addr = ant_pending.pop_front();
      $fwrite(read_file, "A %0d %0d %0d %0d %h\n", addr.buffer, addr.symbol, addr.subcarrier,
              addr.group, ant_rd.rdata);
    end
    if (exp_rd.rvalid) begin
      slot_exp_addr_t addr;
      addr = exp_pending.pop_front();
      $fwrite(read_file, "P %0d %0d %0d %h\n", addr.buffer, addr.symbol, addr.prb, exp_rd.rdata);
    end
  end

  int unsigned readback_regions    [$];
  int unsigned ant_next = 0;
  int unsigned exp_next = 0;
  bit          readback_run = 1'b0;

  function automatic slot_beat_addr_t ant_address(input int unsigned index);
    slot_beat_addr_t addr;
    int unsigned region;
    region          = readback_regions[index/(NUM_SUBCARRIER*NumGroup)];
    addr.buffer     = region >= NumSymbol;
    addr.symbol     = SymbolWidth'(region % NumSymbol);
    addr.subcarrier = ScWidth'((index / NumGroup) % NUM_SUBCARRIER);
    addr.group      = SampleGroupWidth'(index % NumGroup);
    return addr;
  endfunction

  function automatic slot_exp_addr_t exp_address(input int unsigned index);
    slot_exp_addr_t addr;
    int unsigned region;
    region      = readback_regions[index/NumPrbParam];
    addr.buffer = region >= NumSymbol;
    addr.symbol = SymbolWidth'(region % NumSymbol);
    addr.prb    = PrbWidth'(index % NumPrbParam);
    return addr;
  endfunction

  // Random idle cycles on both ports
  always @(posedge clk) begin
    if (readback_run) begin
      if (!ant_rd.req || ant_rd.gnt) begin
        ant_rd.req <= 1'b0;
        if (ant_next < readback_regions.size() * NUM_SUBCARRIER * NumGroup && $urandom_range(
                9, 0
            ) != 0) begin
          ant_rd.req  <= 1'b1;
          ant_rd.addr <= ant_address(ant_next);
          ant_next = ant_next + 1;
        end
      end
      if (!exp_rd.req || exp_rd.gnt) begin
        exp_rd.req <= 1'b0;
        if (exp_next < readback_regions.size() * NumPrbParam && $urandom_range(3, 0) == 0) begin
          exp_rd.req  <= 1'b1;
          exp_rd.addr <= exp_address(exp_next);
          exp_next = exp_next + 1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  initial begin
    wait (rst_n === 1'b1);
    if (mem_ops != 0) mem_running = 1'b1;
    wait (stream_done && cycle > last_take + 50 && release_index >= release_after.size());
    wait (ops_done >= mem_ops);
    repeat (20) @(posedge clk);

    mem_final = 1'b1;
    wait (mf_final_index >= mf_keys.size() && soft_final_index >= soft_keys.size() &&
          fb_final_index >= mf_keys.size());
    repeat (10) @(posedge clk);
    mem_running = 1'b0;

    for (int b = 0; b < NumSlotBuf; b++) begin
      for (int s = 0; s < NumSymbol; s++) begin
        if (held[b][s]) begin
          readback_regions.push_back(b * NumSymbol + s);
          $fwrite(read_file, "H %0d %0d\n", b, s);
        end
      end
    end
    readback_run = 1'b1;
    wait (ant_next >= readback_regions.size() * NUM_SUBCARRIER * NumGroup &&
          exp_next >= readback_regions.size() * NumPrbParam);
    repeat (2) @(posedge clk);
    wait (!ant_rd.req && !exp_rd.req && ant_pending.size() == 0 && exp_pending.size() == 0);
    repeat (10) @(posedge clk);

    if (answer_count != answer_accept.size()) begin
      $display("TEST FAILED: %0d answers used of %0d", answer_count, answer_accept.size());
      tb_failed = 1'b1;
    end
    if (mf_expect.size() != 0 || soft_expect.size() != 0 || fb_expect.size() != 0) begin
      $display("TEST FAILED: reads without data");
      tb_failed = 1'b1;
    end
    if (mem_ops != 0 && mem_checks == 0) begin
      $display("TEST FAILED: no mf or soft-symbol read was checked");
      tb_failed = 1'b1;
    end
    if (mem_ops != 0 && (fb_checks == 0 || fb_follows == 0 || soft_follows == 0)) begin
      $display("TEST FAILED: %0d feedback mf reads, %0d mf and %0d soft reads right after a write",
               fb_checks, fb_follows, soft_follows);
      tb_failed = 1'b1;
    end
    if (mem_ops != 0 && mem_regions <= 3 && fb_waits == 0) begin
      $display("TEST FAILED: no feedback mf read waited for a first-pass access");
      tb_failed = 1'b1;
    end
    $display(
        "tb_ingest: %0d feedback mf reads checked, %0d waits, %0d mf and %0d soft reads of the row written the cycle before",
        fb_checks, fb_waits, fb_follows, soft_follows);
    $fwrite(event_file, "S %0d\n", port_stalls);
    $fwrite(event_file, "F %0d %0d\n", cycle, mem_checks);
    $fclose(event_file);
    $fclose(read_file);
    $display("tb_ingest: %0d beats, %0d symbols done, %0d mf and soft reads checked", beat_index,
             done_count, mem_checks);
    if (!tb_failed) $display("TEST PASSED");
    $finish;
  end

endmodule
