// ============================================================================
// tb_inv.sv : zm_inv testbench with three clients and a result dump
// ============================================================================

module tb_inv;

  import zm_pkg::*;
  import zm_inv_pkg::*;

  parameter int unsigned NUM_LAYER = 16;

  localparam int unsigned MaxRequests = 1024;
  localparam int unsigned Entries = MaxLayer * (MaxLayer + 1) / 2;

  logic           clk = 1'b0;
  logic           rst_n;
  logic           feedback_burst;
  logic    [ 3:0] dl_share;
  logic    [15:0] pivot_min;
  ufloat_t        resid_bound;

  always #1 clk = !clk;

  zm_stream_if #(
      .payload_t(inv_req_t)
  ) client_if[3] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(inv_resp_t)
  ) result_if[2] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_inv #(
      .NUM_LAYER(NUM_LAYER)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dl_share      (dl_share),
      .feedback_burst(feedback_burst),
      .pivot_min     (pivot_min),
      .resid_bound   (resid_bound),
      .feedback_req  (client_if[0]),
      .firstpass_req (client_if[1]),
      .downlink_req  (client_if[2]),
      .ul_result     (result_if[0]),
      .dl_result     (result_if[1])
  );

  // Both result streams as arrays, uplink first
  logic      [1:0] result_valid;
  logic      [1:0] result_ready;
  logic      [1:0] result_last;
  inv_resp_t       result_data [2];

  for (genvar d = 0; d < 2; d++) begin : g_result
    assign result_valid[d]    = result_if[d].valid;
    assign result_last[d]     = result_if[d].last;
    assign result_data[d]     = result_if[d].data;
    assign result_if[d].ready = result_ready[d];
  end

  // ==========================================================================
  // Requests from requests.hex
  // ==========================================================================
  int unsigned        request_count;
  inv_tag_t           request_tag    [MaxRequests];
  logic        [ 4:0] request_layers [MaxRequests];
  logic        [ 7:0] request_exp    [MaxRequests];
  ufloat_t            request_load   [MaxRequests];
  logic        [15:0] request_scale  [MaxRequests] [MaxLayer];
  cplx16_t            request_gram   [MaxRequests] [ Entries];
  inv_mode_e          request_mode   [MaxRequests];
  logic        [ 2:0] request_factors[MaxRequests];

  task automatic load_requests();
    int fd;
    int code;
    int word  [8];
    int value;
    int other;
    fd = $fopen("requests.hex", "r");
    if (fd == 0) begin
      $display("TEST FAILED cannot open requests.hex");
      $finish;
    end
    request_count = 0;
    while (!$feof(
        fd
    )) begin
      int unsigned r;
      r = request_count;
      code = $fscanf(fd, "%h", word[0]);
      if (code != 1) break;
      for (int w = 1; w < 8; w++) begin
        code = $fscanf(fd, "%h", word[w]);
      end
      request_tag[r].client   = client_e'(word[0]);
      request_tag[r].job      = 8'(word[1]);
      request_tag[r].granule  = 10'(word[2]);
      request_tag[r].slot_buf = 1'(word[3]);
      request_layers[r]       = 5'(word[4]);
      request_exp[r]          = 8'(word[5]);
      request_load[r].mant    = 16'(word[6]);
      request_load[r].exp     = 8'(word[7]);
      for (int q = 0; q < MaxLayer; q++) begin
        code = $fscanf(fd, "%h", value);
        request_scale[r][q] = 16'(value);
      end
      for (int e = 0; e < Entries; e++) begin
        code = $fscanf(fd, "%h %h", value, other);
        request_gram[r][e].re = 16'(value);
        request_gram[r][e].im = 16'(other);
      end
      request_mode[r]    = INV_EXACT;
      request_factors[r] = 3'd1;
      request_count++;
    end
    $fclose(fd);
    load_modes();
  endtask

  // Without modes.hex every request is exact
  task automatic load_modes();
    int fd;
    int code;
    int mode;
    int factors;
    fd = $fopen("modes.hex", "r");
    if (fd == 0) return;
    for (int unsigned r = 0; r < request_count; r++) begin
      code = $fscanf(fd, "%h %h", mode, factors);
      if (code != 2) begin
        $display("TEST FAILED modes.hex has no line for request %0d", r);
        $finish;
      end
      request_mode[r]    = inv_mode_e'(mode[0]);
      request_factors[r] = 3'(factors);
    end
    $fclose(fd);
  endtask

  function automatic inv_req_t beat(int unsigned r, int unsigned p);
    int unsigned e;
    beat                 = '0;
    beat.tag             = request_tag[r];
    beat.num_layers      = request_layers[r];
    beat.inv_mode        = request_mode[r];
    beat.neumann_factors = request_factors[r];
    beat.gram_exp        = request_exp[r];
    beat.diag_load       = request_load[r];
    for (int q = 0; q < MaxLayer; q++) begin
      beat.layer_scale[q] = request_scale[r][q];
    end
    e = p * MaxLayer - p * (p - 1) / 2;
    for (int q = p; q < MaxLayer; q++) begin
      if (q < NUM_LAYER) begin
        beat.gram_row[q] = request_gram[r][e];
      end
      e++;
    end
  endfunction

  // ==========================================================================
  // Settings
  // ==========================================================================
  int unsigned valid_percent;
  int unsigned ready_percent;
  int unsigned max_cycles;
  int unsigned reset_cycle;
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int          accepted_fd;
  int          result_fd;
  int          settings_fd;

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
    if (!$value$plusargs("valid=%d", valid_percent)) valid_percent = 100;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("reset_at=%d", reset_cycle)) reset_cycle = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("burst=%d", burst_percent)) burst_percent = 0;
    void'($urandom(seed));
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ==========================================================================
  // Client drivers, requests in file order per client
  // ==========================================================================
  for (genvar c = 0; c < 3; c++) begin : g_client
    int unsigned current;
    int unsigned row;
    logic        taken;

    function automatic int unsigned find_next(int unsigned from);
      for (int unsigned r = from; r < request_count; r++) begin
        if (request_tag[r].client == client_e'(c)) return r;
      end
      return request_count;
    endfunction

    assign taken = client_if[c].valid && client_if[c].ready;

    // A request cut by reset is dropped and the next one is offered at once
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        int unsigned restart;
        restart = initial_reset ? find_next(0) : ((row != 0) ? find_next(current + 1) : current);
        current            <= restart;
        row                <= 0;
        client_if[c].valid <= (restart < request_count);
        client_if[c].data  <= beat(restart, 0);
        client_if[c].last  <= (NUM_LAYER == 1);
      end else if (!client_if[c].valid || taken) begin
        int unsigned next_row;
        int unsigned next_current;
        logic        go;
        next_row     = taken ? ((row == NUM_LAYER - 1) ? 0 : row + 1) : row;
        next_current = (taken && (row == NUM_LAYER - 1)) ? find_next(current + 1) : current;
        if (taken && (row == NUM_LAYER - 1)) begin
          $fdisplay(accepted_fd, "%0d", current);
        end
        go = (next_current < request_count) && (($urandom % 100) < valid_percent);
        row                <= next_row;
        current            <= next_current;
        client_if[c].valid <= go;
        client_if[c].data  <= beat(next_current, next_row);
        client_if[c].last  <= (next_row == NUM_LAYER - 1);
      end
    end
  end

  logic drivers_done;
  logic initial_reset;

  assign drivers_done = (g_client[0].current >= request_count)
                     && (g_client[1].current >= request_count)
                     && (g_client[2].current >= request_count);

  // ==========================================================================
  // Result monitor
  // ==========================================================================
  int unsigned result_count;
  int unsigned first_accept_cycle;
  int unsigned last_result_cycle;

  int unsigned burst_percent;

  // The rows of a result are written once its last row has arrived, so that
  // the two streams never interleave in the dump
  int unsigned expected_rows[2];
  string       held_rows    [2][$];

  always_ff @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      result_ready[d] <= ($urandom % 100) < ready_percent;
    end
    if ((cycle % 64) == 0) begin
      feedback_burst <= ($urandom % 100) < burst_percent;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < 2; d++) begin
        expected_rows[d] <= NUM_LAYER - 1;
        held_rows[d].delete();
      end
    end else begin
      for (int d = 0; d < 2; d++) begin
        if (result_valid[d] && result_ready[d]) begin
          inv_resp_t d_resp;
          string     line;
          d_resp = result_data[d];
          if (d_resp.row != 4'(expected_rows[d])) begin
            $display("TEST FAILED row %0d where %0d was expected", d_resp.row, expected_rows[d]);
            errors++;
          end
          if (result_last[d] != (d_resp.row == 0)) begin
            $display("TEST FAILED last flag on row %0d", d_resp.row);
            errors++;
          end
          if ((d_resp.tag.client == CLIENT_DOWNLINK) != (d == 1)) begin
            $display("TEST FAILED client %0d result on output %0d", d_resp.tag.client, d);
            errors++;
          end
          line = $sformatf("%x %x %x %x %x %x %x %x %x %x %x %x %x", d_resp.tag.client,
                           d_resp.tag.job, d_resp.tag.granule, d_resp.tag.slot_buf, d_resp.row,
                           d_resp.row_exp, d_resp.diag.mant, d_resp.diag.exp, d_resp.fallback,
                           d_resp.singular_count, d_resp.ill_conditioned, d_resp.residual.mant,
                           d_resp.residual.exp);
          for (int q = 0; q < MaxLayer; q++) begin
            line = {line, $sformatf(" %x %x", d_resp.x_row[q].re, d_resp.x_row[q].im)};
          end
          held_rows[d].push_back(line);
          if (d_resp.row == 0) begin
            foreach (held_rows[d][k]) $fwrite(result_fd, "%s\n", held_rows[d][k]);
            held_rows[d].delete();
            result_count      <= result_count + 1;
            last_result_cycle <= cycle;
            expected_rows[d]  <= NUM_LAYER - 1;
          end else begin
            expected_rows[d] <= expected_rows[d] - 1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int unsigned accept_cycles[$];

  always_ff @(posedge clk) begin
    if (rst_n && u_dut.advance) begin
      accept_cycles.push_back(cycle);
    end
  end

  initial begin
    errors        = 0;
    cycle         = 0;
    result_count  = 0;
    rst_n         = 1'b0;
    initial_reset = 1'b1;
    if (!$value$plusargs("share=%d", dl_share)) dl_share = 4'd4;
    if (!$value$plusargs("pivot_min=%h", pivot_min)) pivot_min = 16'h0004;
    resid_bound = '{exp: -8'sd3, mant: 16'h8000};
    load_requests();
    result_fd   = $fopen("results.hex", "w");
    settings_fd = $fopen("settings.txt", "w");
    $fdisplay(settings_fd, "pivot_min %h", pivot_min);
    $fdisplay(settings_fd, "resid_bound %h %h", resid_bound.mant, resid_bound.exp);
    $fclose(settings_fd);
    accepted_fd = $fopen("accepted.txt", "w");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    initial_reset = 1'b0;

    if (reset_cycle != 0) begin
      wait (cycle == reset_cycle);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) begin
        @(negedge clk);
        for (int c = 0; c < 3; c++) begin
          if (u_dut.client_ready[c]) begin
            $display("TEST FAILED ready during reset");
            errors++;
          end
        end
      end
      rst_n = 1'b1;
      $fdisplay(accepted_fd, "reset");
      $fdisplay(result_fd, "reset");
      $display("reset released at cycle %0d", cycle);
    end

    fork
      begin
        wait (drivers_done && (u_dut.in_flight_q[0] == 0) && (u_dut.in_flight_q[1] == 0)
              && (cycle > 20));
      end
      begin
        wait (cycle >= max_cycles);
        $display("TEST FAILED watchdog at cycle %0d with %0d of %0d results", cycle, result_count,
                 request_count);
        errors++;
      end
    join_any
    repeat (50) @(posedge clk);
    if (result_valid != '0) begin
      $display("TEST FAILED extra result");
      errors++;
    end
    report_rate();
    $display("downlink grants taken from waiting uplink requests: %0d", forced_grants);
    $fclose(result_fd);
    $fclose(accepted_fd);
    if (errors == 0) begin
      $display("TEST PASSED %0d results in %0d cycles", result_count, cycle);
    end else begin
      $display("TEST FAILED %0d errors", errors);
    end
    $finish;
  end

  task automatic report_rate();
    int unsigned n;
    n = accept_cycles.size();
    if (n > 20) begin
      $display("initiation interval: %0.2f cycles over %0d requests",
               real'(accept_cycles[n-1] - accept_cycles[10]) / real'(n - 11), n - 11);
    end
    if (n > 0) begin
      $display("latency of the first request: %0d cycles", first_result_latency);
    end
  endtask

  // Arbitration: priority order and the downlink share while it waits
  int unsigned passed;
  int unsigned share_limit;
  int unsigned forced_grants;

  assign share_limit = (dl_share == 0) ? 0 : dl_share - 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed <= 0;
      if (initial_reset) forced_grants <= 0;
    end else begin
      // Only requests that can start are offered, and the rules apply among them
      if (u_dut.advance) begin
        if ((u_dut.grant & ~u_dut.offer) != '0) begin
          $display("TEST FAILED grant to a request that cannot start");
          errors++;
        end
        if (u_dut.grant[1] && u_dut.offer[0]) begin
          $display("TEST FAILED first-pass request granted over a feedback request");
          errors++;
        end
        if (u_dut.grant[2] && (u_dut.offer[0] || u_dut.offer[1])
            && (feedback_burst || (passed < share_limit))) begin
          $display("TEST FAILED downlink granted ahead of its turn");
          errors++;
        end
        if (!u_dut.grant[2] && u_dut.offer[2] && !feedback_burst && (passed >= share_limit)) begin
          $display("TEST FAILED downlink passed over after %0d grants", passed);
          errors++;
        end
      end
      if (u_dut.advance && u_dut.grant[2] && (u_dut.offer[0] || u_dut.offer[1])) begin
        forced_grants <= forced_grants + 1;
      end
      if (!client_if[2].valid || feedback_burst || (u_dut.advance && u_dut.grant[2])) begin
        passed <= 0;
      end else if (u_dut.advance) begin
        passed <= passed + 1;
      end
    end
  end

  // Every reset release must take a request in its first cycle
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    if (rst_n && !rst_n_q && !u_dut.beat_valid) begin
      $display("TEST FAILED no request accepted in the first cycle after reset");
      errors++;
    end
  end

  int unsigned first_result_latency;
  logic        seen_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_first <= 1'b0;
    end else if ((result_valid != '0) && !seen_first && (accept_cycles.size() > 0)) begin
      seen_first           <= 1'b1;
      first_result_latency <= cycle - accept_cycles[0];
    end
  end

endmodule
