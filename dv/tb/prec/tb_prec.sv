// ============================================================================
// tb_prec.sv : zm_prec unit testbench
// ============================================================================

module tb_prec
  import zm_pkg::*;
  import zm_prec_pkg::*;
#(
    parameter int unsigned NUM_ANT    = 64,
    parameter int unsigned NUM_LAYER  = 16,
    parameter int unsigned NUM_SYMBOL = 3
);

  logic         clk;
  logic         rst_n;

  // --------------------------------------------------------------------------
  // Settings and vectors
  // --------------------------------------------------------------------------
  int unsigned  setting         [string];
  int unsigned  weight_count;
  int unsigned  symbol_count;
  int unsigned  out_stall;
  int unsigned  in_gap;
  int unsigned  weight_gap;
  int unsigned  abort_beat;
  int unsigned  abort_tag_value;
  int unsigned  reset_beat;
  int unsigned  weight_restart;
  int unsigned  symbol_restart;
  int unsigned  expect_beats;
  int unsigned  expect_events;
  int unsigned  max_cycles;
  int unsigned  symbol_wait;
  int unsigned  flush_weight;
  int unsigned  flush_beat;
  int unsigned  flush_cycles;

  weight_beat_t weight_mem      [$];
  logic         weight_last_mem [$];
  dl_beat_t     symbol_mem      [$];
  logic         symbol_last_mem [$];

  function automatic int unsigned get(input string name, input int unsigned fallback);
    if (setting.exists(name)) return setting[name];
    return fallback;
  endfunction

  initial begin
    int                                    file;
    string                                 name;
    int unsigned                           value;
    int unsigned                           field       [10];
    logic         [MaxLayer*CplxWidth-1:0] row;
    weight_beat_t                          beat;
    dl_beat_t                              symbol_beat;

    file = $fopen("tb_config.txt", "r");
    if (file == 0) $fatal(1, "TEST FAILED: no tb_config.txt");
    while ($fscanf(file, "%s %d", name, value) == 2) setting[name] = value;
    $fclose(file);
    weight_count    = get("weights", 0);
    symbol_count    = get("symbols", 0);
    out_stall       = get("out_stall", 0);
    in_gap          = get("in_gap", 0);
    weight_gap      = get("weight_gap", 0);
    abort_beat      = get("abort_beat", 0);
    abort_tag_value = get("abort_tag", 0);
    reset_beat      = get("reset_beat", 0);
    weight_restart  = get("weight_restart", 0);
    symbol_restart  = get("symbol_restart", 0);
    expect_beats    = get("expect_beats", 0);
    expect_events   = get("expect_events", 0);
    max_cycles      = get("max_cycles", 100000);
    symbol_wait     = get("symbol_wait", 0);
    flush_weight    = get("flush_weight", 0);
    flush_beat      = get("flush_beat", 0);
    flush_cycles    = get("flush_cycles", 0);

    file            = $fopen("weights.txt", "r");
    if (file == 0) $fatal(1, "TEST FAILED: no weights.txt");
    while ($fscanf(
        file,
        "%d %d %d %d %d %d %d %d %d %d %h",
        field[0],
        field[1],
        field[2],
        field[3],
        field[4],
        field[5],
        field[6],
        field[7],
        field[8],
        field[9],
        row
    ) == 11) begin
      beat.kind           = weight_kind_e'(field[0]);
      beat.job.tag        = TagWidth'(field[1]);
      beat.job.slot_num   = SlotNumWidth'(field[2]);
      beat.job.prb_start  = PrbWidth'(field[3]);
      beat.job.prb_count  = PrbWidth'(field[4]);
      beat.job.num_layers = LayerCntWidth'(field[5]);
      beat.job.aborted    = field[9][1];
      beat.prb            = PrbWidth'(field[6]);
      beat.antenna        = AntWidth'(field[7]);
      beat.exponent       = WeightExpWidth'(field[8]);
      beat.row            = row;
      weight_mem.push_back(beat);
      weight_last_mem.push_back(field[9][0]);
    end
    $fclose(file);

    file = $fopen("symbols.txt", "r");
    if (file == 0) $fatal(1, "TEST FAILED: no symbols.txt");
    while ($fscanf(
        file, "%d %d %d %h", field[0], field[1], field[2], row
    ) == 4) begin
      symbol_beat.user            = '0;
      symbol_beat.user.slot_start = field[0] != 0;
      symbol_beat.user.slot_num   = SlotNumWidth'(field[1]);
      symbol_beat.data            = row;
      symbol_mem.push_back(symbol_beat);
      symbol_last_mem.push_back(field[2] != 0);
    end
    $fclose(file);
    if (weight_mem.size() != weight_count || symbol_mem.size() != symbol_count) begin
      $fatal(1, "TEST FAILED: vector files are incomplete");
    end
  end

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  int unsigned cycle = 0;
  int unsigned reset_count;
  int unsigned epoch_beats;
  logic        restarted;
  int          out_file;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    out_file = $fopen("out.txt", "w");
    rst_n = 1'b0;
    restarted = 1'b0;
    reset_count = 5;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (reset_count > 0) begin
      reset_count <= reset_count - 1;
      if (reset_count == 1) rst_n <= 1'b1;
    end else if (reset_beat != 0 && !restarted && epoch_beats >= reset_beat) begin
      rst_n       <= 1'b0;
      restarted   <= 1'b1;
      reset_count <= 3;
      $fwrite(out_file, "R %0d\n", cycle);
    end
  end

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  zm_stream_if #(
      .payload_t(weight_beat_t)
  ) weight_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(dl_beat_t)
  ) dl_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(dliq_beat_t)
  ) dliq_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(prec_event_t)
  ) event_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic                    abort_valid;
  logic [    TagWidth-1:0] abort_tag;
  logic [SlotNumWidth-1:0] query_slot;
  logic                    query_queued;
  logic [             1:0] free_buffers;
  logic                    slot_seen;
  logic                    framing_error;
  logic                    slot_discard;
  logic                    flush;

  zm_prec #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LAYER (NUM_LAYER),
      .NUM_SYMBOL(NUM_SYMBOL)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .weight_in    (weight_in),
      .dl_in        (dl_in),
      .dliq_out     (dliq_out),
      .event_out    (event_out),
      .abort_valid  (abort_valid),
      .abort_tag    (abort_tag),
      .query_slot   (query_slot),
      .query_queued (query_queued),
      .free_buffers (free_buffers),
      .slot_seen    (slot_seen),
      .framing_error(framing_error),
      .slot_discard (slot_discard),
      .flush        (flush)
  );

  // --------------------------------------------------------------------------
  // Flush: the sources pause, the flush is held until every buffer is free,
  // and the sources then restart at the vectors after the flush
  // --------------------------------------------------------------------------
  int unsigned weight_index;
  int unsigned symbol_index;
  logic        pause;
  logic        flush_done;
  int unsigned flush_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      pause       <= 1'b0;
      flush       <= 1'b0;
      flush_done  <= 1'b0;
      flush_count <= 0;
    end else begin
      if (!pause && !flush_done && ((flush_weight != 0 && weight_index >= flush_weight)
                                    || (flush_beat != 0 && epoch_beats >= flush_beat))) begin
        pause <= 1'b1;
      end
      if (pause && !flush && !flush_done) begin
        flush_count <= flush_count + 1;
        if (flush_count == 3) begin
          flush       <= 1'b1;
          flush_count <= 0;
          $fwrite(out_file, "F %0d\n", cycle);
          $display("tb_prec: flush at cycle %0d, buffer states %0d %0d", cycle,
                   u_dut.buf_state[0], u_dut.buf_state[1]);
        end
      end
      if (flush) begin
        flush_count <= flush_count + 1;
        if (flush_count >= flush_cycles && u_dut.buf_state[0] == BUF_FREE
            && u_dut.buf_state[1] == BUF_FREE && !weight_in.valid && !dl_in.valid) begin
          flush      <= 1'b0;
          pause      <= 1'b0;
          flush_done <= 1'b1;
          $display("tb_prec: flush ended at cycle %0d", cycle);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Weight and symbol sources
  // --------------------------------------------------------------------------
  logic        abort_sent;
  logic        abort_fire;

  assign abort_fire = rst_n && abort_beat != 0 && !abort_sent && epoch_beats >= abort_beat;

  always @(posedge clk) begin
    int unsigned next;
    if (!rst_n) begin
      next = restarted ? weight_restart : 0;
      weight_index    <= next;
      weight_in.valid <= next < weight_count;
    end else begin
      next = weight_index + 32'(weight_in.valid && weight_in.ready);
      weight_index <= next;

      // Scheduler model: records not yet offered are marked as aborted before they are sent
      if (abort_fire) begin
        for (int unsigned i = next; i < weight_count; i++) begin
          if (weight_mem[i].kind == WEIGHT_JOB && weight_mem[i].job.tag == TagWidth'(abort_tag_value)
              && !(i == weight_index && weight_in.valid && !weight_in.ready)) begin
            weight_mem[i].job.aborted = 1'b1;
          end
        end
      end
      if (flush && !weight_in.valid && flush_count >= flush_cycles) begin
        next = weight_restart;
        weight_index <= next;
      end
      if (!weight_in.valid || weight_in.ready) begin
        weight_in.valid <= next < weight_count && $urandom_range(99) >= weight_gap && !pause
                        && !(flush_weight != 0 && !flush_done && next >= flush_weight);
      end
    end
  end

  always @(posedge clk) begin
    int unsigned next;
    if (!rst_n) begin
      next = restarted ? symbol_restart : 0;
      symbol_index <= next;
      dl_in.valid  <= next < symbol_count && symbol_wait == 0;
    end else begin
      next = symbol_index + 32'(dl_in.valid && dl_in.ready);
      symbol_index <= next;
      if (flush && !dl_in.valid && flush_count >= flush_cycles) begin
        next = symbol_restart;
        symbol_index <= next;
      end
      if (!dl_in.valid || dl_in.ready) begin
        dl_in.valid <= next < symbol_count && $urandom_range(99) >= in_gap && !pause
                    && weight_index + 32'(weight_in.valid && weight_in.ready) >= symbol_wait;
      end
    end
  end

  always_comb begin
    weight_in.data = weight_mem[weight_index%weight_count];
    weight_in.last = weight_last_mem[weight_index%weight_count];
    dl_in.data     = symbol_mem[symbol_index%symbol_count];
    dl_in.last     = symbol_last_mem[symbol_index%symbol_count];
  end

  // Scheduler model: a slot is queued until its last weight beat has been taken
  int last_weight_of[256];

  initial begin
    for (int s = 0; s < 256; s++) last_weight_of[s] = -1;
    wait (weight_mem.size() == weight_count);
    for (int i = 0; i < weight_count; i++) last_weight_of[weight_mem[i].job.slot_num] = i;
  end

  always_comb begin
    query_queued = last_weight_of[query_slot] >= 0
                && weight_index <= 32'(last_weight_of[query_slot]);
  end

  // --------------------------------------------------------------------------
  // Abort
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      abort_valid <= 1'b0;
      abort_sent  <= 1'b0;
    end else begin
      abort_valid <= abort_fire;
      abort_sent  <= abort_sent || abort_fire;
      if (abort_valid) begin
        $fwrite(out_file, "A %0d\n", cycle);
        $display("tb_prec: abort of tag %0d at cycle %0d, buffer states %0d %0d", abort_tag_value,
                 cycle, u_dut.buf_state[0], u_dut.buf_state[1]);
      end
    end
    abort_tag <= TagWidth'(abort_tag_value);
  end

  // --------------------------------------------------------------------------
  // Output and event sinks
  // --------------------------------------------------------------------------
  int unsigned event_total;
  int unsigned first_cycle;
  int unsigned last_cycle;
  int unsigned framing_total;
  int unsigned discard_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      dliq_out.ready  <= 1'b0;
      event_out.ready <= 1'b0;
      epoch_beats     <= 0;
      event_total     <= 0;
    end else begin
      dliq_out.ready  <= $urandom_range(99) >= out_stall;
      event_out.ready <= $urandom_range(99) >= out_stall;
      if (dliq_out.valid && dliq_out.ready) begin
        if (epoch_beats == 0) first_cycle <= cycle;
        last_cycle  <= cycle;
        epoch_beats <= epoch_beats + 1;
        $fwrite(out_file, "O %h %h %0d\n", dliq_out.data.data, dliq_out.data.user, dliq_out.last);
      end
      if (slot_seen) $fwrite(out_file, "S %0d\n", query_slot);
      if (event_out.valid && event_out.ready) begin
        event_total <= event_total + 1;
        $fwrite(out_file, "E %0d %0d %0d %0d\n", event_out.data.tag, event_out.data.slot_num,
                event_out.data.status, event_out.last);
      end
    end
  end

  always @(posedge clk) begin
    if (reset_count == 5) begin
      framing_total <= 0;
      discard_total <= 0;
    end else begin
      if (framing_error) framing_total <= framing_total + 1;
      if (slot_discard) discard_total <= discard_total + 1;
    end
  end

  // --------------------------------------------------------------------------
  // End of test and watchdog
  // --------------------------------------------------------------------------
  int unsigned settle;

  always @(posedge clk) begin
    if (rst_n && (reset_beat == 0 || restarted) && epoch_beats >= expect_beats
        && event_total >= expect_events) begin
      settle <= settle + 1;
    end else begin
      settle <= 0;
    end
    if (settle == 300) begin
      $fwrite(out_file, "C %0d %0d\n", first_cycle, last_cycle);
      $fwrite(out_file, "P %0d %0d\n", framing_total, discard_total);
      $fclose(out_file);
      $display("tb_prec: %0d beats in cycles %0d to %0d, %0d events", epoch_beats, first_cycle,
               last_cycle, event_total);
      $display("TEST PASSED");
      $finish;
    end
    if (cycle > max_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d, %0d beats, %0d events", cycle, epoch_beats,
               event_total);
      $fclose(out_file);
      $finish;
    end
  end

endmodule
