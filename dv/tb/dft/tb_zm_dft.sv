// ============================================================================
// tb_zm_dft.sv : zm_dft testbench
// ============================================================================

module tb_zm_dft;

  import zm_pkg::*;

  localparam int unsigned ResetCycles = 20;

  logic clk;
  logic rst_n;

  zm_stream_if #(
      .payload_t(dft_beat_t)
  ) in_stream (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_stream_if #(
      .payload_t(dft_beat_t)
  ) out_stream (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_dft u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_stream (in_stream.sink),
      .out_stream(out_stream.source)
  );

  initial clk = 1'b0;
  always #1ns clk = !clk;

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  logic               beat_inverse  [$];
  logic        [32:0] beat_block    [$];
  logic               beat_last     [$];
  logic        [31:0] beat_sample   [$] [4];

  int unsigned        gap_percent;
  int unsigned        stall_percent;
  int unsigned        reset_beat;
  int unsigned        resume_beat;
  int unsigned        watchdog;
  int unsigned        max_stall;
  int unsigned        min_output_rate;
  bit                 reset_test;

  // Mutant runs end at the first failing check
  bit                 stop_on_fail;

  initial stop_on_fail = $test$plusargs("stop_on_fail");

  task automatic load_stimulus();
    int          file;
    int          fields;
    logic        inverse;
    logic [32:0] block;
    logic        last;
    logic [31:0] sample  [4];
    file = $fopen("dft_in.hex", "r");
    if (file == 0) begin
      $display("TEST FAILED: cannot open dft_in.hex");
      $finish;
    end
    while (!$feof(
        file
    )) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h\n",
          inverse,
          block,
          last,
          sample[0],
          sample[1],
          sample[2],
          sample[3]
      );
      if (fields == 7) begin
        beat_inverse.push_back(inverse);
        beat_block.push_back(block);
        beat_last.push_back(last);
        beat_sample.push_back(sample);
      end else if (fields > 0) begin
        $display("TEST FAILED: unparsed line in dft_in.hex");
        $finish;
      end
    end
    $fclose(file);
  endtask

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  longint unsigned cycle;
  longint unsigned first_accept_cycle;
  longint unsigned last_accept_cycle;
  longint unsigned first_output_cycle;
  longint unsigned last_output_cycle;
  longint unsigned stall_cycles;
  int unsigned     next_beat;
  int unsigned     accepted_beats;
  int unsigned     output_beats;
  int unsigned     expected_beats;
  int unsigned     output_blocks;
  bit              recording;
  bit              seen_first_output;
  longint unsigned last_in_cycle      [$];
  longint unsigned block_first_out;
  int              out_file;
  int              timing_file;

  always_ff @(posedge clk) cycle <= cycle + 1;

  // Input driver, valid stays high until the beat is taken
  bit driving;
  bit resume_pending;
  bit after_reset_q;
  bit held;
  bit offer;

  always @(posedge clk) begin
    after_reset_q <= !rst_n;
    if (in_stream.valid && in_stream.ready) begin
      if (accepted_beats == 0) first_accept_cycle = cycle;
      if (beat_last[next_beat]) last_in_cycle.push_back(cycle);
      if (after_reset_q && resume_pending) begin
        $display("first beat after reset accepted at cycle %0d", cycle);
        resume_pending = 1'b0;
      end
      accepted_beats++;
      last_accept_cycle = cycle;
      next_beat++;
    end else if (in_stream.valid) begin
      stall_cycles++;
    end
    if (rst_n && after_reset_q && resume_pending) begin
      $display("TEST FAILED: first beat after reset not accepted");
      resume_pending = 1'b0;
    end

    held  = in_stream.valid && !in_stream.ready;
    offer = held || resume_pending || ($urandom_range(99) >= gap_percent);
    if (driving && next_beat < beat_last.size() && offer) begin
      in_stream.valid        <= 1'b1;
      in_stream.last         <= beat_last[next_beat];
      in_stream.data.inverse <= beat_inverse[next_beat];
      in_stream.data.block   <= beat_block[next_beat];
      for (int lane = 0; lane < 4; lane++) begin
        in_stream.data.sample[lane] <= beat_sample[next_beat][lane];
      end
    end else begin
      in_stream.valid <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Output sink
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_stream.ready <= 1'b0;
    end else begin
      out_stream.ready <= ($urandom_range(99) >= stall_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_stream.valid && out_stream.ready && recording) begin
      $fdisplay(out_file, "%1h %09h %1h %08h %08h %08h %08h", out_stream.data.inverse,
                out_stream.data.block, out_stream.last, out_stream.data.sample[0],
                out_stream.data.sample[1], out_stream.data.sample[2], out_stream.data.sample[3]);
      if (!seen_first_output) begin
        block_first_out   = cycle;
        seen_first_output = 1'b1;
      end
      if (out_stream.last) begin
        if (last_in_cycle.size() == 0) begin
          $display("TEST FAILED: output block %0d with no input block", output_blocks);
          if (stop_on_fail) $finish;
        end else begin
          $fdisplay(timing_file, "%0d %0d %0d %0d %0d", output_blocks,
                    (out_stream.data.block[8:0]), last_in_cycle[0], block_first_out, cycle);
          void'(last_in_cycle.pop_front());
        end
        output_blocks++;
        seen_first_output = 1'b0;
      end
      if (output_beats == 0) first_output_cycle = cycle;
      output_beats++;
      last_output_cycle = cycle;
    end
  end

  // No transfer is accepted while in reset
  always @(posedge clk) begin
    if (!rst_n && in_stream.ready) begin
      $display("TEST FAILED: in_stream ready during reset at cycle %0d", cycle);
      if (stop_on_fail) $finish;
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("gap=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 2_000_000;
    if (!$value$plusargs("max_stall=%d", max_stall)) max_stall = 32'hffff_ffff;
    if (!$value$plusargs("min_output_rate=%d", min_output_rate)) min_output_rate = 0;
    reset_test = $value$plusargs("reset_beat=%d", reset_beat);
    if (!$value$plusargs("resume_beat=%d", resume_beat)) resume_beat = 0;

    load_stimulus();
    out_file          = $fopen("dft_out.hex", "w");
    timing_file       = $fopen("dft_timing.txt", "w");

    cycle             = 0;
    next_beat         = 0;
    accepted_beats    = 0;
    output_beats      = 0;
    output_blocks     = 0;
    stall_cycles      = 0;
    recording         = !reset_test;
    seen_first_output = 1'b0;
    expected_beats    = beat_last.size();
    in_stream.valid   = 1'b0;
    in_stream.last    = 1'b0;
    in_stream.data    = '0;
    driving           = 1'b0;
    resume_pending    = 1'b0;
    rst_n             = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;

    if (reset_test) begin
      // Reset in the middle of a block, then a new block on the first cycle
      driving = 1'b1;
      wait (next_beat >= reset_beat);
      driving   = 1'b0;
      recording = 1'b0;
      rst_n <= 1'b0;
      @(posedge clk);
      last_in_cycle.delete();
      output_beats      = 0;
      output_blocks     = 0;
      seen_first_output = 1'b0;
      accepted_beats    = 0;
      stall_cycles      = 0;
      next_beat         = resume_beat;
      expected_beats    = beat_last.size() - resume_beat;
      repeat (ResetCycles - 2) @(posedge clk);
      resume_pending = 1'b1;
      driving        = 1'b1;
      @(posedge clk);
      rst_n <= 1'b1;
      recording = 1'b1;
    end else begin
      driving = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // End of test and watchdog
  // --------------------------------------------------------------------------
  initial begin
    wait (rst_n === 1'b1);
    forever begin
      @(posedge clk);
      if (rst_n && next_beat == beat_last.size() && output_beats == expected_beats) begin
        real overall_rate;
        real input_rate;
        real output_rate;
        repeat (20) @(posedge clk);
        overall_rate = 4.0 * real'(output_beats) / real'(last_output_cycle - first_accept_cycle + 1);
        input_rate   = 4.0 * real'(accepted_beats) / real'(last_accept_cycle - first_accept_cycle + 1);
        output_rate = 4.0 * real'(output_beats) / real'(last_output_cycle - first_output_cycle + 1);
        $display("DFT_STATS beats=%0d blocks=%0d cycles=%0d input_stall_cycles=%0d", output_beats,
                 output_blocks, last_output_cycle - first_accept_cycle + 1, stall_cycles);
        $display(
            "DFT_RATE samples_per_cycle: input %0.3f, output %0.3f, first input to last output %0.3f",
            input_rate, output_rate, overall_rate);
        $fclose(out_file);
        $fclose(timing_file);
        if (output_beats != expected_beats) begin
          $display("TEST FAILED: %0d output beats, %0d expected", output_beats, expected_beats);
        end else if (stall_cycles > max_stall) begin
          $display("TEST FAILED: %0d input stall cycles, at most %0d allowed", stall_cycles,
                   max_stall);
        end else if (output_rate * 1000.0 < real'(min_output_rate)) begin
          $display("TEST FAILED: output rate %0.4f samples per cycle, at least %0.3f required",
                   output_rate, real'(min_output_rate) / 1000.0);
        end else begin
          $display("TEST PASSED");
        end
        $finish;
      end
      if (cycle > watchdog) begin
        $display("TEST FAILED: watchdog at cycle %0d, %0d of %0d output beats", cycle,
                 output_beats, expected_beats);
        $finish;
      end
    end
  end

endmodule
