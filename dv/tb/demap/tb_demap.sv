// ============================================================================
// tb_demap.sv : zm_demap testbench with vector files and dumps
// ============================================================================

`timescale 1ns / 1ps

module tb_demap;

  import zm_pkg::*;
  import zm_demap_pkg::*;

  localparam int unsigned FieldsPerBeat = 26;
  localparam time Period = 10ns;
  localparam time SampleDelay = 4ns;

  typedef struct {
    int        gap;
    int        cmd;
    logic      last;
    sym_beat_t data;
  } beat_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  zm_stream_if #(
      .payload_t(sym_beat_t)
  ) first_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(sym_beat_t)
  ) feedback_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(llr_beat_t)
  ) llr_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(soft_beat_t)
  ) soft_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(delta_rec_t)
  ) delta_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_demap u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_in   (first_if),
      .feedback_in(feedback_if),
      .llr_out    (llr_if),
      .soft_out   (soft_if),
      .delta_out  (delta_if)
  );

  logic      in_valid[2];
  logic      in_last [2];
  sym_beat_t in_data [2];
  logic      in_ready[2];

  assign first_if.valid    = in_valid[0];
  assign first_if.last     = in_last[0];
  assign first_if.data     = in_data[0];
  assign feedback_if.valid = in_valid[1];
  assign feedback_if.last  = in_last[1];
  assign feedback_if.data  = in_data[1];
  assign in_ready[0]       = first_if.ready;
  assign in_ready[1]       = feedback_if.ready;

  // --------------------------------------------------------------------------
  // Vector files
  // --------------------------------------------------------------------------
  beat_t beats [2][$];
  int    key_lane [int];
  int    expect_llr_blocks;
  int    expect_soft_beats;
  int    expect_delta;
  int    errors;

  // Mutant runs end at the first failing check
  bit stop_on_fail;

  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(errors) begin
    if (stop_on_fail && errors != 0) begin
      $display("TEST FAILED stopped at the first failing check");
      $finish;
    end
  end

  function automatic modulation_e to_modulation(int qm);
    case (qm)
      4:       return MOD_QAM16;
      6:       return MOD_QAM64;
      8:       return MOD_QAM256;
      default: return MOD_QPSK;
    endcase
  endfunction

  function automatic int block_key(logic [7:0] tag, logic [3:0] symbol, logic [3:0] layer,
                                   logic [1:0] pass);
    return int'({tag, symbol, layer, pass});
  endfunction

  task automatic load(int lane);
    int    fd;
    int    count;
    int    value [FieldsPerBeat];
    int    in_block;
    beat_t beat;
    string name;
    name = $sformatf("lane%0d.txt", lane);
    fd   = $fopen(name, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", name);
      $finish;
    end
    in_block = 0;
    while (!$feof(
        fd
    )) begin
      count = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          value[6],
          value[7],
          value[8],
          value[9],
          value[10],
          value[11],
          value[12],
          value[13],
          value[14],
          value[15],
          value[16],
          value[17],
          value[18],
          value[19],
          value[20],
          value[21],
          value[22],
          value[23],
          value[24],
          value[25]
      );
      if (count <= 0) break;
      if (count != FieldsPerBeat) begin
        $display("TEST FAILED: %s line %0d has %0d fields", name, beats[lane].size() + 1, count);
        $finish;
      end
      beat.gap                   = value[0];
      beat.cmd                   = value[1];
      beat.data.block.tag        = 8'(value[2]);
      beat.data.block.symbol     = 4'(value[3]);
      beat.data.block.layer      = 4'(value[4]);
      beat.data.block.pass       = 2'(value[5]);
      beat.data.block.final_pass = 1'(value[6]);
      beat.data.block.erasure    = 1'(value[7]);
      beat.data.block.modulation = to_modulation(value[8]);
      beat.data.block.prb_count  = 9'(value[9]);
      for (int k = 0; k < DftLanes; k++) begin
        beat.data.sample[k].re   = 16'(value[10+4*k]);
        beat.data.sample[k].im   = 16'(value[11+4*k]);
        beat.data.weight[k].exp  = 8'(value[12+4*k]);
        beat.data.weight[k].mant = 16'(value[13+4*k]);
      end
      in_block++;
      beat.last = (in_block == 3 * value[9]);
      if (beat.last || beat.cmd != 0) begin
        in_block = 0;
      end
      beats[lane].push_back(beat);
      key_lane[block_key(beat.data.block.tag, beat.data.block.symbol, beat.data.block.layer,
                         beat.data.block.pass)] = lane;
    end
    $fclose(fd);
  endtask

  // Only blocks after the last reset command produce checked output
  task automatic count_expected();
    expect_llr_blocks = 0;
    expect_soft_beats = 0;
    expect_delta      = 0;
    for (int lane = 0; lane < 2; lane++) begin
      int start;
      start = 0;
      foreach (beats[lane][index]) begin
        if (beats[lane][index].cmd != 0) start = index + 1;
      end
      for (int index = start; index < beats[lane].size(); index++) begin
        if (beats[lane][index].data.block.final_pass) begin
          if (beats[lane][index].last) expect_llr_blocks++;
        end else begin
          expect_soft_beats++;
          if (beats[lane][index].last) expect_delta++;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset control
  // --------------------------------------------------------------------------
  int epoch;
  logic reached[2];
  bit reset_wanted;

  initial begin
    rst_n      = 1'b0;
    epoch      = 0;
    reached[0] = 1'b0;
    reached[1] = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  end

  always begin
    wait (reset_wanted && reached[0] && reached[1]);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    reached[0] = 1'b0;
    reached[1] = 1'b0;
    rst_n      = 1'b1;
    epoch++;
  end

  // --------------------------------------------------------------------------
  // Lane drivers
  // --------------------------------------------------------------------------
  int stall_cycles[2];
  bit lane_done   [2];

  task automatic drive(int lane);
    bit after_reset;
    after_reset = 0;
    for (int index = 0; index < beats[lane].size(); index++) begin
      beat_t beat;
      beat = beats[lane][index];
      if (!after_reset) begin
        repeat (beat.gap) begin
          @(negedge clk);
          in_valid[lane] = 1'b0;
        end
        @(negedge clk);
      end
      in_valid[lane] = 1'b1;
      in_last[lane]  = beat.last;
      in_data[lane]  = beat.data;
      #(SampleDelay);
      if (after_reset && !in_ready[lane]) begin
        $display("TEST FAILED: lane %0d not ready in the first cycle after reset", lane);
        errors++;
      end
      after_reset = 0;
      while (!in_ready[lane]) begin
        stall_cycles[lane]++;
        @(negedge clk);
        #(SampleDelay);
      end
      if (beat.cmd != 0) begin
        int old_epoch;
        old_epoch = epoch;
        @(negedge clk);
        in_valid[lane] = 1'b0;
        reached[lane]  = 1'b1;
        wait (epoch != old_epoch);
        after_reset = 1;
      end
    end
    @(negedge clk);
    in_valid[lane]  = 1'b0;
    lane_done[lane] = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Output monitors
  // --------------------------------------------------------------------------
  int ready_pct;
  int llr_blocks;
  int soft_beats;
  int delta_records;
  int llr_fd;
  int soft_fd;
  int delta_fd;
  int cycles;
  int wait_run;
  int idle_violations;
  int max_wait_run;

  always begin
    @(negedge clk);
    llr_if.ready   = ($urandom_range(99) < ready_pct);
    soft_if.ready  = ($urandom_range(99) < ready_pct);
    delta_if.ready = 1'b1;
    #(SampleDelay);
    cycles++;
    if (rst_n && llr_if.valid && llr_if.ready) begin
      string line;
      line = $sformatf(
          "%0d %0d %0d %0d %0d %0d %0d %0d %0d",
          epoch,
          llr_if.data.user.tag,
          llr_if.data.user.symbol,
          llr_if.data.user.layer,
          llr_if.data.user.pass,
          llr_if.data.user.erasure,
          llr_if.data.user.error,
          llr_if.last,
          $countones(
              llr_if.data.keep
          )
      );
      for (int k = 0; k < LlrPerBeat; k++) begin
        byte code;
        code = llr_if.data.llr[8*k+:8];
        line = {line, $sformatf(" %0d", code)};
      end
      $fdisplay(llr_fd, "%s", line);
      if (llr_if.last && epoch == final_epoch) llr_blocks++;
    end
    if (rst_n && soft_if.valid && soft_if.ready) begin
      string line;
      int key;
      key = block_key(
        soft_if.data.block.tag,
        soft_if.data.block.symbol,
        soft_if.data.block.layer,
        soft_if.data.block.pass
      );
      line = $sformatf(
          "%0d %0d %0d %0d %0d %0d %0d",
          epoch,
          key_lane.exists(
            key
          ) ? key_lane[key] : -1,
          soft_if.data.block.tag,
          soft_if.data.block.symbol,
          soft_if.data.block.layer,
          soft_if.data.block.pass,
          soft_if.last
      );
      for (int k = 0; k < DftLanes; k++) begin
        shortint re;
        shortint im;
        int      variance;
        re       = soft_if.data.mean[k].re;
        im       = soft_if.data.mean[k].im;
        variance = int'(soft_if.data.variance[k]);
        line     = {line, $sformatf(" %0d %0d %0d", re, im, variance)};
      end
      $fdisplay(soft_fd, "%s", line);
      if (epoch == final_epoch) soft_beats++;
    end
    if (rst_n && delta_if.valid && delta_if.ready) begin
      byte exponent;
      exponent = delta_if.data.delta.exp;
      $fdisplay(delta_fd, "%0d %0d %0d %0d %0d %0d %0d", epoch, delta_if.data.tag,
                delta_if.data.symbol, delta_if.data.layer, delta_if.data.pass, exponent,
                delta_if.data.delta.mant);
      if (epoch == final_epoch) delta_records++;
    end

    // A complete block must reach the output within the read latency
    if (rst_n && llr_if.ready && !llr_if.valid && (u_dut.u_out.avail != '0)) begin
      wait_run++;
    end else begin
      wait_run = 0;
    end
    if (wait_run > max_wait_run) max_wait_run = wait_run;
    if (wait_run == 4) idle_violations++;
  end

  int final_epoch;

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  int max_cycles;
  int max_stall;

  initial begin
    errors          = 0;
    cycles          = 0;
    llr_blocks      = 0;
    soft_beats      = 0;
    delta_records   = 0;
    wait_run        = 0;
    max_wait_run    = 0;
    idle_violations = 0;
    reset_wanted    = 0;
    final_epoch     = 0;
    for (int lane = 0; lane < 2; lane++) begin
      in_valid[lane]     = 1'b0;
      in_last[lane]      = 1'b0;
      stall_cycles[lane] = 0;
      lane_done[lane]    = 0;
    end
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("max_stall=%d", max_stall)) max_stall = -1;
    load(0);
    load(1);
    count_expected();
    foreach (beats[lane, index]) begin
      if (beats[lane][index].cmd != 0) begin
        reset_wanted = 1;
        final_epoch  = 1;
      end
    end
    llr_fd   = $fopen("llr.txt", "w");
    soft_fd  = $fopen("soft.txt", "w");
    delta_fd = $fopen("delta.txt", "w");
    wait (rst_n);
    fork
      drive(0);
      drive(1);
    join_none
  end

  // Cycle watchdog and completion
  always @(posedge clk) begin
    if (cycles > max_cycles) begin
      $display("TEST FAILED: watchdog after %0d cycles (llr %0d/%0d, soft %0d/%0d, delta %0d/%0d)",
               cycles, llr_blocks, expect_llr_blocks, soft_beats, expect_soft_beats, delta_records,
               expect_delta);
      $finish;
    end
  end

  initial begin
    wait (lane_done[0] && lane_done[1] && llr_blocks >= expect_llr_blocks &&
          soft_beats >= expect_soft_beats && delta_records >= expect_delta);
    repeat (200) @(negedge clk);
    $fclose(llr_fd);
    $fclose(soft_fd);
    $fclose(delta_fd);
    $display("demap: cycles %0d, llr blocks %0d, soft beats %0d, delta records %0d", cycles,
             llr_blocks, soft_beats, delta_records);
    $display("demap: lane stall cycles %0d %0d, longest output wait %0d", stall_cycles[0],
             stall_cycles[1], max_wait_run);
    if (llr_blocks != expect_llr_blocks || soft_beats != expect_soft_beats ||
        delta_records != expect_delta) begin
      $display("TEST FAILED: output count mismatch (llr %0d/%0d, soft %0d/%0d, delta %0d/%0d)",
               llr_blocks, expect_llr_blocks, soft_beats, expect_soft_beats, delta_records,
               expect_delta);
      errors++;
    end
    if (idle_violations != 0) begin
      $display("TEST FAILED: output idle for more than 3 cycles while a block waited (%0d times)",
               idle_violations);
      errors++;
    end
    if (max_stall >= 0 && (stall_cycles[0] + stall_cycles[1]) > max_stall) begin
      $display("TEST FAILED: %0d input stall cycles, at most %0d allowed",
               stall_cycles[0] + stall_cycles[1], max_stall);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
