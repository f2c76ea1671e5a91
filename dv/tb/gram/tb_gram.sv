// ============================================================================
// tb_gram.sv : zm_gram unit testbench
// ============================================================================

module tb_gram
  import zm_pkg::*;
  import zm_gram_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
);

  localparam int unsigned MaxReq = 256;
  localparam int unsigned MaxRows = 1 << 17;
  localparam int unsigned RowBits = AxiDataWidth + 2;

  logic                                clk;
  logic                                rst_n;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  int unsigned                         ul_req_count;
  int unsigned                         dl_req_count;
  int unsigned                         ul_row_count;
  int unsigned                         dl_row_count;
  int unsigned                         expect_matrices;
  int unsigned                         expect_done;
  int unsigned                         req_gap;
  int unsigned                         row_gap;
  int unsigned                         gram_stall;
  int unsigned                         spill_stall;
  int unsigned                         store_stall;
  int unsigned                         done_stall;
  int unsigned                         share;
  int unsigned                         ul_hold_from;
  int unsigned                         ul_hold_cycles;
  int unsigned                         dl_hold_from;
  int unsigned                         dl_hold_cycles;
  int unsigned                         reset_at;
  int unsigned                         ul_restart_req;
  int unsigned                         ul_restart_row;
  int unsigned                         dl_restart_req;
  int unsigned                         dl_restart_row;
  int unsigned                         max_cycles;
  int unsigned                         drain_cycles;

  logic        [$bits(gram_req_t)-1:0] ul_req_mem      [ MaxReq];
  logic        [$bits(gram_req_t)-1:0] dl_req_mem      [ MaxReq];
  logic        [          RowBits-1:0] ul_row_mem      [MaxRows];
  logic        [          RowBits-1:0] dl_row_mem      [MaxRows];

  int unsigned                         setting         [string];

  // Settings come from the generator's file, plusargs override them
  function automatic int unsigned plus_int(input string name, input int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    if (setting.exists(name)) return setting[name];
    return fallback;
  endfunction

  initial begin
    int    file;
    string name;
    int unsigned value;
    file = $fopen("tb_config.txt", "r");
    if (file != 0) begin
      while ($fscanf(
          file, "%s %d", name, value
      ) == 2) begin
        setting[name] = value;
      end
      $fclose(file);
    end
    ul_req_count    = plus_int("ul_req", 0);
    dl_req_count    = plus_int("dl_req", 0);
    ul_row_count    = plus_int("ul_rows", 0);
    dl_row_count    = plus_int("dl_rows", 0);
    expect_matrices = plus_int("matrices", 0);
    expect_done     = plus_int("done", 0);
    req_gap         = plus_int("req_gap", 0);
    row_gap         = plus_int("row_gap", 0);
    gram_stall      = plus_int("gram_stall", 0);
    spill_stall     = plus_int("spill_stall", 0);
    store_stall     = plus_int("store_stall", 0);
    done_stall      = plus_int("done_stall", 0);
    share           = plus_int("share", 4);
    ul_hold_from    = plus_int("ul_hold_from", 0);
    ul_hold_cycles  = plus_int("ul_hold_cycles", 0);
    dl_hold_from    = plus_int("dl_hold_from", 0);
    dl_hold_cycles  = plus_int("dl_hold_cycles", 0);
    reset_at        = plus_int("reset_at", 0);
    ul_restart_req  = plus_int("ul_restart_req", 0);
    ul_restart_row  = plus_int("ul_restart_row", 0);
    dl_restart_req  = plus_int("dl_restart_req", 0);
    dl_restart_row  = plus_int("dl_restart_row", 0);
    max_cycles      = plus_int("max_cycles", 200000);
    drain_cycles    = plus_int("drain", 400);
    if (ul_req_count > 0) $readmemh("ul_req.hex", ul_req_mem);
    if (dl_req_count > 0) $readmemh("dl_req.hex", dl_req_mem);
    if (ul_row_count > 0) $readmemh("ul_rows.hex", ul_row_mem);
    if (dl_row_count > 0) $readmemh("dl_rows.hex", dl_row_mem);
  end

  // --------------------------------------------------------------------------
  // Clock, reset and cycle count
  // --------------------------------------------------------------------------
  int unsigned cycle;
  logic        restarted;
  int          gram_file;
  int          store_file;
  int          done_file;
  int          event_file;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    cycle     = 0;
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
      .payload_t(gram_req_t)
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
      .payload_t(gram_req_t)
  ) dl_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(rd_data_t)
  ) dl_rows (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(gram_beat_t)
  ) ul_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(gram_beat_t)
  ) dl_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(gram_beat_t)
  ) spill_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(gram_done_t)
  ) store_done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(StoreAddrWidth),
      .DATA_WIDTH(StoreWidth)
  ) chan_store (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_gram #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .dl_share  (4'(share)),
      .ul_req    (ul_req),
      .ul_rows   (ul_rows),
      .dl_req    (dl_req),
      .dl_rows   (dl_rows),
      .ul_out    (ul_out),
      .spill_out (spill_out),
      .dl_out    (dl_out),
      .chan_store(chan_store),
      .store_done(store_done)
  );

  // --------------------------------------------------------------------------
  // Sources, valid held until taken
  // --------------------------------------------------------------------------
  int unsigned ul_req_index;
  int unsigned dl_req_index;
  int unsigned ul_row_index;
  int unsigned dl_row_index;

  function automatic logic offer(input int unsigned index, input int unsigned count,
                                 input int unsigned gap);
    return index < count && $urandom_range(99) >= gap;
  endfunction

  always_ff @(posedge clk) begin
    int unsigned next_ul_req;
    int unsigned next_dl_req;
    int unsigned next_ul_row;
    int unsigned next_dl_row;
    if (!rst_n) begin
      next_ul_req = restarted ? ul_restart_req : 0;
      next_dl_req = restarted ? dl_restart_req : 0;
      next_ul_row = restarted ? ul_restart_row : 0;
      next_dl_row = restarted ? dl_restart_row : 0;
      ul_req_index  <= next_ul_req;
      dl_req_index  <= next_dl_req;
      ul_row_index  <= next_ul_row;
      dl_row_index  <= next_dl_row;
      // Offered during reset so that the first cycle after it carries a request
      ul_req.valid  <= next_ul_req < ul_req_count;
      dl_req.valid  <= next_dl_req < dl_req_count;
      ul_rows.valid <= next_ul_row < ul_row_count;
      dl_rows.valid <= next_dl_row < dl_row_count;
    end else begin
      next_ul_req = ul_req_index + 32'(ul_req.valid && ul_req.ready);
      next_dl_req = dl_req_index + 32'(dl_req.valid && dl_req.ready);
      next_ul_row = ul_row_index + 32'(ul_rows.valid && ul_rows.ready);
      next_dl_row = dl_row_index + 32'(dl_rows.valid && dl_rows.ready);
      ul_req_index <= next_ul_req;
      dl_req_index <= next_dl_req;
      ul_row_index <= next_ul_row;
      dl_row_index <= next_dl_row;
      if (!ul_req.valid || ul_req.ready) ul_req.valid <= offer(next_ul_req, ul_req_count, req_gap);
      if (!dl_req.valid || dl_req.ready) dl_req.valid <= offer(next_dl_req, dl_req_count, req_gap);
      if (!ul_rows.valid || ul_rows.ready)
        ul_rows.valid <= offer(next_ul_row, ul_row_count, row_gap);
      if (!dl_rows.valid || dl_rows.ready)
        dl_rows.valid <= offer(next_dl_row, dl_row_count, row_gap);
    end
  end

  assign ul_req.data = ul_req_mem[ul_req_index%MaxReq];
  assign dl_req.data = dl_req_mem[dl_req_index%MaxReq];
  assign ul_req.last = 1'b1;
  assign dl_req.last = 1'b1;

  always_comb begin
    rd_data_t ul_beat;
    rd_data_t dl_beat;
    ul_beat.data  = ul_row_mem[ul_row_index%MaxRows][AxiDataWidth-1:0];
    ul_beat.error = ul_row_mem[ul_row_index%MaxRows][AxiDataWidth];
    ul_beat.tag   = '0;
    dl_beat.data  = dl_row_mem[dl_row_index%MaxRows][AxiDataWidth-1:0];
    dl_beat.error = dl_row_mem[dl_row_index%MaxRows][AxiDataWidth];
    dl_beat.tag   = '0;
    ul_rows.data  = ul_beat;
    dl_rows.data  = dl_beat;
  end

  assign ul_rows.last = ul_row_mem[ul_row_index%MaxRows][AxiDataWidth+1];
  assign dl_rows.last = 1'b0;

  // --------------------------------------------------------------------------
  // Sinks with random back-pressure
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    ul_out.ready     <= $urandom_range(99) >= gram_stall
                     && !(cycle >= ul_hold_from && cycle < ul_hold_from + ul_hold_cycles);
    dl_out.ready     <= $urandom_range(99) >= gram_stall
                     && !(cycle >= dl_hold_from && cycle < dl_hold_from + dl_hold_cycles);
    spill_out.ready  <= $urandom_range(99) >= spill_stall;
    store_done.ready <= $urandom_range(99) >= done_stall;
    chan_store.gnt   <= $urandom_range(99) >= store_stall;
  end

  assign chan_store.rvalid = 1'b0;
  assign chan_store.rdata  = '0;

  // --------------------------------------------------------------------------
  // Dumps
  // --------------------------------------------------------------------------
  int unsigned matrices_seen;
  logic        dl_offered_q;
  int unsigned done_seen;
  int unsigned errors;
  int unsigned first_last_cycle;
  int unsigned last_last_cycle;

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
    gram_file     = $fopen("gram.txt", "w");
    store_file    = $fopen("store.txt", "w");
    done_file     = $fopen("done.txt", "w");
    event_file    = $fopen("events.txt", "w");
    matrices_seen = 0;
    done_seen     = 0;
    errors        = 0;
  end

  task automatic dump_beat(input int port, input gram_beat_t beat, input logic last);
    $fwrite(gram_file, "G %0d %0d %0d %h\n", cycle, port, last, beat);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (ul_out.valid && ul_out.ready) begin
        dump_beat(0, ul_out.data, ul_out.last);
        if (ul_out.last) begin
          matrices_seen++;
          if (matrices_seen == 1) first_last_cycle = cycle;
          last_last_cycle = cycle;
        end
      end
      if (dl_out.valid && dl_out.ready) begin
        dump_beat(0, dl_out.data, dl_out.last);
        if (dl_out.last) begin
          matrices_seen++;
          if (matrices_seen == 1) first_last_cycle = cycle;
          last_last_cycle = cycle;
        end
      end
      // Grants with the offered requests, and a downlink offer withdrawn
      if (u_dut.advance) begin
        $fwrite(event_file, "A %0d %0d %0d %0d\n", cycle, u_dut.arb_grant[1],
                u_dut.arb_request[0], u_dut.arb_request[1]);
      end else if (dl_offered_q && !u_dut.arb_request[1]) begin
        $fwrite(event_file, "W %0d\n", cycle);
      end
      dl_offered_q <= u_dut.arb_request[1];
      if (spill_out.valid && spill_out.ready) begin
        dump_beat(1, spill_out.data, spill_out.last);
      end
      if (chan_store.req && chan_store.gnt) begin
        if (!chan_store.write) begin
          $display("tb_gram: channel store read at cycle %0d", cycle);
          errors++;
        end
        $fwrite(store_file, "C %0d %0d %h\n", cycle, chan_store.addr, chan_store.wdata);
      end
      if (store_done.valid && store_done.ready) begin
        $fwrite(done_file, "D %0d %h\n", cycle, store_done.data);
        done_seen++;
      end
    end else if (restarted) begin
      matrices_seen = 0;
      done_seen     = 0;
    end
    if (restarted && rst_n && !$past(
            rst_n
        ) && ul_req_index < ul_req_count && !(ul_req.valid && ul_req.ready)) begin
      $display("tb_gram: request not taken in the first cycle after reset");
      errors++;
    end
  end

  // --------------------------------------------------------------------------
  // Handshake rules at the unit boundary
  // --------------------------------------------------------------------------
  property held(logic valid, logic ready, logic [1023:0] data);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  assert property (held(ul_out.valid, ul_out.ready, 1024'(ul_out.data)))
  else begin
    errors++;
    $error("ul_out changed while stalled");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   ul_out.valid |-> ul_out.data.tag.client == CLIENT_FIRSTPASS)
  else begin
    errors++;
    $error("ul_out carries a matrix of client %0d", ul_out.data.tag.client);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   dl_out.valid |-> dl_out.data.tag.client == CLIENT_DOWNLINK)
  else begin
    errors++;
    $error("dl_out carries a matrix of client %0d", dl_out.data.tag.client);
  end
  assert property (held(dl_out.valid, dl_out.ready, 1024'(dl_out.data)))
  else begin
    errors++;
    $error("dl_out changed while stalled");
  end
  assert property (held(spill_out.valid, spill_out.ready, 1024'(spill_out.data)))
  else begin
    errors++;
    $error("spill_out changed while stalled");
  end
  assert property (held(store_done.valid, store_done.ready, 1024'(store_done.data)))
  else begin
    errors++;
    $error("store_done changed while stalled");
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   chan_store.req && !chan_store.gnt |=> chan_store.req
                   && $stable(
      chan_store.addr
  ) && $stable(
      chan_store.wdata
  ))
  else begin
    errors++;
    $error("channel store request changed while stalled");
  end
  assert property (@(posedge clk) !rst_n |-> !ul_req.ready && !dl_req.ready
                   && !ul_rows.ready && !dl_rows.ready)
  else begin
    errors++;
    $error("input ready during reset");
  end
  assert property (@(posedge clk) !rst_n |-> !ul_out.valid && !dl_out.valid && !spill_out.valid
                   && !store_done.valid && !chan_store.req)
  else begin
    errors++;
    $error("output valid during reset");
  end

  // --------------------------------------------------------------------------
  // End of test and watchdog
  // --------------------------------------------------------------------------
  initial begin
    wait (rst_n === 1'b1 && cycle > 10);
    if (reset_at != 0) wait (restarted && rst_n === 1'b1);
    wait (matrices_seen >= expect_matrices && done_seen >= expect_done);
    repeat (drain_cycles) @(posedge clk);
    if (matrices_seen > 1) begin
      $fwrite(event_file, "P %0d %0d\n", matrices_seen - 1, last_last_cycle - first_last_cycle);
      $display("tb_gram: %0d matrices, %0.2f cycles per granule", matrices_seen,
               real'(last_last_cycle - first_last_cycle) / real'(matrices_seen - 1));
    end
    if (matrices_seen != expect_matrices || done_seen != expect_done) begin
      $display("tb_gram: %0d matrices and %0d done beats, expected %0d and %0d", matrices_seen,
               done_seen, expect_matrices, expect_done);
      errors++;
    end
    $fclose(gram_file);
    $fclose(store_file);
    $fclose(done_file);
    $fclose(event_file);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    wait (cycle > 0 && cycle == max_cycles);
    $display("tb_gram: watchdog after %0d cycles, %0d of %0d matrices", max_cycles, matrices_seen,
             expect_matrices);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
