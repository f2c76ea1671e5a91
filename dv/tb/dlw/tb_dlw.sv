// ============================================================================
// tb_dlw.sv : zm_dlw unit testbench with zm_gram and zm_inv
// ============================================================================

module tb_dlw
  import zm_pkg::*;
  import zm_dlw_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
);

  localparam int unsigned MaxJobs = 256;
  localparam int unsigned MaxRows = 1 << 17;
  localparam int unsigned RowBits = AxiDataWidth + 1;

  logic                      clk;
  logic                      rst_n;

  // --------------------------------------------------------------------------
  // Settings and vectors
  // --------------------------------------------------------------------------
  int unsigned               setting         [string];
  int unsigned               job_count;
  int unsigned               job_gap;
  int unsigned               req_stall;
  int unsigned               data_gap;
  int unsigned               latency;
  int unsigned               out_stall;
  int unsigned               done_stall;
  int unsigned               hold_cycles;
  int unsigned               reset_at;
  int unsigned               restart_job;
  int unsigned               abort_at;
  int unsigned               abort_tag_value;
  int unsigned               expect_done;
  int unsigned               max_cycles;
  int unsigned               flush_at;
  int unsigned               flush_min;
  int unsigned               hold_job;
  int unsigned               free_wait;
  logic        [       15:0] pivot_min;
  dlw_job_t                  job_mem         [MaxJobs];
  logic        [RowBits-1:0] row_mem         [MaxRows];

  function automatic int unsigned get(input string name, input int unsigned fallback);
    if (setting.exists(name)) return setting[name];
    return fallback;
  endfunction

  initial begin
    int          file;
    string       name;
    int unsigned value;
    file = $fopen("tb_config.txt", "r");
    if (file == 0) $fatal(1, "TEST FAILED: no tb_config.txt");
    while ($fscanf(file, "%s %d", name, value) == 2) setting[name] = value;
    $fclose(file);
    job_count       = get("jobs", 0);
    job_gap         = get("job_gap", 0);
    req_stall       = get("req_stall", 0);
    data_gap        = get("data_gap", 0);
    latency         = get("latency", 20);
    out_stall       = get("out_stall", 0);
    done_stall      = get("done_stall", 0);
    hold_cycles     = get("hold", 100);
    reset_at        = get("reset_at", 0);
    restart_job     = get("restart_job", 0);
    abort_at        = get("abort_at", 0);
    abort_tag_value = get("abort_tag", 0);
    expect_done     = get("expect_done", job_count);
    max_cycles      = get("max_cycles", 400000);
    flush_at        = get("flush_at", 0);
    flush_min       = get("flush_min", 0);
    hold_job        = get("hold_job", 0);
    free_wait       = get("free_wait", 0);
    pivot_min       = 16'(get("pivot_min", 4));
    $readmemh("jobs.hex", job_mem);
    $readmemh("rows.hex", row_mem);
  end

  // --------------------------------------------------------------------------
  // Clock, reset and cycle count
  // --------------------------------------------------------------------------
  int unsigned cycle;
  logic        restarted;
  int          inv_file;
  int          weight_file;
  int          done_file;
  int          event_file;
  int          job_file;
  logic        dlw_slot_open;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    inv_file    = $fopen("inv.txt", "w");
    weight_file = $fopen("weights.txt", "w");
    done_file   = $fopen("done.txt", "w");
    event_file  = $fopen("events.txt", "w");
    job_file    = $fopen("jobs.txt", "w");
    cycle       = 0;
    restarted   = 1'b0;
    rst_n       = 1'b0;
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
  // Streams
  // --------------------------------------------------------------------------
  zm_stream_if #(
      .payload_t(dlw_job_t)
  ) job_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(rd_req_t)
  ) chan_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(rd_data_t)
  ) chan_data (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(zm_gram_pkg::gram_req_t)
  ) gram_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(rd_data_t)
  ) gram_rows (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(zm_gram_pkg::gram_req_t)
  ) ul_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(rd_data_t)
  ) ul_rows (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(zm_gram_pkg::gram_beat_t)
  ) gram_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(zm_gram_pkg::gram_beat_t)
  ) ul_gram_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(zm_gram_pkg::gram_beat_t)
  ) spill_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(zm_gram_pkg::gram_done_t)
  ) store_done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(zm_gram_pkg::StoreAddrWidth),
      .DATA_WIDTH(zm_gram_pkg::StoreWidth)
  ) chan_store (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(zm_inv_pkg::inv_req_t)
  ) inv_feedback (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(zm_inv_pkg::inv_req_t)
  ) inv_firstpass (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(zm_inv_pkg::inv_req_t)
  ) inv_downlink (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(zm_inv_pkg::inv_resp_t)
  ) inv_result (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(zm_inv_pkg::inv_resp_t)
  ) ul_inv_result (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(zm_prec_pkg::weight_beat_t)
  ) weight_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(dlw_done_t)
  ) done_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------
  logic    [1:0] free_buffers;
  logic          abort_valid;
  logic          flush;
  logic          flush_over;
  ufloat_t       resid_bound;

  assign resid_bound = '{exp: -8'sd3, mant: 16'h8000};

  zm_dlw #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_in      (job_in),
      .chan_req    (chan_req),
      .chan_data   (chan_data),
      .gram_req    (gram_req),
      .gram_rows   (gram_rows),
      .gram_in     (gram_out),
      .inv_req     (inv_downlink),
      .inv_in      (inv_result),
      .weight_out  (weight_out),
      .done_out    (done_out),
      .free_buffers(free_buffers),
      .abort_valid (abort_valid),
      .abort_tag   (TagWidth'(abort_tag_value)),
      .flush       (flush),
      .slot_open   (dlw_slot_open)
  );

  zm_gram #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_gram (
      .clk       (clk),
      .rst_n     (rst_n),
      .dl_share  (4'd4),
      .ul_req    (ul_req),
      .ul_rows   (ul_rows),
      .dl_req    (gram_req),
      .dl_rows   (gram_rows),
      .ul_out    (ul_gram_out),
      .spill_out (spill_out),
      .dl_out    (gram_out),
      .chan_store(chan_store),
      .store_done(store_done)
  );

  zm_inv #(
      .NUM_LAYER(NUM_LAYER)
  ) u_inv (
      .clk           (clk),
      .rst_n         (rst_n),
      .dl_share      (4'd4),
      .feedback_burst(1'b0),
      .pivot_min     (pivot_min),
      .resid_bound   (resid_bound),
      .feedback_req  (inv_feedback),
      .firstpass_req (inv_firstpass),
      .downlink_req  (inv_downlink),
      .ul_result     (ul_inv_result),
      .dl_result     (inv_result)
  );

  assign ul_req.valid        = 1'b0;
  assign ul_req.last         = 1'b0;
  assign ul_req.data         = '0;
  assign ul_rows.valid       = 1'b0;
  assign ul_rows.last        = 1'b0;
  assign ul_rows.data        = '0;
  assign spill_out.ready     = 1'b1;
  assign ul_gram_out.ready   = 1'b1;
  assign ul_inv_result.ready = 1'b1;
  assign store_done.ready    = 1'b1;
  assign chan_store.gnt      = 1'b1;
  assign chan_store.rvalid   = 1'b0;
  assign chan_store.rdata    = '0;
  assign inv_feedback.valid  = 1'b0;
  assign inv_feedback.last   = 1'b0;
  assign inv_feedback.data   = '0;
  assign inv_firstpass.valid = 1'b0;
  assign inv_firstpass.last  = 1'b0;
  assign inv_firstpass.data  = '0;

  // --------------------------------------------------------------------------
  // Job records, valid held until taken
  // --------------------------------------------------------------------------
  int unsigned job_index;

  always_ff @(posedge clk) begin
    int unsigned next;
    if (!rst_n) begin
      next = restarted ? restart_job : 0;
      job_index    <= next;
      // Offered during reset so that the first cycle after it carries a record
      job_in.valid <= next < job_count;
    end else begin
      next = job_index + 32'(job_in.valid && job_in.ready);
      job_index <= next;
      if (!job_in.valid || job_in.ready) begin
        job_in.valid <= next < job_count && $urandom_range(99) >= job_gap
                     && (hold_job == 0 || next < hold_job || flush_over);
      end
    end
  end

  assign job_in.data = job_mem[job_index%MaxJobs];
  assign job_in.last = 1'b1;

  // --------------------------------------------------------------------------
  // Channel table memory
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned         row;
    logic                last;
    int unsigned         ready_cycle;
    logic [TagWidth-1:0] tag;
  } beat_t;

  beat_t beats[$];

  // During a flush the memory takes no request and holds back every answer, as zm_dma_regs does
  // with reads that it has not yet issued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_req.ready  <= 1'b0;
      chan_data.valid <= 1'b0;
      beats.delete();
    end else begin
      chan_req.ready <= $urandom_range(99) >= req_stall && !flush;
      if (chan_req.valid && chan_req.ready) begin
        int unsigned count;
        count = (chan_req.data.beats == 0) ? 256 : 32'(chan_req.data.beats);
        for (int unsigned b = 0; b < count; b++) begin
          beats.push_back('{row: 32'(chan_req.data.addr >> 6) + b, last: b + 1 == count,
                          ready_cycle: cycle + latency, tag: chan_req.data.tag});
        end
      end
      if (chan_data.valid && chan_data.ready) void'(beats.pop_front());
      if (!chan_data.valid || chan_data.ready) begin
        if (beats.size() > 0 && beats[0].ready_cycle <= cycle && $urandom_range(
                99
            ) >= data_gap && !flush) begin
          chan_data.valid      <= 1'b1;
          chan_data.last       <= beats[0].last;
          chan_data.data.data  <= row_mem[beats[0].row%MaxRows][AxiDataWidth-1:0];
          chan_data.data.error <= row_mem[beats[0].row%MaxRows][AxiDataWidth];
          chan_data.data.tag   <= beats[0].tag;
        end else begin
          chan_data.valid <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Weight sink standing in for zm_prec
  // --------------------------------------------------------------------------
  int unsigned held;
  logic        slot_open;
  int unsigned releases  [$];
  int unsigned free_from;

  // After a flush the buffers may stay taken for free_wait cycles, as when zm_prec holds them
  assign free_buffers = (free_wait != 0 && flush_over && cycle < free_from) ? 2'd0 : 2'(2 - held);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_out.ready <= 1'b0;
      done_out.ready   <= 1'b0;
      held             <= 0;
      slot_open        <= 1'b0;
      releases.delete();
    end else begin
      int unsigned next_held;
      next_held = held;
      weight_out.ready <= $urandom_range(99) >= out_stall;
      done_out.ready   <= $urandom_range(99) >= done_stall;
      if (weight_out.valid && weight_out.ready) begin
        if (weight_out.data.kind == zm_prec_pkg::WEIGHT_JOB && !slot_open) begin
          slot_open <= 1'b1;
          next_held = next_held + 1;
        end
        if (weight_out.last) begin
          slot_open <= 1'b0;
          releases.push_back(cycle + hold_cycles);
        end
      end
      if (releases.size() > 0 && releases[0] <= cycle) begin
        void'(releases.pop_front());
        next_held = next_held - 1;
      end
      // zm_prec releases every held buffer and closes its load in a flush
      if (flush) begin
        slot_open <= 1'b0;
        next_held = 0;
        releases.delete();
      end
      held <= next_held;
    end
  end

  // --------------------------------------------------------------------------
  // Abort
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    abort_valid <= rst_n && abort_at != 0 && cycle == abort_at;
  end

  // --------------------------------------------------------------------------
  // Dumps and checks at the boundary
  // --------------------------------------------------------------------------
  int unsigned done_seen;
  int unsigned rows_seen;
  int unsigned errors;
  int unsigned first_row_cycle;
  int unsigned last_row_cycle;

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
    done_seen = 0;
    rows_seen = 0;
    errors    = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (inv_result.valid && inv_result.ready &&
          inv_result.data.tag.client == CLIENT_DOWNLINK) begin
        $fwrite(inv_file, "X %0d %h\n", cycle, inv_result.data);
      end
      if (weight_out.valid && weight_out.ready) begin
        $fwrite(weight_file, "W %0d %0d %h\n", cycle, weight_out.last, weight_out.data);
        if (weight_out.data.kind == zm_prec_pkg::WEIGHT_ROW) begin
          if (rows_seen == 0) first_row_cycle = cycle;
          last_row_cycle = cycle;
          rows_seen++;
        end
      end
      if (job_in.valid && job_in.ready) begin
        $fwrite(job_file, "J %0d %0d %0d\n", cycle, job_in.data.tag, dlw_slot_open);
      end
      if (chan_req.valid && chan_req.ready) begin
        $fwrite(job_file, "C %0d %0d\n", cycle, chan_req.data.tag);
      end
      if (done_out.valid && done_out.ready) begin
        $fwrite(done_file, "D %0d %h\n", cycle, done_out.data);
        done_seen++;
      end
      if (!gram_out.ready || !inv_result.ready) begin
        $display("tb_dlw: shared stream held at cycle %0d", cycle);
        errors++;
      end
    end else if (restarted) begin
      done_seen = 0;
      rows_seen = 0;
    end
    if (restarted && rst_n && !$past(
            rst_n
        ) && job_index < job_count && !(job_in.valid && job_in.ready)) begin
      $display("tb_dlw: job record not taken in the first cycle after reset");
      errors++;
    end
  end

  assert property (@(posedge clk) !rst_n |-> !job_in.ready && !chan_data.ready)
  else begin
    errors++;
    $error("input ready during reset");
  end
  assert property (@(posedge clk) !rst_n |-> !weight_out.valid && !done_out.valid
                   && !chan_req.valid && !inv_downlink.valid)
  else begin
    errors++;
    $error("output valid during reset");
  end

  // --------------------------------------------------------------------------
  // Flush, held until every job taken before it has its done record
  // --------------------------------------------------------------------------
  logic        chan_offer_q;
  int unsigned late_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush        <= 1'b0;
      flush_over   <= 1'b0;
      free_from    <= 0;
      chan_offer_q <= 1'b0;
      late_rows    <= 0;
    end else begin
      chan_offer_q <= chan_req.valid && !chan_req.ready;
      if (flush_at != 0 && cycle == flush_at) begin
        flush <= 1'b1;
        $fwrite(event_file, "F %0d\n", cycle);
      end
      if (flush && cycle >= flush_at + flush_min && done_seen >= hold_job
          && !weight_out.valid && !done_out.valid) begin
        flush      <= 1'b0;
        flush_over <= 1'b1;
        free_from  <= cycle + free_wait;
        $fwrite(event_file, "E %0d\n", cycle);
      end
      // A new channel read during the flush is an error
      if (flush && chan_req.valid && !chan_offer_q) begin
        $display("tb_dlw: channel read offered during the flush at cycle %0d", cycle);
        errors++;
      end
      // The first job after a flush opens a slot, so it waits for a free buffer
      if (flush_over && free_buffers == 2'd0 && chan_req.valid && !chan_offer_q) begin
        $display("tb_dlw: channel read offered with no free buffer at cycle %0d", cycle);
        errors++;
      end
      if (flush_over && chan_data.valid && chan_data.ready && hold_job != 0
          && chan_data.data.tag == job_mem[0].tag) begin
        late_rows <= late_rows + 1;
      end
    end
  end

  final begin
    if (flush_at != 0) $display("tb_dlw: %0d late rows after the flush", late_rows);
  end

  // --------------------------------------------------------------------------
  // End of test and watchdog
  // --------------------------------------------------------------------------
  initial begin
    wait (rst_n === 1'b1 && cycle > 10);
    if (reset_at != 0) wait (restarted && rst_n === 1'b1);
    wait (done_seen >= expect_done);
    repeat (200) @(posedge clk);
    if (flush_at != 0) $fwrite(event_file, "L %0d\n", late_rows);
    if (rows_seen > NUM_ANT) begin
      $fwrite(event_file, "P %0d %0d\n", rows_seen / NUM_ANT, last_row_cycle - first_row_cycle);
      $display("tb_dlw: %0d PRBs, %0.2f cycles per PRB", rows_seen / NUM_ANT,
               real'(last_row_cycle - first_row_cycle + 1) / real'(rows_seen) * real'(NUM_ANT));
    end
    if (done_seen != expect_done) begin
      $display("tb_dlw: %0d done records, expected %0d", done_seen, expect_done);
      errors++;
    end
    $fclose(inv_file);
    $fclose(weight_file);
    $fclose(done_file);
    $fclose(event_file);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    wait (cycle > 0 && cycle == max_cycles);
    $display("tb_dlw: watchdog after %0d cycles, %0d of %0d done records", max_cycles, done_seen,
             expect_done);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
