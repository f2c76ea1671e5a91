// ============================================================================
// tb_mf.sv : zm_mf unit testbench
// ============================================================================

module tb_mf
  import zm_pkg::*;
  import zm_gram_pkg::*;
  import zm_mf_pkg::*;
#(
    parameter int unsigned NUM_ANT      = 64,
    parameter int unsigned NUM_LAYER    = 16,
    parameter int unsigned SLOT_LATENCY = 2,
    parameter int unsigned EXP_LATENCY  = 2,
    parameter int unsigned CHAN_LATENCY = 2
);

  localparam int unsigned MaxReq = 256;

  logic                              clk;
  logic                              rst_n;

  // --------------------------------------------------------------------------
  // Settings and memory images
  // --------------------------------------------------------------------------
  int unsigned                       setting       [string];
  int unsigned                       req_count;
  int unsigned                       expect_writes;
  int unsigned                       expect_done;
  int unsigned                       req_gap;
  int unsigned                       gnt_stall;
  int unsigned                       write_hold;
  int unsigned                       done_stall;
  int unsigned                       max_cycles;
  int unsigned                       reset_at;
  int unsigned                       restart_req;

  logic        [$bits(mf_req_t)-1:0] req_mem       [MaxReq];
  logic        [   AxiDataWidth-1:0] slot_mem      [int];
  logic        [   ExpWordWidth-1:0] exp_mem       [int];
  logic        [     StoreWidth-1:0] chan_mem      [int];

  function automatic int unsigned get(input string name, input int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    if (setting.exists(name)) return setting[name];
    return fallback;
  endfunction

  task automatic load(input string file_name, input int kind);
    int                           file;
    int unsigned                  addr;
    logic        [StoreWidth-1:0] data;
    file = $fopen(file_name, "r");
    if (file == 0) return;
    while ($fscanf(
        file, "%d %h", addr, data
    ) == 2) begin
      case (kind)
        0: slot_mem[addr] = data[AxiDataWidth-1:0];
        1: exp_mem[addr] = data[ExpWordWidth-1:0];
        default: chan_mem[addr] = data;
      endcase
    end
    $fclose(file);
  endtask

  initial begin
    int    file;
    string name;
    int unsigned value;
    file = $fopen("tb_config.txt", "r");
    if (file != 0) begin
      while ($fscanf(file, "%s %d", name, value) == 2) setting[name] = value;
      $fclose(file);
    end
    req_count     = get("req", 0);
    expect_writes = get("writes", 0);
    expect_done   = get("done", 0);
    req_gap       = get("req_gap", 0);
    gnt_stall     = get("gnt_stall", 0);
    write_hold    = get("write_hold", 0);
    done_stall    = get("done_stall", 0);
    max_cycles    = get("max_cycles", 100000);
    reset_at      = get("reset_at", 0);
    restart_req   = get("restart_req", 0);
    if (req_count > 0) $readmemh("req.hex", req_mem);
    load("slot.txt", 0);
    load("exp.txt", 1);
    load("chan.txt", 2);
  end

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  int unsigned cycle = 0;
  logic        restarted;
  int          mf_file;
  int          done_file;
  int          event_file;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    restarted = 1'b0;
    rst_n     = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (reset_at != 0) begin
      wait (cycle == reset_at);
      @(posedge clk);
      rst_n     <= 1'b0;
      restarted <= 1'b1;
      $fwrite(event_file, "R %0d\n", cycle);
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  zm_stream_if #(
      .payload_t(mf_req_t)
  ) req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(mf_done_t)
  ) done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(SlotBeatAddrWidth),
      .DATA_WIDTH(AxiDataWidth)
  ) slot_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(SlotExpAddrWidth),
      .DATA_WIDTH(ExpWordWidth)
  ) exp_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(StoreAddrWidth),
      .DATA_WIDTH(StoreWidth)
  ) chan_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(SlotRowAddrWidth),
      .DATA_WIDTH(MfWordWidth)
  ) mf_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_mf #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .slot_rd(slot_rd),
      .exp_rd (exp_rd),
      .chan_rd(chan_rd),
      .mf_wr  (mf_wr),
      .done   (done)
  );

  // --------------------------------------------------------------------------
  // Request source
  // --------------------------------------------------------------------------
  int unsigned req_index;

  always_ff @(posedge clk) begin
    int unsigned next;
    if (!rst_n) begin
      next = restarted ? restart_req : 0;
      req_index <= next;
      req.valid <= next < req_count;
    end else begin
      next = req_index + 32'(req.valid && req.ready);
      req_index <= next;
      if (!req.valid || req.ready) req.valid <= next < req_count && $urandom_range(99) >= req_gap;
    end
  end

  assign req.data = req_mem[req_index%MaxReq];
  assign req.last = 1'b1;

  // --------------------------------------------------------------------------
  // Store models, in-order reads after a fixed latency
  // --------------------------------------------------------------------------
  // The latencies are plusargs (+slot_latency=4), so one model serves every
  // latency up to MaxLatency, and the parameters give their defaults
  localparam int unsigned MaxLatency = 8;

  logic        [  MaxLatency-1:0] slot_pipe;
  logic        [  MaxLatency-1:0] exp_pipe;
  logic        [  MaxLatency-1:0] chan_pipe;
  logic        [AxiDataWidth-1:0] slot_data    [MaxLatency];
  logic        [ExpWordWidth-1:0] exp_data     [MaxLatency];
  logic        [  StoreWidth-1:0] chan_data    [MaxLatency];
  int unsigned                    slot_latency;
  int unsigned                    exp_latency;
  int unsigned                    chan_latency;
  int unsigned                    missing;

  initial begin
    slot_latency = SLOT_LATENCY;
    exp_latency  = EXP_LATENCY;
    chan_latency = CHAN_LATENCY;
    void'($value$plusargs("slot_latency=%d", slot_latency));
    void'($value$plusargs("exp_latency=%d", exp_latency));
    void'($value$plusargs("chan_latency=%d", chan_latency));
    if (slot_latency < 1 || slot_latency > MaxLatency || exp_latency < 1
        || exp_latency > MaxLatency || chan_latency < 1 || chan_latency > MaxLatency) begin
      $display("TEST FAILED: store latencies %0d, %0d, %0d outside 1 to %0d", slot_latency,
               exp_latency, chan_latency, MaxLatency);
      $finish;
    end
  end

  // Write grant held low for write_hold cycles in every 2 * write_hold
  logic                           write_held;

  assign write_held = write_hold != 0 && cycle % (2 * write_hold) < write_hold;

  always_ff @(posedge clk) begin
    slot_rd.gnt <= $urandom_range(99) >= gnt_stall;
    exp_rd.gnt  <= $urandom_range(99) >= gnt_stall;
    chan_rd.gnt <= $urandom_range(99) >= gnt_stall;
    mf_wr.gnt   <= !write_held && $urandom_range(99) >= gnt_stall;
    done.ready  <= $urandom_range(99) >= done_stall;
  end

  always @(posedge clk) begin
    slot_pipe[0] <= slot_rd.req && slot_rd.gnt;
    exp_pipe[0]  <= exp_rd.req && exp_rd.gnt;
    chan_pipe[0] <= chan_rd.req && chan_rd.gnt;
    slot_data[0] <= slot_mem.exists(int'(slot_rd.addr)) ? slot_mem[int'(slot_rd.addr)] : 'x;
    exp_data[0]  <= exp_mem.exists(int'(exp_rd.addr)) ? exp_mem[int'(exp_rd.addr)] : 'x;
    chan_data[0] <= chan_mem.exists(int'(chan_rd.addr)) ? chan_mem[int'(chan_rd.addr)] : 'x;
    for (int s = 1; s < MaxLatency; s++) begin
      slot_pipe[s] <= slot_pipe[s-1];
      slot_data[s] <= slot_data[s-1];
      exp_pipe[s]  <= exp_pipe[s-1];
      exp_data[s]  <= exp_data[s-1];
      chan_pipe[s] <= chan_pipe[s-1];
      chan_data[s] <= chan_data[s-1];
    end
    if (rst_n && slot_rd.req && slot_rd.gnt && !slot_mem.exists(int'(slot_rd.addr))) missing++;
    if (rst_n && exp_rd.req && exp_rd.gnt && !exp_mem.exists(int'(exp_rd.addr))) missing++;
    if (rst_n && chan_rd.req && chan_rd.gnt && !chan_mem.exists(int'(chan_rd.addr))) missing++;
  end

  assign slot_rd.rvalid = slot_pipe[slot_latency-1];
  assign exp_rd.rvalid  = exp_pipe[exp_latency-1];
  assign chan_rd.rvalid = chan_pipe[chan_latency-1];
  assign slot_rd.rdata  = slot_data[slot_latency-1];
  assign exp_rd.rdata   = exp_data[exp_latency-1];
  assign chan_rd.rdata  = chan_data[chan_latency-1];
  assign mf_wr.rvalid   = 1'b0;
  assign mf_wr.rdata    = '0;

  // --------------------------------------------------------------------------
  // Dumps
  // --------------------------------------------------------------------------
  int unsigned writes_seen;
  int unsigned done_seen;
  int unsigned errors;
  int unsigned first_write;
  int unsigned last_write;

  // Mutant runs end at the first failing check
  bit stop_on_fail;

  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(errors) begin
    if (stop_on_fail && errors != 0) begin
      $display("TEST FAILED stopped at the first failing check");
      $finish;
    end
  end

  initial begin
    mf_file     = $fopen("mf.txt", "w");
    done_file   = $fopen("done.txt", "w");
    event_file  = $fopen("events.txt", "w");
    writes_seen = 0;
    done_seen   = 0;
    errors      = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (mf_wr.req && mf_wr.gnt) begin
        if (!mf_wr.write) begin
          $display("tb_mf: read on the mf write port at cycle %0d", cycle);
          errors++;
        end
        $fwrite(mf_file, "M %0d %0d %h\n", cycle, mf_wr.addr, mf_wr.wdata);
        if (writes_seen == 0) first_write = cycle;
        last_write = cycle;
        writes_seen++;
      end
      if (done.valid && done.ready) begin
        $fwrite(done_file, "D %0d %h\n", cycle, done.data);
        done_seen++;
      end
    end else if (restarted) begin
      writes_seen = 0;
      done_seen   = 0;
    end
    if (restarted && rst_n && !$past(
            rst_n
        ) && req_index < req_count && !(req.valid && req.ready)) begin
      $display("tb_mf: request not taken in the first cycle after reset");
      errors++;
    end
  end

  assert property (@(posedge clk) !rst_n |-> !req.ready && !slot_rd.req && !exp_rd.req
                   && !chan_rd.req && !mf_wr.req && !done.valid)
  else begin
    errors++;
    $error("port active during reset");
  end

  assert property (@(posedge clk) disable iff (!rst_n) done.valid && !done.ready
                   |=> done.valid && $stable(
      done.data
  ))
  else begin
    errors++;
    $error("done changed while stalled");
  end

  assert property (@(posedge clk) disable iff (!rst_n) mf_wr.req && !mf_wr.gnt
                   |=> mf_wr.req && $stable(
      mf_wr.addr
  ) && $stable(
      mf_wr.wdata
  ))
  else begin
    errors++;
    $error("mf write changed while stalled");
  end

  // --------------------------------------------------------------------------
  // End of test and watchdog
  // --------------------------------------------------------------------------
  initial begin
    wait (rst_n === 1'b1 && cycle > 10);
    if (reset_at != 0) wait (restarted && rst_n === 1'b1);
    wait (writes_seen >= expect_writes && done_seen >= expect_done);
    repeat (300) @(posedge clk);
    if (writes_seen > 1) begin
      $fwrite(event_file, "P %0d %0d\n", writes_seen - 1, last_write - first_write);
      $display("tb_mf: %0d writes, %0.2f cycles per resource element", writes_seen,
               real'(last_write - first_write) / real'(writes_seen - 1));
    end
    if (writes_seen != expect_writes || done_seen != expect_done || missing != 0) begin
      $display(
          "tb_mf: %0d writes, %0d done beats, %0d reads of unloaded words, expected %0d and %0d",
          writes_seen, done_seen, missing, expect_writes, expect_done);
      errors++;
    end
    $fclose(mf_file);
    $fclose(done_file);
    $fclose(event_file);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    wait (cycle > 0 && cycle == max_cycles);
    $display("tb_mf: watchdog after %0d cycles, %0d of %0d writes", max_cycles, writes_seen,
             expect_writes);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
