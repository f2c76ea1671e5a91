// ============================================================================
// tb_sched_dl.sv : downlink job queue testbench with partner models
// ============================================================================

module tb_sched_dl
  import zm_pkg::*;
  import zm_dlw_pkg::dlw_job_t;
  import zm_dlw_pkg::dlw_done_t;
  import zm_prec_pkg::prec_event_t;
  import zm_prec_pkg::slot_older;
;

  logic        clk = 1'b0;
  logic        rst_n;
  int unsigned cycle;
  int unsigned errors;
  string       test_name;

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

  // --------------------------------------------------------------------------
  // Streams and the unit
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(zm_dma_pkg::desc_item_t)) dl_desc (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dlw_job_t)) job_out (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dlw_done_t)) dlw_done (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(prec_event_t)) prec_event (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(cpl_rec_t)) cpl (.clk(clk), .rst_n(rst_n));

  logic                    weight_job_taken;
  logic [    TagWidth-1:0] weight_job_tag;
  logic                    head_start;
  logic [SlotNumWidth-1:0] query_slot;
  logic                    query_queued;
  logic                    slot_seen;
  logic                    abort_all;
  logic                    abort_tag_valid;
  logic [    TagWidth-1:0] abort_tag;
  logic                    abort_out_valid;
  logic [    TagWidth-1:0] abort_out_tag;
  logic                    flush_req;
  logic                    ul_flush_done;
  logic                    flush_done;
  logic                    dl_idle;
  logic                    ev_dl_job_done;
  logic                    dlw_slot_open;

  zm_sched_dl u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .dl_desc         (dl_desc),
      .job_out         (job_out),
      .dlw_done        (dlw_done),
      .prec_event      (prec_event),
      .dlw_slot_open   (dlw_slot_open),
      .weight_job_taken(weight_job_taken),
      .weight_job_tag  (weight_job_tag),
      .head_start      (head_start),
      .query_slot      (query_slot),
      .query_queued    (query_queued),
      .slot_seen       (slot_seen),
      .cpl             (cpl),
      .cpl_room        (1'b1),
      .abort_all       (abort_all),
      .abort_tag_valid (abort_tag_valid),
      .abort_tag       (abort_tag),
      .abort_out_valid (abort_out_valid),
      .abort_out_tag   (abort_out_tag),
      .flush_req       (flush_req),
      .ul_flush_done   (ul_flush_done),
      .flush_done      (flush_done),
      .dl_idle         (dl_idle),
      .ev_dl_job_done  (ev_dl_job_done)
  );

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // --------------------------------------------------------------------------
  // Descriptor source
  // --------------------------------------------------------------------------
  zm_dma_pkg::desc_item_t desc_queue[$];

  function automatic zm_dma_pkg::desc_item_t make_desc(int tag, int slot, int prb_start,
                                                       int prb_count, bit last,
                                                       status_e status = ST_OK);
    dl_desc_t desc;
    desc                 = '0;
    desc.desc_type       = DESC_DL_JOB;
    desc.tag             = 8'(tag);
    desc.slot_num        = 8'(slot);
    desc.last_in_slot    = last;
    desc.inv_mode        = INV_EXACT;
    desc.prb_start       = 9'(prb_start);
    desc.prb_count       = 9'(prb_count);
    desc.num_layers      = 5'd4;
    desc.neumann_factors = 3'd1;
    desc.alpha_mant      = 16'h8000;
    desc.alpha_exp       = -8'sd4;
    desc.chan_exp        = 8'sd2;
    desc.layer_power     = {16{16'h4000}};
    desc.chan_addr       = 64'h1000_0000 + 64'(tag) * 64'h1_0000;
    return '{status: status, desc: desc};
  endfunction

  task automatic post(int tag, int slot, int prb_start, int prb_count, bit last,
                      status_e status = ST_OK);
    desc_queue.push_back(make_desc(tag, slot, prb_start, prb_count, last, status));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      dl_desc.valid <= 1'b0;
    end else begin
      if (dl_desc.valid && dl_desc.ready) dl_desc.valid <= 1'b0;
      if ((!dl_desc.valid || dl_desc.ready) && desc_queue.size() != 0) begin
        dl_desc.valid <= 1'b1;
        dl_desc.data  <= desc_queue.pop_front();
      end
    end
  end

  assign dl_desc.last = 1'b1;

  // --------------------------------------------------------------------------
  // Weight unit model: takes jobs, loads their records, sends done records
  // --------------------------------------------------------------------------
  bit          dlw_stall;
  int unsigned done_delay;
  dlw_job_t    dlw_jobs       [$];
  int unsigned dlw_take_cycles[$];
  dlw_job_t    taken_jobs     [$];
  bit          error_tags     [int];
  int          aborted_tags   [int];
  dlw_job_t    loaded_jobs    [$];

  assign job_out.ready = rst_n && !dlw_stall;

  // The slot of the last job taken stays open until a job with last_in_slot or a flush
  always @(posedge clk) begin
    if (!rst_n || flush_req) dlw_slot_open <= 1'b0;
    else if (job_out.valid && job_out.ready) dlw_slot_open <= !job_out.data.last_in_slot;
  end

  // A job is aborted in the model when it comes with aborted set or by an abort
  // passed on after it was taken, and its aborted field holds the mark
  always @(posedge clk) begin
    if (rst_n && job_out.valid && job_out.ready) begin
      dlw_jobs.push_back(job_out.data);
      dlw_take_cycles.push_back(cycle);
      taken_jobs.push_back(job_out.data);
    end
    if (rst_n && abort_out_valid) begin
      aborted_tags[int'(abort_out_tag)] = cycle;
      foreach (loaded_jobs[i]) if (loaded_jobs[i].tag == abort_out_tag) loaded_jobs[i].aborted = 1'b1;
    end
  end

  initial begin
    dlw_job_t    job;
    int unsigned taken;
    weight_job_taken = 1'b0;
    weight_job_tag   = '0;
    dlw_done.valid   = 1'b0;
    dlw_done.last    = 1'b1;
    dlw_done.data    = '0;
    forever begin
      @(posedge clk);
      if (dlw_jobs.size() != 0 && !dlw_stall) begin
        job   = dlw_jobs.pop_front();
        taken = dlw_take_cycles.pop_front();
        repeat (3) @(posedge clk);
        // The precoder drops the job records of a flush, so they are not loaded
        if (!flush_req) begin
          weight_job_taken <= 1'b1;
          weight_job_tag   <= job.tag;
          @(posedge clk);
          weight_job_taken <= 1'b0;
          job.aborted = job.aborted ||
              (aborted_tags.exists(int'(job.tag)) && aborted_tags[int'(job.tag)] >= taken);
          loaded_jobs.push_back(job);
        end else begin
          @(posedge clk);
        end
        repeat (done_delay) @(posedge clk);
        dlw_done.valid               <= 1'b1;
        dlw_done.data.tag            <= job.tag;
        dlw_done.data.slot_num       <= job.slot_num;
        dlw_done.data.error          <= error_tags.exists(int'(job.tag));
        dlw_done.data.singular_count <= 16'(job.tag);
        dlw_done.data.residual_count <= 16'(job.tag) + 16'd1;
        dlw_done.data.fallback_count <= 16'd2;
        do @(posedge clk); while (!dlw_done.ready);
        dlw_done.valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Precoder model: slot starts and completion events
  // --------------------------------------------------------------------------
  prec_event_t event_queue[$];
  int unsigned flush_event_delay;
  int unsigned last_event_cycle;

  assign prec_event.last = 1'b1;

  // A flush releases every loaded job as ABORTED, after a chosen delay
  initial begin
    flush_event_delay = 1;
    forever begin
      @(posedge flush_req);
      repeat (flush_event_delay) @(posedge clk);
      foreach (loaded_jobs[i]) begin
        event_queue.push_back('{tag: loaded_jobs[i].tag, slot_num: loaded_jobs[i].slot_num,
                                status: ST_ABORTED});
      end
      loaded_jobs.delete();
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      prec_event.valid <= 1'b0;
    end else begin
      if (prec_event.valid && prec_event.ready) last_event_cycle <= cycle;
      if (prec_event.valid && prec_event.ready) prec_event.valid <= 1'b0;
      if ((!prec_event.valid || prec_event.ready) && event_queue.size() != 0) begin
        prec_event.valid <= 1'b1;
        prec_event.data  <= event_queue.pop_front();
      end
    end
  end

  // A slot start waits while jobs of it or of an older slot are still to be
  // loaded, then the loaded jobs of older slots end as SLOT_MISSING and those
  // of the slot itself as OK, or ABORTED when they were aborted. A job with a
  // failed channel read ends as AXI_ERROR, and the other jobs of a slot with
  // such a job or an aborted one as INPUT_ERROR.
  task automatic start_slot(int slot, output bit loaded_all);
    dlw_job_t kept[$];
    bit       slot_failed;
    @(negedge clk);
    head_start = 1'b1;
    query_slot = 8'(slot);
    @(posedge clk);
    while (query_queued) @(posedge clk);
    @(negedge clk);
    slot_seen = 1'b1;
    @(negedge clk);
    slot_seen  = 1'b0;
    head_start = 1'b0;
    loaded_all  = 1'b1;
    slot_failed = 1'b0;
    foreach (loaded_jobs[i]) begin
      if (loaded_jobs[i].slot_num == 8'(slot) &&
          (error_tags.exists(int'(loaded_jobs[i].tag)) || loaded_jobs[i].aborted)) begin
        slot_failed = 1'b1;
      end
    end
    foreach (dlw_jobs[i]) begin
      if (dlw_jobs[i].slot_num == 8'(slot) || slot_older(dlw_jobs[i].slot_num, 8'(slot))) begin
        loaded_all = 1'b0;
      end
    end
    foreach (loaded_jobs[i]) begin
      if (loaded_jobs[i].slot_num == 8'(slot) || slot_older(loaded_jobs[i].slot_num, 8'(slot))) begin
        event_queue.push_back('{
            tag: loaded_jobs[i].tag,
            slot_num: loaded_jobs[i].slot_num,
            status: loaded_jobs[i].aborted ? ST_ABORTED :
                    loaded_jobs[i].slot_num != 8'(slot) ? ST_SLOT_MISSING :
                    error_tags.exists(int'(loaded_jobs[i].tag)) ? ST_AXI_ERROR :
                    slot_failed ? ST_INPUT_ERROR : ST_OK
        });
      end else begin
        kept.push_back(loaded_jobs[i]);
      end
    end
    loaded_jobs = kept;
  endtask

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  cpl_rec_t    records   [$];
  int unsigned job_done_events;

  assign cpl.ready = rst_n && (cycle % 3 != 0);

  always @(posedge clk) begin
    if (rst_n && cpl.valid && cpl.ready) records.push_back(cpl.data);
    if (rst_n && ev_dl_job_done) job_done_events++;
  end

  task automatic expect_record(int tag, status_e status, int timeout = 200);
    int found;
    found = -1;
    for (int t = 0; t < timeout && found < 0; t++) begin
      foreach (records[i]) begin
        if (found < 0 && records[i].tag == 8'(tag)) found = i;
      end
      if (found < 0) @(posedge clk);
    end
    if (found < 0) begin
      fail($sformatf("no record for tag %0d, expected %s", tag, status.name()));
      return;
    end
    if (records[found].status != status) begin
      fail($sformatf("tag %0d ended %s, expected %s", tag, records[found].status.name(),
                     status.name()));
    end
    if (records[found].desc_type != DESC_DL_CPL) begin
      fail($sformatf("tag %0d record type %0h", tag, records[found].desc_type));
    end
    if (status == ST_OK && (records[found].singular_count != 16'(tag) ||
                            records[found].residual_count != 16'(tag) + 16'd1 ||
                            records[found].fallback_count != 16'd2)) begin
      fail($sformatf("tag %0d counts %0d %0d %0d", tag, records[found].singular_count,
                     records[found].residual_count, records[found].fallback_count));
    end
    records.delete(found);
  endtask

  task automatic expect_job(int tag, bit last);
    int found;
    found = -1;
    foreach (taken_jobs[i]) if (found < 0 && taken_jobs[i].tag == 8'(tag)) found = i;
    if (found < 0) begin
      fail($sformatf("job %0d never reached the weight unit", tag));
      return;
    end
    if (taken_jobs[found].last_in_slot != last) begin
      fail($sformatf("job %0d last_in_slot %0b, expected %0b", tag,
                     taken_jobs[found].last_in_slot, last));
    end
    if (taken_jobs[found].chan_addr != 64'h1000_0000 + 64'(tag) * 64'h1_0000 ||
        taken_jobs[found].alpha.mant != 16'h8000 || taken_jobs[found].alpha.exp != -8'sd4) begin
      fail($sformatf("job %0d fields differ from its descriptor", tag));
    end
    taken_jobs.delete(found);
  endtask

  // The jobs taken so far, in the order given, with their last_in_slot flags
  task automatic expect_sequence(int tags[$], bit lasts[$]);
    if (taken_jobs.size() != tags.size()) begin
      fail($sformatf("%0d jobs reached the weight unit, expected %0d", taken_jobs.size(),
                     tags.size()));
    end
    foreach (tags[i]) begin
      if (i < taken_jobs.size() &&
          (taken_jobs[i].tag != 8'(tags[i]) || taken_jobs[i].last_in_slot != lasts[i])) begin
        fail($sformatf("job %0d taken is tag %0d last %0b, expected tag %0d last %0b", i,
                       taken_jobs[i].tag, taken_jobs[i].last_in_slot, tags[i], lasts[i]));
      end
    end
    taken_jobs.delete();
  endtask

  // An aborted job sent to close or fail its slot carries aborted and is never aborted by tag
  task automatic expect_aborted_flags(int tags[$]);
    foreach (taken_jobs[i]) begin
      bit want;
      want = 1'b0;
      foreach (tags[j]) if (taken_jobs[i].tag == 8'(tags[j])) want = 1'b1;
      if (taken_jobs[i].aborted != want) begin
        fail($sformatf("job %0d sent with aborted %0b, expected %0b", taken_jobs[i].tag,
                       taken_jobs[i].aborted, want));
      end
    end
  endtask

  task automatic expect_no_job(int tag);
    foreach (taken_jobs[i]) begin
      if (taken_jobs[i].tag == 8'(tag)) fail($sformatf("aborted job %0d was sent", tag));
    end
  endtask

  // Inputs of the unit change on the falling edge
  task automatic set_stall(bit value);
    @(negedge clk);
    dlw_stall = value;
  endtask

  task automatic settle(int cycles = 60);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic pulse_abort(int tag, bit every);
    @(negedge clk);
    abort_all       = every;
    abort_tag_valid = !every;
    abort_tag       = 8'(tag);
    @(negedge clk);
    abort_all       = 1'b0;
    abort_tag_valid = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  task automatic scenario_basic();
    bit loaded;
    post(1, 10, 0, 10, 1'b0);
    post(2, 10, 10, 10, 1'b1);
    post(3, 11, 0, 273, 1'b0);
    settle();
    expect_job(1, 1'b0);
    expect_job(2, 1'b1);
    if (taken_jobs.size() != 0) fail("the open slot 11 was sent before it closed");
    start_slot(10, loaded);
    if (!loaded) fail("slot 10 started before its weights were loaded");
    expect_record(1, ST_OK);
    expect_record(2, ST_OK);
    // Slot 11 closes at its own slot start
    start_slot(11, loaded);
    if (!loaded) fail("slot 11 started before its weights were loaded");
    expect_job(3, 1'b1);
    expect_record(3, ST_OK);
  endtask

  task automatic scenario_reject();
    bit loaded;
    post(3, 12, 0, 0, 1'b0, ST_REJ_PRB);
    post(4, 12, 0, 5, 1'b0);
    post(4, 12, 100, 5, 1'b0);
    post(5, 12, 3, 4, 1'b0);
    post(6, 12, 10, 2, 1'b1);
    post(7, 12, 20, 1, 1'b0);
    post(8, 11, 0, 1, 1'b0);
    settle();
    expect_record(3, ST_REJ_PRB);
    expect_record(4, ST_REJ_DUPLICATE);
    expect_record(5, ST_REJ_OVERLAP);
    expect_record(7, ST_REJ_LAST);
    expect_record(8, ST_REJ_SLOT_DONE);
    start_slot(12, loaded);
    expect_record(4, ST_OK);
    expect_record(6, ST_OK);
    expect_job(4, 1'b0);
    expect_job(6, 1'b1);
    post(9, 12, 40, 1, 1'b1);
    for (int j = 0; j < MaxJobPerSlot; j++) post(100 + j, 14, j, 1, 1'b0);
    post(140, 14, 100, 1, 1'b0);
    settle(300);
    expect_record(9, ST_REJ_SLOT_DONE);
    expect_record(140, ST_REJ_JOB_COUNT);
    start_slot(14, loaded);
    if (!loaded) fail("slot 14 started before its weights were loaded");
    for (int j = 0; j < MaxJobPerSlot; j++) begin
      expect_job(100 + j, j == MaxJobPerSlot - 1);
      expect_record(100 + j, ST_OK, 400);
    end
  endtask

  task automatic scenario_abort();
    bit loaded;
    // Job 19 is offered when the weight unit stalls, and job 20 behind it is
    // aborted in the queue
    set_stall(1'b1);
    post(19, 16, 8, 4, 1'b0);
    post(20, 16, 0, 4, 1'b0);
    post(21, 16, 4, 4, 1'b1);
    settle(20);
    pulse_abort(20, 1'b0);
    expect_record(20, ST_ABORTED);
    set_stall(1'b0);
    settle();
    expect_aborted_flags('{20});
    expect_sequence('{19, 20, 21}, '{1'b0, 1'b0, 1'b1});
    start_slot(16, loaded);
    expect_record(19, ST_INPUT_ERROR);
    expect_record(21, ST_INPUT_ERROR);
    // Abort of every job while one is in the weight unit
    post(22, 17, 0, 4, 1'b1);
    settle();
    pulse_abort(0, 1'b1);
    expect_record(22, ST_ABORTED, 20);
    if (!aborted_tags.exists(22)) fail("ABORT_ALL was not passed on for tag 22");
    expect_job(22, 1'b1);
    start_slot(17, loaded);
    settle();
    if (records.size() != 0) fail("a second record was written for an aborted job");
  endtask

  task automatic scenario_axi();
    bit loaded;
    error_tags[30] = 1'b1;
    post(30, 18, 0, 8, 1'b0);
    post(31, 18, 8, 8, 1'b1);
    settle();
    // The failure reaches the precoder with the weight rows, so no abort is passed on
    if (aborted_tags.exists(30)) fail("the job with a failed channel read was aborted by tag");
    if (aborted_tags.exists(31)) fail("a job without an error was aborted");
    start_slot(18, loaded);
    expect_record(30, ST_AXI_ERROR);
    expect_record(31, ST_INPUT_ERROR);
    expect_job(30, 1'b0);
    expect_job(31, 1'b1);
  endtask

  task automatic scenario_missing();
    bit loaded;
    set_stall(1'b1);
    post(40, 20, 0, 8, 1'b1);
    post(41, 21, 0, 8, 1'b1);
    settle(20);
    fork
      start_slot(21, loaded);
      begin
        settle(30);
        set_stall(1'b0);
      end
    join
    if (!loaded) fail("slot 21 started before the older slot 20 was loaded");
    expect_record(40, ST_SLOT_MISSING);
    expect_record(41, ST_OK);
    post(42, 20, 20, 8, 1'b1);
    settle();
    expect_record(42, ST_REJ_SLOT_DONE);
  endtask

  task automatic scenario_flush();
    bit loaded;
    set_stall(1'b1);
    post(50, 24, 0, 8, 1'b0);
    post(51, 24, 8, 8, 1'b1);
    settle(20);
    @(negedge clk);
    flush_req = 1'b1;
    settle(10);
    @(negedge clk);
    ul_flush_done = 1'b1;
    @(negedge clk);
    ul_flush_done = 1'b0;
    settle(10);
    if (flush_done) fail("flush done while job 50 still owes its done record");
    // Job 50 was offered when the flush began, so it is sent and aborted by
    // tag, and job 51 behind it is dropped. The weight unit ends it in the flush.
    set_stall(1'b0);
    for (int t = 0; t < 200 && !flush_done; t++) @(posedge clk);
    if (!flush_done) fail("flush did not complete");
    if (!dl_idle) fail("not idle when the flush completed");
    @(negedge clk);
    flush_req = 1'b0;
    expect_record(50, ST_ABORTED);
    expect_record(51, ST_ABORTED);
    expect_job(50, 1'b0);
    expect_no_job(51);
    if (!aborted_tags.exists(50)) fail("the flush was not passed on for tag 50");
    settle();
    if (!dl_idle) fail("not idle after the flush");
  endtask

  // One job loaded into the precoder and one taken by the weight unit but
  // not loaded when the flush begins
  task automatic scenario_flush_held();
    int unsigned done_cycle;
    post(60, 26, 0, 8, 1'b0);
    post(61, 26, 8, 8, 1'b1);
    flush_event_delay = 60;
    for (int t = 0; t < 200 && loaded_jobs.size() == 0; t++) @(posedge clk);
    if (loaded_jobs.size() != 1) fail("job 60 was not loaded");
    settle(2);
    @(negedge clk);
    flush_req = 1'b1;
    @(negedge clk);
    ul_flush_done = 1'b1;
    @(negedge clk);
    ul_flush_done = 1'b0;
    for (int t = 0; t < 400 && !flush_done; t++) @(posedge clk);
    done_cycle = cycle;
    if (!flush_done) fail("flush did not complete");
    if (!dl_idle) fail("not idle when the flush completed");
    if (last_event_cycle == 0 || last_event_cycle >= done_cycle) begin
      fail($sformatf("flush done at cycle %0d before the event of job 60 (cycle %0d)",
                     done_cycle, last_event_cycle));
    end
    @(negedge clk);
    flush_req = 1'b0;
    expect_record(60, ST_ABORTED);
    expect_record(61, ST_ABORTED);
    expect_job(60, 1'b0);
    expect_job(61, 1'b1);
    settle();
    if (!dl_idle) fail("not idle after the flush");
  endtask

  // A job without last_in_slot waits in the holding register. An abort by tag
  // and then a flush each find such a job there.
  task automatic scenario_held_abort();
    bit loaded;
    post(70, 30, 0, 4, 1'b0);
    settle();
    if (taken_jobs.size() != 0) fail("the open slot 30 was sent before it closed");
    if (dl_idle) fail("idle while job 70 is held");
    pulse_abort(70, 1'b0);
    expect_record(70, ST_ABORTED, 20);
    settle(20);
    if (!dl_idle) fail("not idle after the held job 70 was aborted");
    post(71, 31, 0, 4, 1'b0);
    settle();
    @(negedge clk);
    flush_req = 1'b1;
    @(negedge clk);
    ul_flush_done = 1'b1;
    @(negedge clk);
    ul_flush_done = 1'b0;
    for (int t = 0; t < 200 && !flush_done; t++) @(posedge clk);
    if (!flush_done) fail("flush did not complete with job 71 held");
    if (!dl_idle) fail("not idle when the flush completed");
    @(negedge clk);
    flush_req = 1'b0;
    expect_record(71, ST_ABORTED);
    expect_no_job(70);
    expect_no_job(71);
    post(72, 32, 0, 4, 1'b1);
    settle();
    expect_job(72, 1'b1);
    start_slot(32, loaded);
    if (!loaded) fail("slot 32 started before its weights were loaded");
    expect_record(72, ST_OK);
    settle();
    if (!dl_idle) fail("not idle after slot 32");
  endtask

  // Two full slots are loaded into the weight buffers and aborted. Their
  // events come only when a newer slot starts, so the descriptors of that
  // slot must be taken once the records are written.
  task automatic scenario_abort_loaded();
    bit loaded;
    for (int j = 0; j < 2 * MaxJobPerSlot; j++) begin
      post(1 + j, 40 + j / MaxJobPerSlot, j % MaxJobPerSlot, 1,
           j % MaxJobPerSlot == MaxJobPerSlot - 1);
    end
    for (int j = 0; j < 4; j++) post(65 + j, 42, j, 1, j == 3);
    for (int t = 0; t < 2000 && loaded_jobs.size() < 2 * MaxJobPerSlot; t++) @(posedge clk);
    if (loaded_jobs.size() != 2 * MaxJobPerSlot) fail("slots 40 and 41 were not loaded");
    settle();
    if (records.size() != 0) fail("a record was written before the abort");
    pulse_abort(0, 1'b1);
    for (int j = 0; j < 2 * MaxJobPerSlot; j++) expect_record(1 + j, ST_ABORTED, 400);
    expect_record(65, ST_ABORTED, 400);
    settle(400);
    expect_aborted_flags('{65});
    for (int j = 0; j < 4; j++) expect_job(65 + j, j == 3);
    if (records.size() != 0) fail("slot 42 ended before its slot start");
    start_slot(42, loaded);
    if (!loaded) fail("slot 42 started before its weights were loaded");
    // Job 65 was sent with aborted set ahead of them, so slot 42 fails
    for (int j = 1; j < 4; j++) expect_record(65 + j, ST_INPUT_ERROR);
    settle();
    if (!dl_idle) fail("not idle after slot 42");
  endtask

  // The last job of slot 80 is aborted in the queue after the first job has
  // gone to the weight unit. It is sent to close the slot, which fails.
  task automatic scenario_abort_last();
    bit loaded;
    set_stall(1'b1);
    post(80, 80, 0, 4, 1'b0);
    post(81, 80, 4, 4, 1'b1);
    post(82, 81, 0, 4, 1'b1);
    settle(20);
    pulse_abort(81, 1'b0);
    expect_record(81, ST_ABORTED, 20);
    set_stall(1'b0);
    settle();
    expect_aborted_flags('{81});
    expect_sequence('{80, 81, 82}, '{1'b0, 1'b1, 1'b1});
    start_slot(80, loaded);
    if (!loaded) fail("slot 80 started before its weights were loaded");
    expect_record(80, ST_INPUT_ERROR);
    start_slot(81, loaded);
    expect_record(82, ST_OK);
    settle();
    if (records.size() != 0) fail("a second record was written for the aborted job 81");
    if (!dl_idle) fail("not idle after slot 81");
  endtask

  // The newest job of slot 84, behind one that has gone, is aborted in the
  // holding register. It waits there until a job of slot 85 closes slot 84.
  task automatic scenario_abort_held_last();
    bit loaded;
    post(84, 84, 0, 4, 1'b0);
    post(85, 84, 4, 4, 1'b0);
    settle();
    expect_sequence('{84}, '{1'b0});
    pulse_abort(85, 1'b0);
    expect_record(85, ST_ABORTED, 20);
    settle();
    if (taken_jobs.size() != 0) fail("the aborted job 85 left before its slot closed");
    post(86, 85, 0, 4, 1'b1);
    settle();
    expect_aborted_flags('{85});
    expect_sequence('{85, 86}, '{1'b1, 1'b1});
    start_slot(84, loaded);
    if (!loaded) fail("slot 84 started before its weights were loaded");
    expect_record(84, ST_INPUT_ERROR);
    start_slot(85, loaded);
    expect_record(86, ST_OK);
    settle();
    if (!dl_idle) fail("not idle after slot 85");
  endtask

  // A flush ends the closed tail slot 90, and a job of slot 90 posted after
  // the flush starts that slot again
  task automatic scenario_flush_tail();
    bit loaded;
    post(90, 90, 0, 4, 1'b1);
    settle();
    expect_sequence('{90}, '{1'b1});
    @(negedge clk);
    flush_req = 1'b1;
    @(negedge clk);
    ul_flush_done = 1'b1;
    @(negedge clk);
    ul_flush_done = 1'b0;
    for (int t = 0; t < 400 && !flush_done; t++) @(posedge clk);
    if (!flush_done) fail("flush did not complete");
    @(negedge clk);
    flush_req = 1'b0;
    expect_record(90, ST_ABORTED);
    post(91, 90, 4, 4, 1'b1);
    settle();
    expect_sequence('{91}, '{1'b1});
    start_slot(90, loaded);
    if (!loaded) fail("slot 90 started before its weights were loaded");
    expect_record(91, ST_OK);
    settle();
    if (!dl_idle) fail("not idle after slot 90");
  endtask

  // Job 100 of slot 50 is aborted after zm_prec loaded it and is retired
  // owing its done record and event. Tag 100 is then given to a job of slot
  // 51, and the late reports of the first job must not reach the second.
  task automatic scenario_tag_owed();
    bit loaded;
    done_delay = 60;
    post(100, 50, 0, 4, 1'b1);
    for (int t = 0; t < 200 && loaded_jobs.size() == 0; t++) @(posedge clk);
    if (loaded_jobs.size() != 1) fail("job 100 was not loaded");
    pulse_abort(100, 1'b0);
    expect_record(100, ST_ABORTED, 20);
    settle(10);
    if (u_dut.entry_valid != '0) fail("the aborted job 100 was not retired");
    if (u_dut.u_owed.done_owed[100] != 2'd1 || u_dut.u_owed.event_owed[100] != 2'd1) begin
      fail("the retired job 100 does not owe its done record and event");
    end
    post(100, 51, 0, 4, 1'b1);
    settle(20);
    expect_sequence('{100, 100}, '{1'b1, 1'b1});
    for (int t = 0; t < 400 && loaded_jobs.size() < 2; t++) @(posedge clk);
    if (loaded_jobs.size() != 2) fail("the second job 100 was not loaded");
    start_slot(50, loaded);
    if (!loaded) fail("slot 50 started before its weights were loaded");
    start_slot(51, loaded);
    if (!loaded) fail("slot 51 started before its weights were loaded");
    expect_record(100, ST_OK, 400);
    settle();
    if (!dl_idle) fail("not idle after slot 51");
  endtask

  // Four jobs with tag 110, each aborted once zm_prec has loaded it. Three
  // fill the event count of the tag, and the fourth stays in the table until
  // the first event lowers the count.
  task automatic scenario_owed_full();
    bit loaded;
    for (int j = 0; j < 4; j++) begin
      post(110, 60 + j, 0, 4, 1'b1);
      for (int t = 0; t < 200 && loaded_jobs.size() <= j; t++) @(posedge clk);
      settle(10);
      pulse_abort(110, 1'b0);
      expect_record(110, ST_ABORTED, 20);
      settle(10);
    end
    expect_sequence('{110, 110, 110, 110}, '{1'b1, 1'b1, 1'b1, 1'b1});
    if (u_dut.u_owed.event_owed[110] != 2'd3) fail("the event count of tag 110 is not full");
    if ($countones(u_dut.entry_valid) != 1) fail("the fourth job 110 left the table");
    start_slot(60, loaded);
    settle(10);
    if (u_dut.u_owed.event_owed[110] != 2'd3) fail("the fourth job 110 was not retired");
    if (u_dut.entry_valid != '0) fail("the fourth job 110 is still in the table");
    for (int j = 1; j < 4; j++) start_slot(60 + j, loaded);
    settle();
    if (u_dut.u_owed.event_owed[110] != 2'd0) fail("tag 110 still owes events");
    if (!dl_idle) fail("not idle after slot 63");
  endtask

  // Slot 20 holds 32 jobs and is closed by a descriptor of slot 21. Two more
  // of slot 20 are rejected as late, not for the job count or the last job,
  // because those checks see only the newest queued slot.
  task automatic scenario_older_full();
    bit loaded;
    for (int j = 0; j < MaxJobPerSlot; j++) post(100 + j, 20, j, 1, 1'b0);
    post(150, 21, 0, 4, 1'b0);
    post(141, 20, 100, 1, 1'b0);
    post(142, 20, 110, 1, 1'b1);
    settle(300);
    expect_record(141, ST_REJ_SLOT_DONE);
    expect_record(142, ST_REJ_SLOT_DONE);
    start_slot(20, loaded);
    if (!loaded) fail("slot 20 started before its weights were loaded");
    for (int j = 0; j < MaxJobPerSlot; j++) begin
      expect_job(100 + j, j == MaxJobPerSlot - 1);
      expect_record(100 + j, ST_OK, 400);
    end
    start_slot(21, loaded);
    if (!loaded) fail("slot 21 started before its weights were loaded");
    expect_job(150, 1'b1);
    expect_record(150, ST_OK);
  endtask

  // Job 121 in the middle of slot 70 is aborted in the queue after job 120 has
  // gone. It is sent with aborted set and without an abort by tag, so that the
  // precoder fails the slot, and job 122 still closes it.
  task automatic scenario_abort_mid();
    bit loaded;
    set_stall(1'b1);
    post(120, 70, 0, 4, 1'b0);
    post(121, 70, 4, 4, 1'b0);
    post(122, 70, 8, 4, 1'b1);
    settle(20);
    pulse_abort(121, 1'b0);
    expect_record(121, ST_ABORTED, 20);
    set_stall(1'b0);
    settle();
    expect_aborted_flags('{121});
    expect_sequence('{120, 121, 122}, '{1'b0, 1'b0, 1'b1});
    start_slot(70, loaded);
    if (!loaded) fail("slot 70 started before its weights were loaded");
    expect_record(120, ST_INPUT_ERROR);
    expect_record(122, ST_INPUT_ERROR);
    settle();
    if (!dl_idle) fail("not idle after slot 70");
  endtask

  // The first job of slot 74 is aborted in the holding register before a
  // second job of the slot comes. It waits there, counts as idle, and is sent
  // with aborted set once job 126 is accepted. A lone aborted job of slot 75
  // is dropped when its slot closes.
  task automatic scenario_abort_first();
    bit loaded;
    post(125, 74, 0, 4, 1'b0);
    settle();
    pulse_abort(125, 1'b0);
    expect_record(125, ST_ABORTED, 20);
    settle();
    if (taken_jobs.size() != 0) fail("the aborted job 125 left before a job came behind it");
    if (!dl_idle) fail("not idle while the aborted job 125 waits for its slot to close");
    post(126, 74, 4, 4, 1'b1);
    settle();
    expect_aborted_flags('{125});
    expect_sequence('{125, 126}, '{1'b0, 1'b1});
    start_slot(74, loaded);
    if (!loaded) fail("slot 74 started before its weights were loaded");
    expect_record(126, ST_INPUT_ERROR);
    post(127, 75, 0, 4, 1'b0);
    settle();
    pulse_abort(127, 1'b0);
    expect_record(127, ST_ABORTED, 20);
    settle();
    if (!dl_idle) fail("not idle while the aborted job 127 waits for its slot to close");
    post(128, 76, 0, 4, 1'b1);
    settle();
    expect_no_job(127);
    expect_sequence('{128}, '{1'b1});
    start_slot(76, loaded);
    expect_record(128, ST_OK);
    settle();
    if (!dl_idle) fail("not idle after slot 76");
  endtask

  // Every job of slot 78 is aborted while job 131 waits for the slot to close
  // and job 130 waits in a weight buffer. No work is left that ends on its own,
  // so the unit is idle until job 132 closes the slot.
  task automatic scenario_idle_held();
    bit loaded;
    post(130, 78, 0, 4, 1'b0);
    post(131, 78, 4, 4, 1'b0);
    for (int t = 0; t < 200 && loaded_jobs.size() == 0; t++) @(posedge clk);
    if (loaded_jobs.size() != 1) fail("job 130 was not loaded");
    settle();
    pulse_abort(0, 1'b1);
    expect_record(130, ST_ABORTED, 20);
    expect_record(131, ST_ABORTED, 20);
    settle();
    if (!dl_idle) fail("not idle with only aborted jobs waiting for slot 78 to close");
    post(132, 79, 0, 4, 1'b1);
    settle();
    expect_aborted_flags('{131});
    expect_sequence('{130, 131, 132}, '{1'b0, 1'b1, 1'b1});
    start_slot(78, loaded);
    if (!loaded) fail("slot 78 started before its weights were loaded");
    start_slot(79, loaded);
    expect_record(132, ST_OK);
    settle();
    if (!dl_idle) fail("not idle after slot 79");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    rst_n           = 1'b0;
    dlw_stall       = 1'b0;
    done_delay      = 2;
    head_start      = 1'b0;
    query_slot      = '0;
    slot_seen       = 1'b0;
    abort_all       = 1'b0;
    abort_tag_valid = 1'b0;
    abort_tag       = '0;
    flush_req       = 1'b0;
    ul_flush_done   = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "basic":   scenario_basic();
      "reject":  scenario_reject();
      "abort":   scenario_abort();
      "axi":     scenario_axi();
      "missing": scenario_missing();
      "flush":   scenario_flush();
      "flush_held": scenario_flush_held();
      "held_abort": scenario_held_abort();
      "abort_loaded": scenario_abort_loaded();
      "abort_last": scenario_abort_last();
      "abort_held_last": scenario_abort_held_last();
      "flush_tail": scenario_flush_tail();
      "tag_owed": scenario_tag_owed();
      "owed_full": scenario_owed_full();
      "older_full": scenario_older_full();
      "abort_mid": scenario_abort_mid();
      "abort_first": scenario_abort_first();
      "idle_held": scenario_idle_held();
      default:   fail({"unknown test ", test_name});
    endcase
    settle();
    foreach (records[i]) begin
      fail($sformatf("unexpected record for tag %0d, %s", records[i].tag,
                     records[i].status.name()));
    end
    $display("%0d job done events, %0d cycles", job_done_events, cycle);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #200000;
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
