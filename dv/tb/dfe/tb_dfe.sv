// ============================================================================
// tb_dfe.sv : zm_dfe unit testbench
// ============================================================================

module tb_dfe
  import zm_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16,
    parameter bit          USE_DFT   = 1'b0
);

  localparam int unsigned MaxWords = 65536;
  localparam int unsigned MaxLatency = 8;

  logic clk;
  logic rst_n;

  // --------------------------------------------------------------------------
  // Settings and input images
  // --------------------------------------------------------------------------
  int unsigned setting[string];
  int unsigned gap;
  int unsigned stall;
  int unsigned gnt_stall;
  int unsigned mf_latency;
  int unsigned max_cycles;
  int unsigned reset_at;
  int unsigned job_count, gram_count, resp_count, cmd_count;
  int unsigned req_expect, stats_expect, done_expect, dft_expect, demap_expect;

  logic [$bits(weight_job_t)-1:0]              job_mem   [MaxWords];
  logic [$bits(zm_gram_pkg::gram_beat_t)-1:0]  gram_mem  [MaxWords];
  logic [$bits(zm_inv_pkg::inv_resp_t)-1:0]    resp_mem  [MaxWords];
  logic [$bits(eq_cmd_t)-1:0]                  cmd_mem   [MaxWords];
  logic [MfWordWidth-1:0]                      mf_mem    [int];

  function automatic int unsigned get(input string name, input int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    if (setting.exists(name)) return setting[name];
    return fallback;
  endfunction

  initial begin
    int          file;
    string       name;
    int unsigned value;
    int unsigned address;
    logic [MfWordWidth-1:0] word;
    file = $fopen("tb_config.txt", "r");
    if (file != 0) begin
      while ($fscanf(file, "%s %d", name, value) == 2) setting[name] = value;
      $fclose(file);
    end
    gap        = get("gap", 0);
    stall      = get("stall", 0);
    gnt_stall  = get("gnt_stall", 0);
    mf_latency = get("mf_latency", 2);
    max_cycles = get("max_cycles", 100000);
    reset_at   = get("reset_at", 0);
    job_count    = get("jobs", 0);
    gram_count   = get("grams", 0);
    resp_count   = get("results", 0);
    cmd_count    = get("cmds", 0);
    req_expect   = get("reqs", 0);
    stats_expect = get("stats", 0);
    done_expect  = get("dones", 0);
    dft_expect   = get("dfts", 0);
    demap_expect = get("demaps", 0);
    $readmemh("jobs.hex", job_mem);
    $readmemh("grams.hex", gram_mem);
    $readmemh("results.hex", resp_mem);
    $readmemh("cmds.hex", cmd_mem);
    file = $fopen("mf.hex", "r");
    if (file != 0) begin
      while ($fscanf(file, "%d %h", address, word) == 2) mf_mem[address] = word;
      $fclose(file);
    end
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(weight_job_t)) weight_job (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_gram_pkg::gram_beat_t)) gram_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_inv_pkg::inv_req_t)) inv_req (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_inv_pkg::inv_resp_t)) inv_resp (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(weight_stats_t)) weight_stats (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_cmd_t)) eq_cmd (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_done_t)) eq_done (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) dft_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) dft_out (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(sym_beat_t)) demap_out (.clk(clk), .rst_n(rst_n));
  zm_mem_if #(
      .ADDR_WIDTH(SlotRowAddrWidth),
      .DATA_WIDTH(MfWordWidth)
  ) mf_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_dfe #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_dfe (
      .clk         (clk),
      .rst_n       (rst_n),
      .weight_job  (weight_job),
      .gram_in     (gram_in),
      .inv_req     (inv_req),
      .inv_resp    (inv_resp),
      .weight_stats(weight_stats),
      .eq_cmd      (eq_cmd),
      .eq_done     (eq_done),
      .mf_rd       (mf_rd),
      .dft_in      (dft_in),
      .dft_out     (dft_out),
      .demap_out   (demap_out)
  );

  // --------------------------------------------------------------------------
  // Input drivers with random gaps
  // --------------------------------------------------------------------------
  int unsigned job_index;
  int unsigned gram_index;
  int unsigned resp_index;
  int unsigned cmd_index;
  int unsigned stats_seen;
  int unsigned cycle;
  logic        job_gap, gram_gap, resp_gap, cmd_gap;

  // The payloads are registered copies of the next words, because an
  // assertion that samples a payload read straight from an image makes the
  // simulator copy the whole image every cycle
  weight_job_t               job_data_q;
  zm_gram_pkg::gram_beat_t   gram_data_q;
  zm_inv_pkg::inv_resp_t     resp_data_q;
  eq_cmd_t                   cmd_data_q;
  int unsigned               job_next, gram_next, resp_next, cmd_next;

  assign weight_job.valid = rst_n && !job_gap && (job_index < job_count);
  assign weight_job.data  = job_data_q;
  assign weight_job.last  = 1'b1;
  assign gram_in.valid    = rst_n && !gram_gap && (gram_index < gram_count);
  assign gram_in.data     = gram_data_q;
  assign gram_in.last     = 1'b0;
  assign inv_resp.valid   = rst_n && !resp_gap && (resp_index < resp_count);
  assign inv_resp.data    = resp_data_q;
  assign inv_resp.last    = (inv_resp.data.row == '0);
  // Commands follow every stats record, as zm_sched orders them
  assign eq_cmd.valid     = rst_n && !cmd_gap && (cmd_index < cmd_count) &&
      (stats_seen == stats_expect);
  assign eq_cmd.data      = cmd_data_q;
  assign eq_cmd.last      = 1'b1;

  assign job_next  = !rst_n ? 0 : job_index + int'(weight_job.valid && weight_job.ready);
  assign gram_next = !rst_n ? 0 : gram_index + int'(gram_in.valid && gram_in.ready);
  assign resp_next = !rst_n ? 0 : resp_index + int'(inv_resp.valid && inv_resp.ready);
  assign cmd_next  = !rst_n ? 0 : cmd_index + int'(eq_cmd.valid && eq_cmd.ready);

  always_ff @(posedge clk) begin
    job_data_q  <= job_mem[job_next];
    gram_data_q <= gram_mem[gram_next];
    resp_data_q <= resp_mem[resp_next];
    cmd_data_q  <= cmd_mem[cmd_next];
  end

  // A gap is drawn only between transfers, so valid holds until ready
  always_ff @(posedge clk) begin
    if (!weight_job.valid || weight_job.ready) job_gap <= ($urandom_range(99) < gap);
    if (!gram_in.valid || gram_in.ready) gram_gap <= ($urandom_range(99) < gap);
    if (!inv_resp.valid || inv_resp.ready) resp_gap <= ($urandom_range(99) < gap);
    if (!eq_cmd.valid || eq_cmd.ready) cmd_gap <= ($urandom_range(99) < gap);
    if (!rst_n) begin
      job_index  <= 0;
      gram_index <= 0;
      resp_index <= 0;
      cmd_index  <= 0;
    end else begin
      if (weight_job.valid && weight_job.ready) job_index <= job_index + 1;
      if (gram_in.valid && gram_in.ready) gram_index <= gram_index + 1;
      if (inv_resp.valid && inv_resp.ready) resp_index <= resp_index + 1;
      if (eq_cmd.valid && eq_cmd.ready) cmd_index <= cmd_index + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Slot store read port: random grants, fixed latency, in order
  // --------------------------------------------------------------------------
  logic                   return_valid [MaxLatency];
  logic [MfWordWidth-1:0] return_data  [MaxLatency];
  logic                   gnt_hold;

  assign mf_rd.gnt    = !gnt_hold;
  assign mf_rd.rvalid = return_valid[mf_latency-1];
  assign mf_rd.rdata  = return_data[mf_latency-1];

  always_ff @(posedge clk) begin
    gnt_hold <= ($urandom_range(99) < gnt_stall);
    if (!rst_n) begin
      for (int i = 0; i < MaxLatency; i++) return_valid[i] <= 1'b0;
    end else begin
      return_valid[0] <= mf_rd.req && mf_rd.gnt;
      if (mf_rd.req && mf_rd.gnt) begin
        if (mf_rd.write) $error("tb_dfe: write on the mf read port");
        if (!mf_mem.exists(int'(mf_rd.addr))) begin
          $error("tb_dfe: read of mf row %0d, which the test did not load", mf_rd.addr);
          return_data[0] <= 'x;
        end else begin
          return_data[0] <= mf_mem[int'(mf_rd.addr)];
        end
      end
      for (int i = 1; i < MaxLatency; i++) begin
        return_valid[i] <= return_valid[i-1];
        return_data[i]  <= return_data[i-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Transform: zm_dft, or a stand-in that returns every block unchanged
  // --------------------------------------------------------------------------
  if (USE_DFT) begin : g_dft
    zm_dft u_dft (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_stream (dft_in),
        .out_stream(dft_out)
    );
  end else begin : g_echo
    dft_beat_t echo_queue[$];
    logic      echo_last [$];
    logic      dft_in_stall, dft_out_stall;

    assign dft_in.ready  = rst_n && !dft_in_stall;
    assign dft_out.valid = rst_n && !dft_out_stall && (echo_queue.size() != 0);
    assign dft_out.data  = (echo_queue.size() != 0) ? echo_queue[0] : '0;
    assign dft_out.last  = (echo_last.size() != 0) ? echo_last[0] : 1'b0;

    always_ff @(posedge clk) begin
      dft_in_stall <= ($urandom_range(99) < stall);
      if (!dft_out.valid || dft_out.ready) dft_out_stall <= ($urandom_range(99) < stall);
      if (!rst_n) begin
        echo_queue.delete();
        echo_last.delete();
      end else begin
        if (dft_out.valid && dft_out.ready) begin
          void'(echo_queue.pop_front());
          void'(echo_last.pop_front());
        end
        if (dft_in.valid && dft_in.ready) begin
          echo_queue.push_back(dft_in.data);
          echo_last.push_back(dft_in.last);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output sinks with random backpressure
  // --------------------------------------------------------------------------
  int          req_file, stats_file, done_file, dft_file, demap_file;
  int unsigned req_seen, done_seen, dft_seen, demap_seen;
  logic        req_stall, stats_stall, done_stall, demap_stall;

  assign inv_req.ready      = rst_n && !req_stall;
  assign weight_stats.ready = rst_n && !stats_stall;
  assign eq_done.ready      = rst_n && !done_stall;
  assign demap_out.ready    = rst_n && !demap_stall;

  initial begin
    req_file   = $fopen("req.txt", "w");
    stats_file = $fopen("stats.txt", "w");
    done_file  = $fopen("done.txt", "w");
    dft_file   = $fopen("dft.txt", "w");
    demap_file = $fopen("demap.txt", "w");
  end

  always_ff @(posedge clk) begin
    req_stall   <= ($urandom_range(99) < stall);
    stats_stall <= ($urandom_range(99) < stall);
    done_stall  <= ($urandom_range(99) < stall);
    demap_stall <= ($urandom_range(99) < stall);
    if (!rst_n) begin
      req_seen   <= 0;
      stats_seen <= 0;
      done_seen  <= 0;
      dft_seen   <= 0;
      demap_seen <= 0;
    end else begin
      if (inv_req.valid && inv_req.ready) begin
        $fdisplay(req_file, "%0d %h", inv_req.last, inv_req.data);
        req_seen <= req_seen + 1;
      end
      if (weight_stats.valid && weight_stats.ready) begin
        $fdisplay(stats_file, "%0d %h", weight_stats.last, weight_stats.data);
        stats_seen <= stats_seen + 1;
      end
      if (eq_done.valid && eq_done.ready) begin
        $fdisplay(done_file, "%0d %h", eq_done.last, eq_done.data);
        done_seen <= done_seen + 1;
      end
      if (dft_in.valid && dft_in.ready) begin
        $fdisplay(dft_file, "%0d %h", dft_in.last, dft_in.data);
        dft_seen <= dft_seen + 1;
      end
      if (demap_out.valid && demap_out.ready) begin
        $fdisplay(demap_file, "%0d %h", demap_out.last, demap_out.data);
        demap_seen <= demap_seen + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Equalizer rate: rows written into the turn buffer and the cycles they span
  // --------------------------------------------------------------------------
  int unsigned rows_written;
  int unsigned first_row_cycle;
  int unsigned last_row_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_written <= 0;
    end else if (u_dfe.row_valid) begin
      if (rows_written == 0) first_row_cycle <= cycle;
      last_row_cycle <= cycle;
      rows_written   <= rows_written + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Sequence and watchdog
  // --------------------------------------------------------------------------
  // A reset in mid-traffic restarts every input from its first word, and the
  // output files mark it, so only the outputs after the last mark are checked
  task automatic mark_reset();
    $fdisplay(req_file, "reset");
    $fdisplay(stats_file, "reset");
    $fdisplay(done_file, "reset");
    $fdisplay(dft_file, "reset");
    $fdisplay(demap_file, "reset");
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < max_cycles) begin
      @(posedge clk);
      cycle++;
      if (reset_at != 0 && cycle == reset_at) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        mark_reset();
        rst_n <= 1'b1;
        continue;
      end
      if (req_seen == req_expect && stats_seen == stats_expect &&
          done_seen == done_expect && dft_seen == dft_expect &&
          demap_seen == demap_expect && cmd_index == cmd_count) begin
        break;
      end
    end
    repeat (50) @(posedge clk);
    $fclose(req_file);
    $fclose(stats_file);
    $fclose(done_file);
    $fclose(dft_file);
    $fclose(demap_file);
    if (cycle >= max_cycles) begin
      $display("tb_dfe: watchdog after %0d cycles: req %0d stats %0d done %0d dft %0d demap %0d",
               cycle, req_seen, stats_seen, done_seen, dft_seen, demap_seen);
      $display("TEST FAILED");
    end else begin
      $display("tb_dfe: all outputs seen after %0d cycles", cycle);
      $display("tb_dfe: rate %0d rows in %0d cycles", rows_written,
               last_row_cycle - first_row_cycle + 1);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
