// ============================================================================
// tb_sched_dl_merge.sv : completion record merge testbench
// ============================================================================

module tb_sched_dl_merge
  import zm_pkg::*;
;

  localparam int unsigned Records = 400;

  logic        clk = 1'b0;
  logic        rst_n;
  int unsigned cycle;
  int unsigned errors;

  // Mutant runs end at the first failing check
  bit stop_on_fail;

  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(errors) begin
    if (stop_on_fail && errors != 0) begin
      $display("TEST FAILED stopped at the first failing check");
      $finish;
    end
  end

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string message);
    $display("ERROR cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // --------------------------------------------------------------------------
  // Unit
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(cpl_rec_t)) ul_cpl (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(cpl_rec_t)) dl_cpl (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(cpl_rec_t)) cpl (.clk(clk), .rst_n(rst_n));

  zm_sched_dl_merge u_merge (
      .clk   (clk),
      .rst_n (rst_n),
      .ul_cpl(ul_cpl),
      .dl_cpl(dl_cpl),
      .cpl   (cpl)
  );

  // --------------------------------------------------------------------------
  // Sources
  // --------------------------------------------------------------------------
  // Record n of a direction carries n in its data and the direction in its
  // top bit, so the sink can tell every record apart
  int unsigned ul_sent;
  int unsigned dl_sent;
  int unsigned ul_limit;
  int unsigned dl_limit;
  int unsigned source_gap;
  int unsigned sink_stall;

  function automatic cpl_rec_t record(bit downlink, int unsigned serial);
    logic [$bits(cpl_rec_t)-1:0] bits;
    bits = '0;
    bits[31:0] = serial;
    bits[$bits(cpl_rec_t)-1] = downlink;
    return cpl_rec_t'(bits);
  endfunction

  assign ul_cpl.data = record(1'b0, ul_sent);
  assign dl_cpl.data = record(1'b1, dl_sent);
  assign ul_cpl.last = 1'b1;
  assign dl_cpl.last = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      ul_sent <= 0;
      dl_sent <= 0;
    end else begin
      if (ul_cpl.valid && ul_cpl.ready) ul_sent <= ul_sent + 1;
      if (dl_cpl.valid && dl_cpl.ready) dl_sent <= dl_sent + 1;
    end
  end

  // A source offers while it has records and holds the offer until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      ul_cpl.valid <= 1'b0;
      dl_cpl.valid <= 1'b0;
    end else begin
      if (!ul_cpl.valid || ul_cpl.ready) begin
        ul_cpl.valid <= (ul_sent + 32'(ul_cpl.valid && ul_cpl.ready) < ul_limit)
                      && ($urandom_range(99) >= source_gap);
      end
      if (!dl_cpl.valid || dl_cpl.ready) begin
        dl_cpl.valid <= (dl_sent + 32'(dl_cpl.valid && dl_cpl.ready) < dl_limit)
                      && ($urandom_range(99) >= source_gap);
      end
    end
  end

  always @(posedge clk) begin
    cpl.ready <= rst_n && ($urandom_range(99) >= sink_stall);
  end

  // --------------------------------------------------------------------------
  // Sink checks
  // --------------------------------------------------------------------------
  int unsigned ul_seen;
  int unsigned dl_seen;
  bit          last_downlink;
  bit          held_q;
  cpl_rec_t    held_data_q;
  int unsigned ties;

  always @(posedge clk) begin
    if (!rst_n) begin
      ul_seen       <= 0;
      dl_seen       <= 0;
      last_downlink <= 1'b1;
      held_q        <= 1'b0;
    end else begin
      held_q      <= cpl.valid && !cpl.ready;
      held_data_q <= cpl.data;
      if (held_q && (!cpl.valid || cpl.data != held_data_q)) begin
        fail("offered record withdrawn or changed before it was taken");
      end
      // Both directions waiting with no record on hold: the other direction
      // than the last record goes first, the uplink after reset
      if (!held_q && ul_cpl.valid && dl_cpl.valid) begin
        ties <= ties + 1;
        if (cpl.data != (last_downlink ? ul_cpl.data : dl_cpl.data)) begin
          fail($sformatf("tie after a %s record given to the wrong direction",
                         last_downlink ? "downlink (or reset)" : "uplink"));
        end
      end
      if (cpl.valid && cpl.ready) begin
        last_downlink <= cpl.data[$bits(cpl_rec_t)-1];
        if (cpl.data[$bits(cpl_rec_t)-1]) begin
          if (cpl.data != record(1'b1, dl_seen)) begin
            fail($sformatf("downlink record %0d out of order", dl_seen));
          end
          dl_seen <= dl_seen + 1;
        end else begin
          if (cpl.data != record(1'b0, ul_seen)) begin
            fail($sformatf("uplink record %0d out of order", ul_seen));
          end
          ul_seen <= ul_seen + 1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  task automatic run_phase(int unsigned count, int unsigned gap, int unsigned stall);
    source_gap = gap;
    sink_stall = stall;
    ul_limit   = ul_limit + count;
    dl_limit   = dl_limit + count;
    wait (ul_seen == ul_limit && dl_seen == dl_limit);
    repeat (4) @(posedge clk);
  endtask

  task automatic reset_unit();
    @(negedge clk);
    rst_n    = 1'b0;
    ul_limit = 0;
    dl_limit = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    rst_n    = 1'b0;
    ul_limit = 0;
    dl_limit = 0;
    reset_unit();

    // First records after reset arrive together
    run_phase(2, 0, 0);
    reset_unit();
    run_phase(1, 0, 50);

    // Random offers and stalls
    for (int phase = 0; phase < 6; phase++) begin
      reset_unit();
      run_phase(Records / 6, 20 * (phase % 3), 30 * (phase / 3));
    end

    $display("%0d ties, %0d cycles", ties, cycle);
    if (ties == 0) fail("no tie between the directions");
    if (errors == 0) $display("TEST PASSED sched_dl_merge");
    else $display("TEST FAILED sched_dl_merge with %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
