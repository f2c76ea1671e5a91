// ============================================================================
// tb_sched.sv : zm_sched unit testbench with partner models
// ============================================================================

module tb_sched
  import zm_pkg::*;
  import zm_sched_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 32,
    parameter int unsigned NUM_LAYER = 8
);

  import zm_ingest_pkg::region_t;
  import zm_ingest_pkg::slot_event_t;
  import zm_ingest_pkg::slot_query_t;
  import zm_ingest_pkg::slot_answer_t;

  localparam int unsigned NoiseBeats = NUM_ANT / AntPerBeat;

  logic clk = 1'b0;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  string test_name;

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
  // Streams
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(zm_dma_pkg::desc_item_t)) ul_desc (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(cpl_rec_t)) cpl (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(rd_req_t)) noise_req (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(rd_data_t)) noise_data (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(rd_req_t)) chan_req (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(rd_data_t)) chan_data (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_gram_pkg::gram_req_t)) gram_req (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(rd_data_t)) gram_rows (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_gram_pkg::gram_done_t)) gram_done (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_gram_pkg::gram_beat_t)) gram_spill (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(weight_job_t)) weight_job (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(weight_stats_t)) weight_stats (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(slot_query_t)) slot_query (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(slot_answer_t)) slot_answer (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_mf_pkg::mf_req_t)) mf_req (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_mf_pkg::mf_done_t)) mf_done (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_cmd_t)) eq_cmd (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_done_t)) eq_done (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_demap_pkg::delta_rec_t)) delta (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(llr_beat_t)) llr_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(llr_beat_t)) llr_out (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(wr_req_t)) spill_wr_req (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(wr_data_t)) spill_wr_data (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(logic)) spill_wr_rsp (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(rd_req_t)) spill_rd_req (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(rd_data_t)) spill_rd_data (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_gram_pkg::gram_beat_t)) fb_gram (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(weight_job_t)) fb_weight_job (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(weight_stats_t)) fb_weight_stats (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_cmd_t)) fb_cmd (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_done_t)) fb_done (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_done_t)) soft_done (.clk(clk), .rst_n(rst_n));

  logic        release_valid;
  region_t     release_region;
  logic        symbol_done_valid;
  region_t     symbol_done;
  logic        slot_event_valid;
  slot_event_t slot_event;
  logic        abort_all;
  logic        abort_tag_valid;
  logic [7:0]  abort_tag;
  logic        flush_req;
  logic        flush_done;
  logic        sched_idle;
  logic        ev_slot_drop;
  logic        ev_input_err;
  logic        ev_ul_job_done;
  logic        ev_in_stall;
  logic        slot_cycles_valid;
  logic [31:0] slot_cycles;
  logic        feedback_burst;
  logic [63:0] spill_base = 64'h4000_0000;
  logic        cpl_room;
  bit          cpl_refuse = 1'b0;

  assign cpl_room = cpl.ready || cpl_refuse;

  zm_sched #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ul_desc          (ul_desc),
      .cpl              (cpl),
      .cpl_room         (cpl_room),
      .noise_req        (noise_req),
      .noise_data       (noise_data),
      .chan_req         (chan_req),
      .chan_data        (chan_data),
      .gram_req         (gram_req),
      .gram_rows        (gram_rows),
      .gram_done        (gram_done),
      .gram_spill       (gram_spill),
      .weight_job       (weight_job),
      .weight_stats     (weight_stats),
      .slot_query       (slot_query),
      .slot_answer      (slot_answer),
      .release_valid    (release_valid),
      .release_region   (release_region),
      .symbol_done_valid(symbol_done_valid),
      .symbol_done      (symbol_done),
      .slot_event_valid (slot_event_valid),
      .slot_event       (slot_event),
      .ul_valid         (1'b0),
      .ul_ready         (1'b0),
      .mf_req           (mf_req),
      .mf_done          (mf_done),
      .eq_cmd           (eq_cmd),
      .eq_done          (eq_done),
      .spill_base       (spill_base),
      .feedback_burst   (feedback_burst),
      .spill_wr_req     (spill_wr_req),
      .spill_wr_data    (spill_wr_data),
      .spill_wr_rsp     (spill_wr_rsp),
      .spill_rd_req     (spill_rd_req),
      .spill_rd_data    (spill_rd_data),
      .fb_gram          (fb_gram),
      .fb_weight_job    (fb_weight_job),
      .fb_weight_stats  (fb_weight_stats),
      .fb_cmd           (fb_cmd),
      .fb_done          (fb_done),
      .soft_done        (soft_done),
      .delta            (delta),
      .llr_in           (llr_in),
      .llr_out          (llr_out),
      .enable           (1'b1),
      .abort_all        (abort_all),
      .abort_tag_valid  (abort_tag_valid),
      .abort_tag        (abort_tag),
      .flush_req        (flush_req),
      .flush_done       (flush_done),
      .sched_idle       (sched_idle),
      .ev_slot_drop     (ev_slot_drop),
      .ev_input_err     (ev_input_err),
      .ev_ul_job_done   (ev_ul_job_done),
      .ev_in_stall      (ev_in_stall),
      .slot_cycles_valid(slot_cycles_valid),
      .slot_cycles      (slot_cycles)
  );

  task automatic fail(input string text);
    $display("ERROR %0d: %s", cycle, text);
    errors++;
  endtask

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // --------------------------------------------------------------------------
  // Slot length counter
  // --------------------------------------------------------------------------
  // Each slot_cycles load must equal the cycles from the acceptance of its
  // buffer to that buffer's symbol 13, both counted here
  int unsigned accept_cycle[2];
  bit          accept_seen [2];
  bit          length_due;
  int unsigned length_expected;

  always @(posedge clk) begin
    if (!rst_n) begin
      accept_seen <= '{default: 1'b0};
      length_due  <= 1'b0;
    end else begin
      if (slot_event_valid && slot_event.kind == zm_ingest_pkg::SLOT_ACCEPTED) begin
        accept_cycle[slot_event.buffer] <= cycle;
        accept_seen[slot_event.buffer]  <= 1'b1;
      end
      length_due <= symbol_done_valid && 32'(symbol_done.symbol) == NumSymbol - 1 &&
          accept_seen[symbol_done.buffer];
      length_expected <= cycle - accept_cycle[symbol_done.buffer];
      if (length_due && slot_cycles_valid && slot_cycles != length_expected) begin
        fail($sformatf("slot_cycles %0d, expected %0d", slot_cycles, length_expected));
      end
      if (length_due && !slot_cycles_valid) fail("slot_cycles not loaded after symbol 13");
    end
  end

  // --------------------------------------------------------------------------
  // Expected jobs, written by the scenarios
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned slot;
    status_e     status;
    int unsigned blocks;
    bit          queued;
    bit          empty;
    int unsigned layers;
    int unsigned prb_count;
    logic [15:0] mask;
    logic [63:0] modulation;
    int unsigned passes;
    int          passes_done;
  } expect_t;

  expect_t     expected [int];
  int unsigned tag_instance [int];
  int unsigned expected_prb_start [int];
  int unsigned records  [int];
  int unsigned record_cycle [int];
  status_e     extra_rejects [int];
  int unsigned blocks   [int];
  int unsigned next_symbol [int];
  int unsigned next_layer  [int];
  bit          erasing     [int];
  int unsigned drops;
  int unsigned input_errors;
  int unsigned job_done_events;
  int unsigned record_count;
  int unsigned record_tags [$];
  cpl_rec_t    record_data [int];

  // --------------------------------------------------------------------------
  // Descriptor source
  // --------------------------------------------------------------------------
  zm_dma_pkg::desc_item_t desc_queue[$];
  logic [63:0]            chan_base = 64'h1000;
  int unsigned            desc_gap = 30;

  function automatic void add_job(input int unsigned tag, input int unsigned slot,
                                  input int unsigned prb_start, input int unsigned prb_count,
                                  input int unsigned layers, input logic [13:0] mask,
                                  input bit last, input status_e field_status,
                                  input status_e outcome, input bit expect_it = 1'b1,
                                  input int unsigned passes = 1);
    ul_desc_t               desc;
    zm_dma_pkg::desc_item_t item;
    expect_t                job;
    desc                 = '0;
    desc.desc_type       = DESC_UL_JOB;
    desc.tag             = 8'(tag);
    desc.slot_num        = 8'(slot);
    desc.last_in_slot    = last;
    desc.prb_start       = 9'(prb_start);
    desc.prb_count       = 9'(prb_count);
    desc.num_layers      = 5'(layers);
    desc.passes          = 3'(passes);
    desc.granule         = 4'(tag % 2 == 0 ? 4 : 12);
    desc.symbol_mask     = mask;
    desc.chan_exp        = 8'(tag);
    for (int l = 0; l < MaxLayer; l++) desc.modulation[4*l+:4] = 4'(2 + 2 * ((tag + l) % 4));
    desc.chan_addr       = chan_base + 64'(tag) * 64'h10000;
    desc.noise_addr      = 64'h8000_0000 + 64'(tag) * 64'h100;
    item.desc            = desc;
    item.status          = field_status;
    desc_queue.push_back(item);
    job.slot       = slot;
    job.status     = outcome;
    job.queued     = outcome < ST_REJ_TYPE;
    job.empty      = 1'b0;
    job.layers     = layers;
    job.prb_count  = prb_count;
    job.mask       = 16'(mask);
    job.modulation = desc.modulation;
    job.blocks     = job.queued ? layers * $countones(mask) : 0;
    job.passes     = passes;
    // A failed job counts the non-final passes it finished, which only the
    // scenario knows, so -1 takes any of them
    job.passes_done = outcome == ST_OK ? int'(passes) : passes == 1 ? 0 : -1;
    if (expect_it) expected[tag] = job;
    expected_prb_start[tag] = prb_start;
    tag_instance[tag] = tag_instance.exists(tag) ? tag_instance[tag] + 1 : 1;
  endfunction

  function automatic void add_empty(input int unsigned tag, input int unsigned slot,
                                    input status_e outcome);
    ul_desc_t               desc;
    zm_dma_pkg::desc_item_t item;
    expect_t                job;
    desc           = '0;
    desc.desc_type = DESC_UL_EMPTY;
    desc.tag       = 8'(tag);
    desc.slot_num  = 8'(slot);
    item.desc      = desc;
    item.status    = ST_OK;
    desc_queue.push_back(item);
    job.slot      = slot;
    job.status    = outcome;
    job.queued    = outcome < ST_REJ_TYPE;
    job.empty     = 1'b1;
    job.blocks    = 0;
    job.layers    = 0;
    job.prb_count = 0;
    job.mask      = '0;
    job.passes    = 0;
    job.passes_done = 0;
    expected[tag] = job;
  endfunction

  initial begin
    ul_desc.valid = 1'b0;
    ul_desc.last  = 1'b1;
    ul_desc.data  = '0;
    forever begin
      @(posedge clk);
      if (ul_desc.valid && ul_desc.ready) ul_desc.valid <= 1'b0;
      if ((!ul_desc.valid || ul_desc.ready) && desc_queue.size() != 0 && rst_n &&
          chance(desc_gap)) begin
        ul_desc.valid <= 1'b1;
        ul_desc.data  <= desc_queue.pop_front();
      end
      if (!rst_n) ul_desc.valid <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Table memory: data is a function of the address, errors in one page
  // --------------------------------------------------------------------------
  logic [63:0] error_page = '1;

  function automatic rd_data_t table_beat(input logic [63:0] addr, input logic [7:0] tag);
    rd_data_t beat;
    beat.data  = {8{addr}};
    beat.tag   = tag;
    beat.error = (addr >> 12) == (error_page >> 12);
    return beat;
  endfunction

  rd_data_t noise_beats[$];
  rd_data_t chan_beats[$];

  initial begin
    noise_req.ready = 1'b0;
    chan_req.ready  = 1'b0;
    forever begin
      @(posedge clk);
      if (noise_req.valid && noise_req.ready) begin
        for (int b = 0; b < (noise_req.data.beats == 0 ? 256 : noise_req.data.beats); b++) begin
          noise_beats.push_back(table_beat(noise_req.data.addr + 64'(64 * b), noise_req.data.tag));
        end
      end
      if (chan_req.valid && chan_req.ready) begin
        for (int b = 0; b < (chan_req.data.beats == 0 ? 256 : chan_req.data.beats); b++) begin
          chan_beats.push_back(table_beat(chan_req.data.addr + 64'(64 * b), chan_req.data.tag));
        end
      end
      noise_req.ready <= rst_n && chance(60);
      chan_req.ready  <= rst_n && chance(60);
    end
  end

  initial begin
    noise_data.valid = 1'b0;
    noise_data.last  = 1'b0;
    chan_data.valid  = 1'b0;
    chan_data.last   = 1'b0;
    forever begin
      @(posedge clk);
      if (noise_data.valid && noise_data.ready) noise_data.valid <= 1'b0;
      if (chan_data.valid && chan_data.ready) chan_data.valid <= 1'b0;
      if ((!noise_data.valid || noise_data.ready) && noise_beats.size() != 0 && chance(70)) begin
        noise_data.valid <= 1'b1;
        noise_data.data  <= noise_beats.pop_front();
      end
      if ((!chan_data.valid || chan_data.ready) && chan_beats.size() != 0 && chance(80)) begin
        chan_data.valid <= 1'b1;
        chan_data.data  <= chan_beats.pop_front();
      end
      if (!rst_n) begin
        noise_data.valid <= 1'b0;
        chan_data.valid  <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Gram unit and equalizer weights
  // --------------------------------------------------------------------------
  zm_gram_pkg::gram_req_t gram_jobs[$];
  int unsigned            gram_req_cycle[int];
  weight_job_t            weight_jobs[$];
  weight_stats_t          stats_queue[$];
  zm_gram_pkg::gram_done_t store_queue[$];
  int unsigned            row_count;
  int unsigned            cut_rows[int];

  function automatic int unsigned job_rows(input zm_gram_pkg::gram_req_t request);
    return NoiseBeats + int'(request.num_granules) * NUM_ANT;
  endfunction

  // Gram beats of every uplink granule on gram_spill, entries random
  localparam int unsigned GramEntries = NUM_LAYER * (NUM_LAYER + 1) / 2;
  localparam int unsigned GramPerBeat = NUM_ANT / 8;
  localparam int unsigned GramBeats = GramEntries / GramPerBeat;
  localparam int unsigned RecordBeats = 9;

  typedef logic [RecordBeats*AxiDataWidth-1:0] spill_record_t;

  zm_gram_pkg::gram_beat_t spill_beats[$];
  zm_gram_pkg::gram_beat_t sent_beats[int][$];
  spill_record_t           sent_record[int];
  int unsigned             unit_tag[int];

  function automatic int gram_key(input int unsigned tag, input int unsigned unit);
    return int'(tag) * 4096 + int'(unit);
  endfunction

  // Record layout of the Interface Specification, section 9.7
  function automatic spill_record_t pack_record(input zm_gram_pkg::gram_beat_t beats[$]);
    spill_record_t record = '0;
    foreach (beats[b]) begin
      for (int i = 0; i < GramPerBeat; i++) begin
        automatic int n = b * GramPerBeat + i;
        record[AxiDataWidth*(n/16)+32*(n%16)+:32] = beats[b].entry[i];
      end
    end
    record[AxiDataWidth*8+256+:8] = beats[0].exp;
    return record;
  endfunction

  function automatic void queue_spill_beats(input zm_gram_pkg::gram_req_t request);
    for (int n = 0; n < int'(request.num_granules); n++) begin
      automatic int unsigned unit = request.first_granule + n * (request.granule == 4'd12 ? 3 : 1);
      automatic zm_gram_pkg::gram_beat_t beats[$];
      automatic logic signed [7:0] exp = 8'($urandom);
      for (int b = 0; b < GramBeats; b++) begin
        automatic zm_gram_pkg::gram_beat_t beat = '0;
        beat.tag.error      = 1'b0;
        beat.tag.num_layers = request.num_layers;
        beat.tag.buffer     = request.buffer;
        beat.tag.granule    = 10'(unit);
        beat.tag.job_tag    = request.job_tag;
        beat.tag.client     = CLIENT_FIRSTPASS;
        beat.exp            = exp;
        beat.beat           = 5'(b);
        for (int i = 0; i < GramPerBeat; i++) beat.entry[i] = $urandom;
        beats.push_back(beat);
        spill_beats.push_back(beat);
      end
    end
  endfunction

  initial begin
    gram_spill.valid = 1'b0;
    gram_spill.last  = 1'b0;
    gram_spill.data  = '0;
    forever begin
      @(posedge clk);
      if (gram_spill.valid && gram_spill.ready) begin
        automatic zm_gram_pkg::gram_beat_t beat = gram_spill.data;
        automatic int key = gram_key(beat.tag.job_tag, beat.tag.granule);
        if (beat.beat == 0) sent_beats[key] = {};
        sent_beats[key].push_back(beat);
        if (beat.beat == GramBeats - 1) begin
          sent_record[key] = pack_record(sent_beats[key]);
          unit_tag[beat.tag.granule] = beat.tag.job_tag;
        end
        gram_spill.valid <= 1'b0;
      end
      if ((!gram_spill.valid || gram_spill.ready) && spill_beats.size() != 0 && chance(60)) begin
        automatic zm_gram_pkg::gram_beat_t beat = spill_beats.pop_front();
        gram_spill.valid <= 1'b1;
        gram_spill.data  <= beat;
        gram_spill.last  <= beat.beat == GramBeats - 1;
      end
      if (!rst_n) gram_spill.valid <= 1'b0;
    end
  end

  initial begin
    gram_req.ready   = 1'b0;
    gram_rows.ready  = 1'b0;
    weight_job.ready = 1'b0;
    row_count        = 0;
    forever begin
      @(posedge clk);
      if (weight_job.valid && weight_job.ready) begin
        if (weight_job.data.layer_scale != {MaxLayer{16'h8000}} || weight_job.data.pass != 0) begin
          fail($sformatf("tag %0d weight job scale or pass", weight_job.data.tag));
        end
        weight_jobs.push_back(weight_job.data);
      end
      if (gram_req.valid && gram_req.ready) begin
        if (weight_jobs.size() == 0 || weight_jobs[$].tag != gram_req.data.job_tag) begin
          fail($sformatf("gram request of tag %0d without its weight job", gram_req.data.job_tag));
        end
        if (gram_req.data.first_granule != 10'(3 * weight_jobs[$].prb_start)) begin
          fail($sformatf("tag %0d first granule %0d", gram_req.data.job_tag,
                         gram_req.data.first_granule));
        end
        if (gram_req.data.num_granules != 10'(weight_jobs[$].granule == 4 ?
                                               3 * weight_jobs[$].prb_count :
                                               weight_jobs[$].prb_count)) begin
          fail($sformatf("tag %0d granule count", gram_req.data.job_tag));
        end
        gram_jobs.push_back(gram_req.data);
        gram_req_cycle[gram_req.data.job_tag] = cycle;
      end
      if (gram_rows.valid && gram_rows.ready) begin
        if (gram_jobs.size() == 0) begin
          fail("gram row without a request");
        end else begin
          automatic zm_gram_pkg::gram_req_t request = gram_jobs[0];
          automatic int unsigned tag = request.job_tag;
          automatic logic [63:0] addr = row_count < NoiseBeats ?
              64'h8000_0000 + 64'(tag) * 64'h100 + 64'(64 * row_count) :
              chan_base + 64'(tag) * 64'h10000 + 64'(64 * (row_count - NoiseBeats));
          if (gram_rows.data.data != {8{addr}}) begin
            fail($sformatf("tag %0d row %0d carries the wrong table data", tag, row_count));
          end
          row_count++;
          // The rows of a failed job may end early, after the noise beats or
          // a whole granule, with last on the final row
          if (gram_rows.data.data == {8{addr}} && gram_rows.last != (row_count == job_rows(request))
              && !(row_count >= NoiseBeats && (row_count - NoiseBeats) % NUM_ANT == 0)) begin
            fail($sformatf("tag %0d last on row %0d of %0d", tag, row_count, job_rows(request)));
          end
          if (gram_rows.last && row_count != job_rows(request)) cut_rows[tag] = row_count;
          if (row_count == job_rows(request) || gram_rows.last) begin
            automatic zm_gram_pkg::gram_done_t done;
            automatic weight_stats_t stats;
            void'(gram_jobs.pop_front());
            queue_spill_beats(request);
            row_count = 0;
            done.job_tag        = request.job_tag;
            done.buffer         = request.buffer;
            done.chan_store_exp = 8'(request.job_tag + 3);
            store_queue.push_back(done);
            stats = '0;
            stats.tag            = request.job_tag;
            stats.buffer         = request.buffer;
            stats.singular_count = 16'(request.job_tag + 1);
            stats.residual_count = 16'(request.job_tag + 2);
            stats.fallback_count = 16'(request.job_tag + 5);
            for (int l = 0; l < MaxLayer; l++) begin
              stats.kappa[l]     = 16'(request.job_tag * 256 + l);
              stats.gamma[l]     = 16'(request.job_tag * 256 + l + 16);
              stats.sinr_log2[l] = 16'(request.job_tag * 256 + l + 32);
            end
            stats_queue.push_back(stats);
          end
        end
      end
      gram_req.ready   <= rst_n && chance(50);
      gram_rows.ready  <= rst_n && chance(85) && gram_jobs.size() != 0;
      weight_job.ready <= rst_n && chance(50);
    end
  end

  // First-pass figures as sent, by tag
  weight_stats_t stats_sent[int];

  initial begin
    gram_done.valid    = 1'b0;
    gram_done.last     = 1'b1;
    weight_stats.valid = 1'b0;
    weight_stats.last  = 1'b1;
    forever begin
      @(posedge clk);
      if (gram_done.valid && gram_done.ready) gram_done.valid <= 1'b0;
      if (weight_stats.valid && weight_stats.ready) begin
        weight_stats.valid <= 1'b0;
        stats_sent[weight_stats.data.tag] = weight_stats.data;
      end
      if ((!gram_done.valid || gram_done.ready) && store_queue.size() != 0 && chance(30)) begin
        gram_done.valid <= 1'b1;
        gram_done.data  <= store_queue.pop_front();
      end
      if ((!weight_stats.valid || weight_stats.ready) && stats_queue.size() != 0 && chance(20)) begin
        weight_stats.valid <= 1'b1;
        weight_stats.data  <= stats_queue.pop_front();
      end
      if (!rst_n) begin
        gram_done.valid    <= 1'b0;
        weight_stats.valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot store model: regions, readers and the antenna stream side
  // --------------------------------------------------------------------------
  bit          released [NumSlotBuf * NumSymbol];
  bit          written  [NumSlotBuf * NumSymbol];
  int          readers  [NumSlotBuf * NumSymbol];
  int unsigned written_slot [NumSlotBuf * NumSymbol];
  int unsigned answer_cycle [int];
  int unsigned symbol_cycle [int];
  int unsigned corrupt_cycle [int];
  int unsigned region_wait [int];
  int unsigned set_wait_cycles = 0;

  // Cycles in which the table reader holds a multi-pass job for a spill set
  always @(posedge clk) begin
    if (rst_n && dut.reader_here && dut.reader_position != dut.entry_count[dut.reader_entry] &&
        dut.set_blocked[dut.reader_entry] && !dut.reader_skip &&
        dut.job_passes[dut.reader_job] >= 2) begin
      set_wait_cycles++;
    end
  end

  function automatic int region_index(input logic buffer, input logic [3:0] symbol);
    return int'(buffer) * NumSymbol + int'(symbol);
  endfunction

  always @(posedge clk) begin
    if (rst_n && release_valid) begin
      automatic int r = region_index(release_region.buffer, release_region.symbol);
      if (released[r]) fail($sformatf("region %0d released twice", r));
      if (!written[r]) fail($sformatf("region %0d released before it was written", r));
      if (readers[r] != 0) fail($sformatf("region %0d released with %0d readers", r, readers[r]));
      released[r] = 1'b1;
      written[r]  = 1'b0;
    end
  end

  // A stream pause of pause_cycles inside symbol pause_symbol of every slot
  int          pause_symbol = -1;
  int unsigned pause_cycles = 0;
  bit          paused = 1'b0;

  // Sends one slot start and, when accepted, its 14 symbols; corrupt_after
  // marks the slot corrupt after that many symbols and corrupt_wait cycles,
  // and the abort flags raise ABORT_ALL with the slot start or in the cycle
  // that takes the answer
  task automatic send_slot(input int unsigned slot, input int corrupt_after = -1,
                           input int unsigned symbol_cycles = 40,
                           input bit abort_at_start = 1'b0, input bit abort_at_answer = 1'b0,
                           input int unsigned corrupt_wait = 0);
    logic buffer;
    slot_query.valid         <= 1'b1;
    slot_query.data.slot_num <= 8'(slot);
    if (abort_at_start) abort_all <= 1'b1;
    do @(posedge clk); while (!slot_query.ready);
    slot_query.valid <= 1'b0;
    abort_all        <= 1'b0;
    do @(posedge clk); while (!slot_answer.valid);
    slot_answer.ready <= 1'b1;
    if (abort_at_answer) abort_all <= 1'b1;
    @(posedge clk);
    slot_answer.ready <= 1'b0;
    abort_all         <= 1'b0;
    buffer = slot_answer.data.buffer;
    answer_cycle[slot] = cycle;
    slot_event_valid  <= 1'b1;
    slot_event.kind   <= slot_answer.data.accept ? zm_ingest_pkg::SLOT_ACCEPTED :
                                                   zm_ingest_pkg::SLOT_DROPPED;
    slot_event.buffer <= buffer;
    slot_event.slot_num <= 8'(slot);
    @(posedge clk);
    slot_event_valid <= 1'b0;
    if (!slot_answer.data.accept) begin
      repeat (NumSymbol * symbol_cycles) @(posedge clk);
      return;
    end
    for (int s = 0; s < NumSymbol; s++) begin
      automatic int r = region_index(buffer, 4'(s));
      if (s == corrupt_after) begin
        repeat (corrupt_wait) @(posedge clk);
        corrupt_cycle[slot] = cycle;
        slot_event_valid  <= 1'b1;
        slot_event.kind   <= zm_ingest_pkg::SLOT_CORRUPT;
        slot_event.buffer <= buffer;
        @(posedge clk);
        slot_event_valid <= 1'b0;
        return;
      end
      if (s == 0) region_wait[slot] = 0;
      while (!released[r]) begin
        if (s == 0) region_wait[slot]++;
        @(posedge clk);
      end
      released[r] = 1'b0;
      repeat (symbol_cycles) @(posedge clk);
      if (s == pause_symbol) begin
        paused = 1'b1;
        repeat (pause_cycles) @(posedge clk);
        paused = 1'b0;
      end
      written[r] = 1'b1;
      written_slot[r] = slot;
      symbol_cycle[slot*NumSymbol+s] = cycle;
      symbol_done_valid  <= 1'b1;
      symbol_done.buffer <= buffer;
      symbol_done.symbol <= 4'(s);
      @(posedge clk);
      symbol_done_valid <= 1'b0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Matched filter model
  // --------------------------------------------------------------------------
  zm_mf_pkg::mf_req_t mf_queue[$];
  int unsigned        mf_delay;

  initial begin
    mf_req.ready  = 1'b0;
    mf_done.valid = 1'b0;
    mf_done.last  = 1'b1;
    mf_delay      = 0;
    forever begin
      @(posedge clk);
      if (mf_req.valid && mf_req.ready) begin
        automatic int r = region_index(mf_req.data.buffer, mf_req.data.symbol);
        if (!written[r]) fail($sformatf("mf request on region %0d before its symbol", r));
        else if (expected.exists(mf_req.data.job_tag) &&
                 written_slot[r] != expected[mf_req.data.job_tag].slot) begin
          fail($sformatf("mf request of tag %0d on region %0d, which holds slot %0d",
                         mf_req.data.job_tag, r, written_slot[r]));
        end
        if (!expected.exists(mf_req.data.job_tag)) fail("mf request of an unknown tag");
        else if (mf_req.data.chan_store_exp != 8'(mf_req.data.job_tag + 3)) begin
          fail($sformatf("mf request of tag %0d with the wrong store exponent", mf_req.data.job_tag));
        end
        readers[r]++;
        mf_queue.push_back(mf_req.data);
      end
      if (mf_done.valid && mf_done.ready) begin
        readers[region_index(mf_done.data.buffer, mf_done.data.symbol)]--;
        mf_done.valid <= 1'b0;
      end
      if ((!mf_done.valid || mf_done.ready) && mf_queue.size() != 0) begin
        if (mf_delay == 0) begin
          automatic zm_mf_pkg::mf_req_t request = mf_queue.pop_front();
          mf_done.valid        <= 1'b1;
          mf_done.data.skipped <= !request.symbol_mask[request.symbol];
          mf_done.data.symbol  <= request.symbol;
          mf_done.data.buffer  <= request.buffer;
          mf_done.data.job_tag <= request.job_tag;
          mf_delay = $urandom_range(12, 2);
        end else begin
          mf_delay--;
        end
      end
      mf_req.ready <= rst_n && chance(60);
      if (!rst_n) mf_done.valid <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Equalizer and demapper model: a final command gives its blocks in order,
  // a non-final one its Delta records and soft rows
  // --------------------------------------------------------------------------
  eq_cmd_t     eq_queue[$];
  eq_cmd_t     eq_done_queue[$];
  eq_cmd_t     fb_done_queue[$];
  eq_cmd_t     soft_queue[2][$];
  llr_beat_t   llr_queue[$];
  bit          llr_last_queue[$];
  zm_demap_pkg::delta_rec_t delta_queue[$];
  int unsigned              delta_instance[$];

  // Delta records of tag delta_hold_tag in pass delta_hold_pass wait until
  // delta_release is set or delta_hold_cycles have passed. Each record keeps
  // the instance of its job's tag, so that one taken by a later job with the
  // same tag is seen.
  int                       delta_hold_tag = -1;
  int                       delta_hold_pass = 0;
  int unsigned              delta_hold_cycles = 4000;
  int unsigned              delta_hold_start;
  bit                       delta_release = 1'b0;
  int unsigned              delta_release_cycle = 0;
  zm_demap_pkg::delta_rec_t delta_held[$];
  int unsigned              delta_held_instance[$];
  int unsigned              delta_sent_instance;
  bit          soft_sent[int];
  bit          fb_stats_sent[int];
  int unsigned fb_done_pending;
  int unsigned fb_commands = 0;
  int unsigned soft_records = 0;
  logic [2:0]  fb_pass_now;
  logic        fb_buffer_now;

  function automatic int pass_key(input int unsigned tag, input int unsigned symbol,
                                  input int unsigned pass);
    return int'(tag) * 64 + int'(symbol) * 4 + int'(pass);
  endfunction

  function automatic int unsigned block_beats(input eq_cmd_t command, input int unsigned layer);
    int unsigned bytes = 12 * int'(command.prb_count) * int'(command.modulation[4*layer+:4]);
    return (bytes + 63) / 64;
  endfunction

  // Delta_p of a layer after a pass at the job's last symbol, with the layer
  // scale and completion field that the model gives for it
  // (sched_scales.py). Every other symbol sends 1.0, which only a record
  // taken at the wrong symbol would use.
  logic [55:0] scale_table[256 * 48];
  bit          scales_loaded = 1'b0;

  initial begin
    automatic int file = $fopen("scales.hex", "r");
    if (file != 0) begin
      $fclose(file);
      $readmemh("scales.hex", scale_table);
      scales_loaded = 1'b1;
    end
  end

  function automatic logic [55:0] scale_entry(input int unsigned tag, input int unsigned layer,
                                              input int unsigned pass);
    return scale_table[tag * 48 + pass * 16 + layer];
  endfunction

  function automatic ufloat_t delta_value(input int unsigned tag, input int unsigned layer,
                                          input int unsigned pass, input bit last);
    ufloat_t value;
    value.mant = 16'h8000;
    value.exp  = 8'sd0;
    if (last && scales_loaded) begin
      value.mant = scale_entry(tag, layer, pass)[55:40];
      value.exp  = scale_entry(tag, layer, pass)[39:32];
    end
    return value;
  endfunction

  function automatic int unsigned last_symbol_of(input logic [15:0] mask);
    int unsigned symbol = 0;
    for (int s = 0; s < NumSymbol; s++) if (mask[s]) symbol = s;
    return symbol;
  endfunction

  int unsigned commands_seen[int];

  int unsigned first_command_cycle [int];
  int unsigned last_command_cycle [int];
  int unsigned symbol_command_cycle [int];

  int unsigned fb_done_percent = 25;

  task automatic take_command(input eq_cmd_t command, input int lane);
    automatic int key = pass_key(command.tag, 0, command.pass);
    if (!first_command_cycle.exists(key)) first_command_cycle[key] = cycle;
    last_command_cycle[key] = cycle;
    if (!symbol_command_cycle.exists(pass_key(command.tag, command.symbol, command.pass))) begin
      symbol_command_cycle[pass_key(command.tag, command.symbol, command.pass)] = cycle;
    end
    commands_seen[key] = commands_seen.exists(key) ? commands_seen[key] + 1 : 1;
    if (!expected.exists(command.tag)) begin
      fail($sformatf("command of unknown tag %0d", command.tag));
      return;
    end
    begin
      automatic expect_t job = expected[command.tag];
      if (command.num_layers != 5'(job.layers) || command.prb_count != 9'(job.prb_count) ||
          command.modulation != job.modulation || int'(command.pass) >= int'(job.passes)) begin
        fail($sformatf("tag %0d command fields", command.tag));
      end
      if ((lane == 0) != (command.pass == 0)) fail($sformatf("tag %0d pass on the wrong port", command.tag));
      if (job.status == ST_OK && command.final_pass != (int'(command.pass) == int'(job.passes) - 1)) begin
        fail($sformatf("tag %0d pass %0d final_pass %0d", command.tag, command.pass,
                       command.final_pass));
      end
      if (!command.erasure) begin
        automatic int r = region_index(command.buffer, command.symbol);
        if (!written[r]) fail($sformatf("command on region %0d, which holds no symbol", r));
        else if (written_slot[r] != job.slot) begin
          fail($sformatf("tag %0d command on region %0d, which holds slot %0d", command.tag, r,
                         written_slot[r]));
        end
        readers[r]++;
      end
      if (lane == 1 && !command.erasure) begin
        if (!fb_stats_sent.exists(pass_key(command.tag, 0, command.pass))) begin
          fail($sformatf("tag %0d pass %0d command before its figures", command.tag, command.pass));
        end
        if (!soft_sent.exists(pass_key(command.tag, command.symbol, command.pass - 1))) begin
          fail($sformatf("tag %0d symbol %0d pass %0d command before the soft rows of pass %0d",
                         command.tag, command.symbol, command.pass, command.pass - 1));
        end
      end
      if (command.final_pass) begin
        for (int l = 0; l < int'(command.num_layers); l++) begin
          automatic int unsigned beats = block_beats(command, l);
          for (int b = 0; b < beats; b++) begin
            automatic llr_beat_t beat;
            beat.llr          = command.erasure ? '0 : {64{8'(command.tag + b)}};
            beat.keep         = '1;
            beat.user         = '0;
            beat.user.tag     = command.tag;
            beat.user.symbol  = command.symbol;
            beat.user.layer   = 4'(l);
            beat.user.pass    = command.pass;
            beat.user.erasure = command.erasure;
            llr_queue.push_back(beat);
            llr_last_queue.push_back(b == beats - 1);
          end
        end
      end else begin
        // zm_demap sends a Delta record for every non-final block, erasures
        // included
        automatic bit last = int'(command.symbol) == last_symbol_of(job.mask) &&
                             !command.erasure;
        soft_queue[lane].push_back(command);
        for (int l = 0; l < int'(command.num_layers); l++) begin
          automatic zm_demap_pkg::delta_rec_t record;
          record.tag    = command.tag;
          record.symbol = command.symbol;
          record.layer  = 4'(l);
          record.pass   = command.pass;
          record.delta  = delta_value(command.tag, l, command.pass, last);
          if (int'(command.tag) == delta_hold_tag && int'(command.pass) == delta_hold_pass) begin
            if (delta_held.size() == 0) delta_hold_start = cycle;
            delta_held.push_back(record);
            delta_held_instance.push_back(tag_instance[command.tag]);
          end else begin
            delta_queue.push_back(record);
            delta_instance.push_back(tag_instance[command.tag]);
          end
        end
      end
    end
  endtask

  function automatic void command_done(input eq_cmd_t command);
    if (!command.erasure && command.final_pass) begin
      readers[region_index(command.buffer, command.symbol)]--;
    end
  endfunction

  initial begin
    eq_cmd.ready  = 1'b0;
    eq_done.valid = 1'b0;
    eq_done.last  = 1'b1;
    fb_cmd.ready  = 1'b0;
    fb_done.valid = 1'b0;
    fb_done.last  = 1'b1;
    fb_done_pending = 0;
    forever begin
      @(posedge clk);
      if (rst_n && eq_cmd.valid && eq_cmd.ready) begin
        take_command(eq_cmd.data, 0);
        eq_done_queue.push_back(eq_cmd.data);
      end
      if (rst_n && fb_cmd.valid && fb_cmd.ready) begin
        take_command(fb_cmd.data, 1);
        fb_commands++;
        fb_done_queue.push_back(fb_cmd.data);
        fb_done_pending++;
      end
      if (eq_done.valid && eq_done.ready) eq_done.valid <= 1'b0;
      if ((!eq_done.valid || eq_done.ready) && eq_done_queue.size() != 0 && chance(25)) begin
        automatic eq_cmd_t command = eq_done_queue.pop_front();
        command_done(command);
        eq_done.valid       <= 1'b1;
        eq_done.data.tag    <= command.tag;
        eq_done.data.buffer <= command.buffer;
        eq_done.data.symbol <= command.symbol;
        eq_done.data.pass   <= command.pass;
      end
      if (fb_done.valid && fb_done.ready) fb_done.valid <= 1'b0;
      if ((!fb_done.valid || fb_done.ready) && fb_done_queue.size() != 0 &&
          chance(fb_done_percent)) begin
        automatic eq_cmd_t command = fb_done_queue.pop_front();
        command_done(command);
        fb_done_pending--;
        fb_done.valid       <= 1'b1;
        fb_done.data.tag    <= command.tag;
        fb_done.data.buffer <= command.buffer;
        fb_done.data.symbol <= command.symbol;
        fb_done.data.pass   <= command.pass;
      end
      eq_cmd.ready <= rst_n && chance(50);
      fb_cmd.ready <= rst_n && chance(50);
      if (!rst_n) begin
        eq_done.valid <= 1'b0;
        fb_done.valid <= 1'b0;
      end
    end
  end

  // Soft rows of both lanes on one port, each lane in command order, after
  // a delay that may let a later lane overtake
  int unsigned soft_delay = 0;
  int unsigned soft_wait = 30;

  // Lane soft_hold_lane is held until more soft rows are owed than the
  // scheduler may have outstanding, or until soft_idle_limit cycles pass
  // without a new one
  int          soft_hold_lane = -1;
  int unsigned soft_idle = 0;
  int unsigned soft_owed = 0;
  int unsigned soft_idle_limit = 2000;

  always @(posedge clk) begin
    if (soft_hold_lane >= 0 && soft_queue[soft_hold_lane].size() > soft_owed) soft_idle <= 0;
    else soft_idle <= soft_idle + 1;
    soft_owed <= soft_hold_lane >= 0 ? soft_queue[soft_hold_lane].size() : 0;
  end

  function automatic bit lane_open(input int lane);
    return lane != soft_hold_lane || soft_queue[lane].size() > 16 ||
           soft_idle >= soft_idle_limit;
  endfunction

  initial begin
    soft_done.valid = 1'b0;
    soft_done.last  = 1'b1;
    forever begin
      @(posedge clk);
      if (soft_done.valid && soft_done.ready) soft_done.valid <= 1'b0;
      if ((!soft_done.valid || soft_done.ready) && soft_delay != 0) begin
        soft_delay--;
      end else if (!soft_done.valid || soft_done.ready) begin
        automatic int lane = chance(50) ? 1 : 0;
        if (!lane_open(lane)) lane = 1 - lane;
        if (soft_queue[lane].size() == 0 && lane_open(1 - lane)) lane = 1 - lane;
        if (soft_queue[lane].size() != 0 && lane_open(lane)) begin
          automatic eq_cmd_t command = soft_queue[lane].pop_front();
          if (!command.erasure) readers[region_index(command.buffer, command.symbol)]--;
          soft_sent[pass_key(command.tag, command.symbol, command.pass)] = 1'b1;
          soft_records++;
          soft_done.valid       <= 1'b1;
          soft_done.data.tag    <= command.tag;
          soft_done.data.buffer <= command.buffer;
          soft_done.data.symbol <= command.symbol;
          soft_done.data.pass   <= command.pass;
          soft_delay = $urandom_range(soft_wait, 0);
        end
      end
      if (!rst_n) soft_done.valid <= 1'b0;
    end
  end

  // The layer scales come from the Delta of the job's last symbol in the
  // previous pass, 1.0 above the job's layers
  task automatic check_scales(input weight_job_t record);
    if (!scales_loaded) begin
      fail("no scales.hex to check the layer scales against");
    end else begin
      for (int l = 0; l < MaxLayer; l++) begin
        automatic logic [15:0] scale = l < int'(record.num_layers) ?
            scale_entry(record.tag, l, record.pass - 1)[31:16] : 16'h8000;
        if (record.layer_scale[l] != scale) begin
          fail($sformatf("tag %0d pass %0d layer %0d scale %h, expected %h", record.tag,
                         record.pass, l, record.layer_scale[l], scale));
        end
      end
    end
    if (record.buffer != fb_buffer_now && fb_jobs.size() != 0) begin
      fail($sformatf("tag %0d record of buffer %0d while buffer %0d is in its feedback run",
                     record.tag, record.buffer, fb_buffer_now));
    end
    fb_buffer_now = record.buffer;
    fb_pass_now   = 3'(record.pass);
  endtask

  // --------------------------------------------------------------------------
  // Feedback weights: one figures record per job record, in order
  // --------------------------------------------------------------------------
  weight_job_t   fb_jobs[$];
  int unsigned   fb_stats_delay = 0;
  int unsigned   fb_records[int];
  int unsigned   fb_stats_cycle[int];

  // The figures of tag fb_hold_tag are held until fb_hold_cycles after its
  // completion record, and those of later records wait behind them
  int            fb_hold_tag = -1;
  int unsigned   fb_hold_cycles = 0;

  function automatic bit figures_free(input int unsigned tag);
    return int'(tag) != fb_hold_tag ||
           (record_cycle.exists(tag) && cycle >= record_cycle[tag] + fb_hold_cycles);
  endfunction

  // A job without a masked symbol takes its first pass as its final pass,
  // so its figures and Delta are those of pass 0
  function automatic int unsigned equalized_passes(input expect_t job);
    return job.mask == '0 ? 1 : job.passes;
  endfunction

  function automatic weight_stats_t pass_stats(input int unsigned tag, input logic buffer,
                                               input int unsigned pass);
    weight_stats_t stats = '0;
    stats.tag            = 8'(tag);
    stats.buffer         = buffer;
    stats.pass           = 2'(pass);
    stats.singular_count = 16'(tag + 1 + 3 * pass);
    stats.residual_count = 16'(tag + 2 + 3 * pass);
    stats.fallback_count = 16'(tag + 5 + 3 * pass);
    for (int l = 0; l < MaxLayer; l++) begin
      stats.kappa[l]     = 16'(tag * 256 + l + 4096 * pass);
      stats.gamma[l]     = 16'(tag * 256 + l + 16 + 4096 * pass);
      stats.sinr_log2[l] = 16'(tag * 256 + l + 32 + 4096 * pass);
    end
    return stats;
  endfunction

  initial begin
    fb_weight_job.ready   = 1'b0;
    fb_weight_stats.valid = 1'b0;
    fb_weight_stats.last  = 1'b1;
    forever begin
      @(posedge clk);
      if (rst_n && fb_weight_job.valid && fb_weight_job.ready) begin
        automatic weight_job_t record = fb_weight_job.data;
        automatic int key = pass_key(record.tag, 0, record.pass);
        if (!expected.exists(record.tag) || int'(record.pass) >= int'(expected[record.tag].passes) ||
            record.pass == 0) begin
          fail($sformatf("feedback job record of tag %0d pass %0d", record.tag, record.pass));
        end
        if (fb_records.exists(key)) fail($sformatf("second record of tag %0d pass %0d", record.tag, record.pass));
        fb_records[key] = 1;
        foreach (fb_done_queue[c]) begin
          if (fb_done_queue[c].pass != record.pass || fb_done_queue[c].buffer != record.buffer) begin
            fail($sformatf("tag %0d pass %0d record before the previous pass has its fb_done",
                           record.tag, record.pass));
            break;
          end
        end
        if (fb_done.valid && (fb_done.data.pass != record.pass || fb_done.data.buffer != record.buffer)) begin
          fail($sformatf("tag %0d pass %0d record before the previous pass has its fb_done",
                         record.tag, record.pass));
        end
        if (!feedback_burst && fb_jobs.size() != 0) fail("feedback_burst low with records waiting");
        check_scales(record);
        fb_jobs.push_back(record);
      end
      if (fb_weight_stats.valid && fb_weight_stats.ready) fb_weight_stats.valid <= 1'b0;
      // zm_dfe answers a pass-1 record once its Gram beats have arrived
      if ((!fb_weight_stats.valid || fb_weight_stats.ready) && fb_jobs.size() != 0 &&
          (fb_jobs[0].pass != 1 || reload_complete(fb_jobs[0].tag)) &&
          figures_free(fb_jobs[0].tag)) begin
        if (fb_stats_delay == 0) begin
          automatic weight_job_t record = fb_jobs.pop_front();
          fb_weight_stats.valid <= 1'b1;
          fb_weight_stats.data  <= pass_stats(record.tag, record.buffer, record.pass);
          fb_stats_sent[pass_key(record.tag, 0, record.pass)] = 1'b1;
          fb_stats_cycle[pass_key(record.tag, 0, record.pass)] = cycle;
          fb_stats_delay = $urandom_range(40, 5);
        end else begin
          fb_stats_delay--;
        end
      end
      fb_weight_job.ready <= rst_n && chance(50);
      if (!rst_n) fb_weight_stats.valid <= 1'b0;
    end
  end

  initial begin
    delta.valid  = 1'b0;
    delta.last   = 1'b1;
    delta.data   = '0;
    forever begin
      @(posedge clk);
      if (rst_n && delta.valid && delta.ready && dut.delta_take &&
          delta_sent_instance != tag_instance[delta.data.tag]) begin
        fail($sformatf("Delta record of an earlier job with tag %0d taken by a later one",
                       delta.data.tag));
      end
      if (delta.valid && delta.ready) delta.valid <= 1'b0;
      if (delta_held.size() != 0 &&
          (delta_release || cycle >= delta_hold_start + delta_hold_cycles)) begin
        delta_release_cycle = cycle;
        while (delta_held.size() != 0) begin
          delta_queue.push_back(delta_held.pop_front());
          delta_instance.push_back(delta_held_instance.pop_front());
        end
      end
      if ((!delta.valid || delta.ready) && delta_queue.size() != 0 && chance(60)) begin
        delta.valid <= 1'b1;
        delta.data  <= delta_queue.pop_front();
        delta_sent_instance = delta_instance.pop_front();
      end
      if (!rst_n) delta.valid <= 1'b0;
    end
  end

  initial begin
    llr_in.valid = 1'b0;
    llr_in.last  = 1'b0;
    forever begin
      @(posedge clk);
      if (llr_in.valid && llr_in.ready) llr_in.valid <= 1'b0;
      if ((!llr_in.valid || llr_in.ready) && llr_queue.size() != 0 && chance(80)) begin
        llr_in.valid <= 1'b1;
        llr_in.data  <= llr_queue.pop_front();
        llr_in.last  <= llr_last_queue.pop_front();
      end
      if (!rst_n) llr_in.valid <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Spill memory
  // --------------------------------------------------------------------------
  // Writes are checked against the Gram beats sent on gram_spill and reads
  // against the records written. spill_write_error_tag and
  // spill_read_error_tag inject one error on the first granule of that job.
  typedef struct {
    logic [63:0] addr;
    int unsigned tag;
    int unsigned due;
  } spill_read_t;

  logic [AxiDataWidth-1:0] spill_mem[logic [63:0]];
  wr_req_t                 spill_writes[$];
  logic [AxiDataWidth-1:0] spill_write_beats[$];
  int unsigned             spill_rsp_due[$];
  bit                      spill_rsp_error[$];
  spill_read_t             spill_reads[$];
  int unsigned             spill_read_beat;
  int                      spill_write_error_tag = -1;
  int                      spill_read_error_tag = -1;
  int unsigned             spill_set[int];
  int unsigned             reload_unit[int];
  int unsigned             reload_end[int];
  int unsigned             reload_step[int];
  int unsigned             reloaded[int];
  int unsigned             spill_write_count;
  zm_gram_pkg::gram_beat_t reload_beats[$];

  function automatic logic [63:0] spill_addr(input int unsigned set, input int unsigned unit);
    return spill_base + 64'(set) * 64'h8_0000 + 64'(576 * unit);
  endfunction

  // A feedback record of pass 1 opens the job's reload
  always @(posedge clk) begin
    if (rst_n && fb_weight_job.valid && fb_weight_job.ready && fb_weight_job.data.pass == 1) begin
      automatic weight_job_t record = fb_weight_job.data;
      reload_step[record.tag] = record.granule == 4'd12 ? 3 : 1;
      reload_unit[record.tag] = 3 * record.prb_start;
      reload_end[record.tag]  = 3 * (record.prb_start + record.prb_count);
      reloaded[record.tag]    = 0;
    end
  end

  initial begin
    spill_wr_req.ready  = 1'b0;
    spill_wr_data.ready = 1'b0;
    spill_wr_rsp.valid  = 1'b0;
    spill_wr_rsp.last   = 1'b1;
    spill_wr_rsp.data   = 1'b0;
    spill_read_beat     = 0;
    spill_write_count   = 0;
    forever begin
      @(posedge clk);
      if (spill_wr_req.valid && spill_wr_req.ready) spill_writes.push_back(spill_wr_req.data);
      if (spill_wr_data.valid && spill_wr_data.ready) begin
        if (spill_wr_data.data.strb != '1) fail("spill write with a partial strobe");
        if (spill_wr_data.last != (spill_write_beats.size() == RecordBeats - 1)) begin
          fail("spill write last flag");
        end
        spill_write_beats.push_back(spill_wr_data.data.data);
      end
      if (spill_writes.size() != 0 && spill_write_beats.size() >= RecordBeats) begin
        automatic wr_req_t request = spill_writes.pop_front();
        automatic logic [63:0] offset = request.addr - spill_base;
        automatic int unsigned set = int'(offset >> 19);
        automatic int unsigned unit = int'(offset[18:0]) / 576;
        automatic spill_record_t record;
        automatic bit error = 1'b0;
        for (int b = 0; b < RecordBeats; b++) begin
          record[AxiDataWidth*b+:AxiDataWidth] = spill_write_beats.pop_front();
        end
        spill_write_count++;
        if (request.beats != 8'(RecordBeats) || set > 2 || int'(offset[18:0]) % 576 != 0) begin
          fail($sformatf("spill write to %h of %0d beats", request.addr, request.beats));
        end else if (!unit_tag.exists(unit)) begin
          fail($sformatf("spill write of granule %0d that has no Gram", unit));
        end else begin
          automatic int unsigned tag = unit_tag[unit];
          if (!expected.exists(tag) || expected[tag].passes < 2) begin
            fail($sformatf("spill write of single-pass tag %0d", tag));
          end
          if (record != sent_record[gram_key(tag, unit)]) begin
            fail($sformatf("tag %0d granule %0d spill record differs from its Gram", tag, unit));
          end
          if (spill_set.exists(tag) && spill_set[tag] != set) begin
            fail($sformatf("tag %0d spilled to sets %0d and %0d", tag, spill_set[tag], set));
          end
          spill_set[tag] = set;
          error = int'(tag) == spill_write_error_tag && unit == reload_first(tag);
          for (int b = 0; b < RecordBeats; b++) begin
            spill_mem[request.addr+64'(64*b)] = record[AxiDataWidth*b+:AxiDataWidth];
          end
        end
        spill_rsp_due.push_back(cycle + $urandom_range(60, 4));
        spill_rsp_error.push_back(error);
      end
      if (spill_wr_rsp.valid && spill_wr_rsp.ready) spill_wr_rsp.valid <= 1'b0;
      if ((!spill_wr_rsp.valid || spill_wr_rsp.ready) && spill_rsp_due.size() != 0 &&
          spill_rsp_due[0] <= cycle) begin
        void'(spill_rsp_due.pop_front());
        spill_wr_rsp.valid <= 1'b1;
        spill_wr_rsp.data  <= spill_rsp_error.pop_front();
      end
      spill_wr_req.ready  <= rst_n && chance(50);
      spill_wr_data.ready <= rst_n && chance(70);
      if (!rst_n) begin
        spill_wr_rsp.valid <= 1'b0;
        spill_writes.delete();
        spill_write_beats.delete();
        spill_rsp_due.delete();
        spill_rsp_error.delete();
      end
    end
  end

  function automatic int unsigned reload_first(input int unsigned tag);
    return 3 * expected_prb_start[tag];
  endfunction

  // Reads in ascending granule unit from the set the job was written to
  initial begin
    spill_rd_req.ready  = 1'b0;
    spill_rd_data.valid = 1'b0;
    spill_rd_data.last  = 1'b0;
    spill_rd_data.data  = '0;
    forever begin
      @(posedge clk);
      if (spill_rd_req.valid && spill_rd_req.ready) begin
        automatic rd_req_t request = spill_rd_req.data;
        automatic int unsigned tag = request.tag;
        automatic spill_read_t read;
        if (!reload_unit.exists(tag) || reload_unit[tag] >= reload_end[tag]) begin
          fail($sformatf("reload read of tag %0d without its pass-1 record or past its end", tag));
        end else begin
          if (!spill_set.exists(tag)) fail($sformatf("reload of tag %0d that was not spilled", tag));
          else if (request.addr != spill_addr(spill_set[tag], reload_unit[tag])) begin
            fail($sformatf("tag %0d reload read at %h, expected granule %0d of set %0d", tag,
                           request.addr, reload_unit[tag], spill_set[tag]));
          end
          if (request.beats != 8'(RecordBeats)) fail("reload read length");
          reload_unit[tag] += reload_step[tag];
        end
        read.addr = request.addr;
        read.tag  = tag;
        read.due  = cycle + $urandom_range(80, 10);
        spill_reads.push_back(read);
      end
      if (spill_rd_data.valid && spill_rd_data.ready) spill_rd_data.valid <= 1'b0;
      if ((!spill_rd_data.valid || spill_rd_data.ready) && spill_reads.size() != 0 &&
          spill_reads[0].due <= cycle && chance(70)) begin
        automatic spill_read_t read = spill_reads[0];
        automatic logic [63:0] addr = read.addr + 64'(64 * spill_read_beat);
        if (!spill_mem.exists(addr)) fail($sformatf("reload of %h that was never written", addr));
        spill_rd_data.valid      <= 1'b1;
        spill_rd_data.data.data  <= spill_mem.exists(addr) ? spill_mem[addr] : '0;
        spill_rd_data.data.tag   <= 8'(read.tag);
        spill_rd_data.data.error <= int'(read.tag) == spill_read_error_tag &&
                                    read.addr == spill_addr(spill_set[read.tag],
                                                            reload_first(read.tag)) &&
                                    spill_read_beat == 4;
        spill_rd_data.last       <= spill_read_beat == RecordBeats - 1;
        spill_read_beat++;
        if (spill_read_beat == RecordBeats) begin
          spill_read_beat = 0;
          void'(spill_reads.pop_front());
        end
      end
      spill_rd_req.ready <= rst_n && chance(50);
      if (!rst_n) begin
        spill_rd_data.valid <= 1'b0;
        spill_reads.delete();
        spill_read_beat = 0;
      end
    end
  end

  // Reloaded beats carry the Gram of the first pass unchanged
  initial begin
    fb_gram.ready = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && fb_gram.valid && fb_gram.ready) begin
        automatic zm_gram_pkg::gram_beat_t beat = fb_gram.data;
        automatic int key = gram_key(beat.tag.job_tag, beat.tag.granule);
        if (beat.tag.client != CLIENT_FEEDBACK) fail("reloaded beat without CLIENT_FEEDBACK");
        if (!sent_beats.exists(key) || int'(beat.beat) >= sent_beats[key].size()) begin
          fail($sformatf("reloaded beat of tag %0d granule %0d that was never sent",
                         beat.tag.job_tag, beat.tag.granule));
        end else begin
          automatic zm_gram_pkg::gram_beat_t sent = sent_beats[key][beat.beat];
          sent.tag.client = CLIENT_FEEDBACK;
          sent.tag.error  = beat.tag.error;
          if (beat != sent) begin
            fail($sformatf("tag %0d granule %0d reloaded beat %0d differs from its Gram",
                           beat.tag.job_tag, beat.tag.granule, beat.beat));
          end
        end
        if (fb_gram.last != (beat.beat == GramBeats - 1)) fail("reloaded beat last flag");
        if (beat.beat == GramBeats - 1) reloaded[beat.tag.job_tag]++;
      end
      fb_gram.ready <= rst_n && chance(70);
    end
  end

  function automatic int unsigned reload_count(input int unsigned tag);
    return (reload_end[tag] - 3 * expected_prb_start[tag]) / reload_step[tag];
  endfunction

  function automatic bit reload_complete(input int unsigned tag);
    return reload_end.exists(tag) && reloaded[tag] == reload_count(tag);
  endfunction

  // Every job that took a pass-1 record got all its granules back
  task automatic check_reloads();
    foreach (reload_end[tag]) begin
      automatic int unsigned count = reload_count(tag);
      if (reloaded[tag] != count) begin
        fail($sformatf("tag %0d reloaded %0d granules of %0d", tag, reloaded[tag], count));
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // LLR output and completion checks
  // --------------------------------------------------------------------------
  bit in_block;
  bit cpl_hold = 1'b0;

  initial begin
    llr_out.ready = 1'b0;
    cpl.ready     = 1'b0;
    in_block      = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && llr_out.valid && llr_out.ready && llr_out.last) begin
        automatic llr_user_t user = llr_out.data.user;
        automatic int tag = user.tag;
        if (!expected.exists(tag) || !expected[tag].queued) begin
          fail($sformatf("block of tag %0d, which has no queued job", tag));
        end else begin
          automatic expect_t job = expected[tag];
          automatic bit failure = job.status inside {ST_SLOT_MISSING, ST_INPUT_ERROR, ST_AXI_ERROR};
          if (!next_symbol.exists(tag)) begin
            next_symbol[tag] = 0;
            next_layer[tag]  = 0;
            blocks[tag]      = 0;
          end
          while (next_symbol[tag] < NumSymbol && !job.mask[next_symbol[tag]]) next_symbol[tag]++;
          if (user.symbol != next_symbol[tag] || user.layer != next_layer[tag]) begin
            fail($sformatf("tag %0d block symbol %0d layer %0d, expected symbol %0d layer %0d",
                           tag, user.symbol, user.layer, next_symbol[tag], next_layer[tag]));
          end
          if (job.status == ST_OK && user.erasure) fail($sformatf("tag %0d erasure in an OK job", tag));
          if (erasing.exists(tag) && !user.erasure) begin
            fail($sformatf("tag %0d block with data after an erasure", tag));
          end
          if (user.erasure) erasing[tag] = 1'b1;
          if (job.status inside {ST_SLOT_MISSING, ST_AXI_ERROR} && !user.erasure) begin
            fail($sformatf("tag %0d block with data in a job that never had its slot", tag));
          end
          if (user.error != (failure && user.erasure)) begin
            fail($sformatf("tag %0d error bit %0d on a block with erasure %0d", tag, user.error,
                           user.erasure));
          end
          if (job.status == ST_OK && int'(user.pass) != int'(job.passes) - 1) begin
            fail($sformatf("tag %0d block of pass %0d", tag, user.pass));
          end
          blocks[tag]++;
          next_layer[tag]++;
          if (next_layer[tag] == job.layers) begin
            next_layer[tag] = 0;
            next_symbol[tag]++;
          end
        end
      end
      if (rst_n && cpl.valid && cpl.ready) begin
        automatic cpl_rec_t rec = cpl.data;
        automatic int tag = rec.tag;
        record_count++;
        record_tags.push_back(tag);
        record_data[tag] = rec;
        record_cycle[tag] = cycle;
        if (extra_rejects.exists(tag) && rec.status == extra_rejects[tag]) begin
          extra_rejects.delete(tag);
        end else if (!expected.exists(tag)) begin
          fail($sformatf("record of unknown tag %0d", tag));
        end else begin
          automatic expect_t job = expected[tag];
          automatic int unsigned seen = blocks.exists(tag) ? blocks[tag] : 0;
          automatic logic [MaxLayer*16-1:0] first_pass_delta;
          records[tag] = records.exists(tag) ? records[tag] + 1 : 1;
          if (records[tag] != 1) fail($sformatf("second record of tag %0d", tag));
          if (rec.desc_type != DESC_UL_CPL) fail("record type");
          if (rec.slot_num != 8'(job.slot)) fail($sformatf("tag %0d record slot", tag));
          if (rec.status != job.status) begin
            fail($sformatf("tag %0d status %s, expected %s", tag, rec.status.name(),
                           job.status.name()));
          end
          if (seen != job.blocks) begin
            fail($sformatf("tag %0d record after %0d of %0d blocks", tag, seen, job.blocks));
          end
          if (job.status == ST_OK && !job.empty) begin
            // Counts summed over the passes, figures of the final pass
            automatic weight_stats_t last = pass_stats(tag, 1'b0, equalized_passes(job) - 1);
            automatic int unsigned sums[3] = '{0, 0, 0};
            for (int p = 0; p < int'(equalized_passes(job)); p++) begin
              automatic weight_stats_t stats = pass_stats(tag, 1'b0, p);
              sums[0] += stats.singular_count;
              sums[1] += stats.residual_count;
              sums[2] += stats.fallback_count;
            end
            for (int c = 0; c < 3; c++) if (sums[c] > 65535) sums[c] = 65535;
            if (rec.passes_done != 3'(job.passes)) begin
              fail($sformatf("tag %0d passes_done %0d, expected %0d", tag, rec.passes_done, job.passes));
            end
            if (rec.singular_count != 16'(sums[0]) || rec.residual_count != 16'(sums[1]) ||
                rec.fallback_count != 16'(sums[2])) begin
              fail($sformatf("tag %0d counts", tag));
            end
            for (int l = 0; l < MaxLayer; l++) begin
              if (rec.kappa[16*l+:16] != last.kappa[l] || rec.gamma[16*l+:16] != last.gamma[l] ||
                  rec.sinr_log2[16*l+:16] != last.sinr_log2[l]) begin
                fail($sformatf("tag %0d layer %0d figures", tag, l));
              end
            end
          end else if (job.passes_done >= 0 ? int'(rec.passes_done) != job.passes_done :
                       int'(rec.passes_done) >= int'(job.passes)) begin
            fail($sformatf("tag %0d passes_done %0d", tag, rec.passes_done));
          end
          // A job that reached its weights reports Delta_p = 1 on its own
          // layers; an ended job may or may not have reached them
          first_pass_delta = '0;
          for (int l = 0; l < int'(job.layers); l++) first_pass_delta[16*l+:16] = 16'hffff;
          if (job.status == ST_OK && !job.empty && equalized_passes(job) == 1) begin
            if (rec.delta != first_pass_delta) fail($sformatf("tag %0d delta", tag));
          end else if (job.status == ST_OK && !job.empty) begin
            for (int l = 0; l < MaxLayer; l++) begin
              automatic logic [15:0] field = l < int'(job.layers) ?
                  scale_entry(tag, l, job.passes - 2)[15:0] : 16'h0000;
              if (rec.delta[16*l+:16] != field) begin
                fail($sformatf("tag %0d layer %0d delta %h, expected %h", tag, l,
                               rec.delta[16*l+:16], field));
              end
            end
          end else if (job.passes > 1) begin
            // A failed job reports the Delta of the last pass it equalized,
            // which depends on when it failed, and zero above its layers
            for (int l = int'(job.layers); l < MaxLayer; l++) begin
              if (rec.delta[16*l+:16] != 0) fail($sformatf("tag %0d delta above its layers", tag));
            end
          end else if (rec.delta != '0 && rec.delta != first_pass_delta) begin
            fail($sformatf("tag %0d delta", tag));
          end
        end
      end
      llr_out.ready <= rst_n && chance(70);
      cpl.ready     <= rst_n && !cpl_hold && chance(60);
    end
  end

  always @(posedge clk) begin
    if (rst_n && ev_slot_drop) drops++;
    if (rst_n && ev_input_err) input_errors++;
    if (rst_n && ev_ul_job_done) job_done_events++;
  end

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------
  task automatic wait_records(input int unsigned limit = 200000);
    int unsigned count;
    int unsigned started = cycle;
    forever begin
      count = 0;
      foreach (expected[tag]) if (records.exists(tag)) count++;
      if (count == expected.size()) break;
      if (cycle - started > limit) begin
        fail($sformatf("%0d of %0d records after %0d cycles", count, expected.size(), limit));
        foreach (expected[tag]) begin
          if (!records.exists(tag)) $display("  tag %0d has no record", tag);
        end
        break;
      end
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
  endtask

  task automatic wait_record(input int unsigned tag, input int unsigned limit);
    int unsigned started = cycle;
    while (!records.exists(tag)) begin
      if (cycle - started > limit) begin
        fail($sformatf("no record of tag %0d after %0d cycles", tag, limit));
        break;
      end
      @(posedge clk);
    end
  endtask

  // Lets the tables be read, sends the slots in turn and waits for every
  // record and feedback record
  task automatic run_slots(input int unsigned first, input int unsigned count,
                           input int unsigned settle = 3000, input int unsigned limit = 200000);
    repeat (settle) @(posedge clk);
    for (int n = 0; n < count; n++) send_slot(first + n);
    wait_records(limit);
    check_feedback_records();
  endtask

  task automatic scenario_basic();
    add_job(1, 10, 0, 4, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(2, 10, 4, 2, 1, 14'h3ff7, 1'b0, ST_OK, ST_OK);
    add_job(5, 10, 6, 1, NUM_LAYER, 14'h0101, 1'b1, ST_OK, ST_OK);
    add_empty(3, 11, ST_OK);
    add_job(4, 12, 10, 3, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (3000) @(posedge clk);
    send_slot(10);
    send_slot(11);
    send_slot(12);
    send_slot(13);
    wait_records();
    if (drops != 1) fail($sformatf("%0d dropped slots, expected 1", drops));
  endtask

  task automatic scenario_reject();
    add_job(10, 20, 0, 4, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(11, 20, 2, 2, 1, 14'h3fff, 1'b0, ST_OK, ST_REJ_OVERLAP);
    add_job(12, 20, 4, 2, 1, 14'h00ff, 1'b1, ST_OK, ST_OK);
    add_job(13, 20, 8, 1, 1, 14'h3fff, 1'b0, ST_OK, ST_REJ_LAST);
    add_job(14, 20, 20, 1, 1, 14'h3fff, 1'b0, ST_REJ_PRB, ST_REJ_PRB);
    add_job(15, 21, 0, 2, 1, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(16, 21, 2, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (3000) @(posedge clk);
    send_slot(20);
    // A descriptor of the bound slot, and a duplicate tag in the next slot
    add_job(17, 20, 30, 1, 1, 14'h3fff, 1'b0, ST_OK, ST_REJ_LAST);
    add_job(18, 19, 30, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_REJ_SLOT_DONE);
    add_job(15, 21, 40, 1, 1, 14'h3fff, 1'b0, ST_OK, ST_REJ_DUPLICATE, 1'b0);
    extra_rejects[15] = ST_REJ_DUPLICATE;
    send_slot(21);
    wait_records();
    if (extra_rejects.size() != 0) fail("no record for the duplicate tag");
  endtask

  task automatic scenario_missing();
    add_job(20, 30, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_SLOT_MISSING);
    add_job(21, 31, 0, 2, 1, 14'h0fff, 1'b0, ST_OK, ST_OK);
    add_job(22, 31, 2, 2, 2, 14'h3ff0, 1'b1, ST_OK, ST_OK);
    add_job(23, 33, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_SLOT_MISSING);
    add_job(24, 35, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(31);
    send_slot(31);
    send_slot(34);
    repeat (2000) @(posedge clk);
    if (records.exists(23)) fail("tag 23 completed on a dropped slot start");
    send_slot(35);
    wait_records();
    if (drops != 2) fail($sformatf("%0d dropped slots, expected 2", drops));
  endtask

  task automatic scenario_corrupt();
    add_job(30, 40, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_INPUT_ERROR);
    add_job(31, 40, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_INPUT_ERROR);
    add_job(32, 41, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(40, 5);
    send_slot(41);
    wait_records();
    if (input_errors != 1) fail($sformatf("%0d input errors, expected 1", input_errors));
  endtask

  task automatic scenario_axi_error();
    error_page = chan_base + 64'(41) * 64'h10000;
    add_job(40, 50, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(41, 50, 2, 1, 1, 14'h3fff, 1'b0, ST_OK, ST_AXI_ERROR);
    add_job(42, 50, 3, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(50);
    wait_records();
  endtask

  task automatic scenario_abort();
    add_job(50, 60, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(51, 60, 2, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    add_job(52, 61, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    add_job(53, 62, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    repeat (2000) @(posedge clk);
    fork
      send_slot(60);
      begin
        repeat (300) @(posedge clk);
        abort_tag       <= 8'd51;
        abort_tag_valid <= 1'b1;
        @(posedge clk);
        abort_tag_valid <= 1'b0;
        repeat (3) @(posedge clk);
        abort_tag_valid <= 1'b1;
        @(posedge clk);
        abort_tag_valid <= 1'b0;
      end
    join
    while (!records.exists(50) || !records.exists(51)) @(posedge clk);
    abort_all <= 1'b1;
    @(posedge clk);
    abort_all <= 1'b0;
    repeat (500) @(posedge clk);
    send_slot(61);
    send_slot(62);
    wait_records();
    if (drops != 2) fail($sformatf("%0d dropped slots, expected 2", drops));
  endtask

  task automatic scenario_flush();
    automatic int unsigned done_pulses = 0;
    add_job(60, 70, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_ABORTED);
    add_job(61, 70, 2, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    add_job(62, 71, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    add_empty(63, 72, ST_ABORTED);
    repeat (2000) @(posedge clk);
    fork
      send_slot(70);
      begin
        repeat (200) @(posedge clk);
        flush_req <= 1'b1;
        forever begin
          @(posedge clk);
          if (flush_done) begin
            done_pulses++;
            foreach (expected[tag]) begin
              if (!records.exists(tag)) fail($sformatf("flush done before the record of tag %0d", tag));
            end
            flush_req <= 1'b0;
            break;
          end
        end
        repeat (100) @(posedge clk);
        if (flush_done) done_pulses++;
      end
    join
    wait_records();
    if (done_pulses != 1) fail($sformatf("%0d flush done pulses", done_pulses));
    // Work goes on after the flush
    add_job(64, 73, 0, 1, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (1000) @(posedge clk);
    send_slot(73);
    wait_records();
    if (!sched_idle) fail("not idle after the last record");
  endtask

  // Counts the descriptors taken while the queue fills: 96 queued and one
  // in each intake register
  task automatic check_queue_full();
    automatic int unsigned taken = 0;
    fork
      begin
        forever begin
          @(posedge clk);
          if (ul_desc.valid && ul_desc.ready) taken++;
        end
      end
      begin
        repeat (20000) @(posedge clk);
      end
    join_any
    disable fork;
    if (taken != 98) fail($sformatf("%0d descriptors taken with the queue full, expected 98", taken));
  endtask

  task automatic scenario_queue_full();
    for (int slot = 0; slot < 4; slot++) begin
      for (int j = 0; j < 32; j++) begin
        add_job(32 * slot + j, 80 + slot, j, 1, 1, 14'(1 << (j % 14)), j == 31, ST_OK, ST_OK);
      end
    end
    add_job(200, 80, 40, 1, 1, 14'h3fff, 1'b0, ST_OK, ST_REJ_SLOT_DONE);
    check_queue_full();
    for (int slot = 0; slot < 4; slot++) send_slot(80 + slot);
    wait_records(400000);
  endtask

  task automatic scenario_out_of_order();
    add_job(70, 6, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(71, 7, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(72, 5, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_SLOT_MISSING);
    repeat (3000) @(posedge clk);
    send_slot(5);
    wait_record(72, 5000);
    send_slot(6);
    send_slot(7);
    wait_records();
    if (drops != 1) fail($sformatf("%0d dropped slots, expected 1", drops));
  endtask

  // One tag in consecutive slots: refused while the first job is queued or
  // running, taken again once its record is out
  task automatic forget_tag(input int unsigned tag);
    records.delete(tag);
    blocks.delete(tag);
    next_symbol.delete(tag);
    next_layer.delete(tag);
    erasing.delete(tag);
  endtask

  task automatic scenario_tag_reuse();
    add_job(7, 10, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(7, 11, 4, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_REJ_DUPLICATE, 1'b0);
    extra_rejects[7] = ST_REJ_DUPLICATE;
    add_job(8, 11, 8, 1, 1, 14'h3fff, 1'b0, ST_OK, ST_OK);
    repeat (3000) @(posedge clk);
    if (extra_rejects.size() != 0) fail("no duplicate record while the first job is queued");
    fork
      send_slot(10);
      begin
        while (blocks.exists(7) ? blocks[7] == 0 : 1'b1) @(posedge clk);
        add_job(7, 11, 12, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_REJ_DUPLICATE, 1'b0);
        extra_rejects[7] = ST_REJ_DUPLICATE;
        while (extra_rejects.size() != 0) @(posedge clk);
        if (records.exists(7)) fail("tag 7 completed before its duplicate was checked");
      end
    join
    while (!records.exists(7)) @(posedge clk);
    forget_tag(7);
    add_job(7, 11, 16, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(11);
    wait_records();
    if (extra_rejects.size() != 0) fail("no record for a duplicate tag");
  endtask

  // Descriptors of slots 7, 5 and 6 give slot 7 the first buffer and slot 5
  // the second. Slot 5 ends first and hands its buffer to slot 6, and every
  // slot is taken and completes.
  task automatic scenario_out_of_order_hang();
    add_job(74, 7, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(75, 5, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(76, 6, 0, 1, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (3000) @(posedge clk);
    send_slot(5);
    send_slot(6);
    send_slot(7);
    wait_records();
    if (drops != 0) fail($sformatf("%0d dropped slots, expected none", drops));
  endtask

  // Abort of all with the queue full: the two descriptors in the intake
  // stages are aborted with the queued jobs, every job completes without
  // its slot, and the slots that follow are dropped
  task automatic scenario_abort_intake();
    for (int slot = 0; slot < 3; slot++) begin
      for (int j = 0; j < 32; j++) begin
        add_job(32 * slot + j, 80 + slot, j, 1, 1, 14'(1 << (j % 14)), j == 31, ST_OK,
                ST_ABORTED);
      end
    end
    add_job(96, 83, 0, 1, 1, 14'h0003, 1'b0, ST_OK, ST_ABORTED);
    add_job(97, 83, 1, 1, 1, 14'h000c, 1'b1, ST_OK, ST_ABORTED);
    check_queue_full();
    abort_all <= 1'b1;
    @(posedge clk);
    abort_all <= 1'b0;
    wait_records(400000);
    for (int slot = 0; slot < 4; slot++) send_slot(80 + slot);
    if (drops != 4) fail($sformatf("%0d dropped slots, expected 4", drops));
  endtask

  // Abort of two jobs whose blocks have all left while their records wait
  // for the completion ring, which keep OK, and of a queued job of the next
  // slot
  task automatic scenario_abort_done();
    add_job(56, 64, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(58, 64, 4, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(57, 65, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    repeat (2000) @(posedge clk);
    cpl_hold = 1'b1;
    fork
      send_slot(64, -1, 120);
      begin
        while ((blocks.exists(56) ? blocks[56] != expected[56].blocks : 1'b1) ||
               (blocks.exists(58) ? blocks[58] != expected[58].blocks : 1'b1)) begin
          @(posedge clk);
        end
        repeat (20) @(posedge clk);
        if (records.exists(56) || records.exists(58)) begin
          fail("record written with the completion ring stopped");
        end
        abort_tag       <= 8'd56;
        abort_tag_valid <= 1'b1;
        @(posedge clk);
        abort_tag       <= 8'd58;
        @(posedge clk);
        abort_tag       <= 8'd57;
        @(posedge clk);
        abort_tag_valid <= 1'b0;
        repeat (20) @(posedge clk);
        cpl_hold = 1'b0;
      end
    join
    wait_records();
  endtask

  // Slot 20 starts with two of its four jobs queued. The third arrives
  // while the slot runs and the fourth after the slot has ended, and both
  // are rejected.
  task automatic scenario_late_descriptor();
    add_job(120, 20, 0, 2, 1, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(121, 20, 2, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    fork
      send_slot(20);
      begin
        while (!(slot_event_valid && slot_event.kind == zm_ingest_pkg::SLOT_ACCEPTED)) begin
          @(posedge clk);
        end
        add_job(122, 20, 4, 1, 1, 14'h3fff, 1'b0, ST_OK, ST_REJ_SLOT_DONE);
        add_job(124, 21, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
      end
    join
    wait_record(120, 20000);
    wait_record(121, 20000);
    repeat (500) @(posedge clk);
    add_job(123, 20, 5, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_REJ_SLOT_DONE);
    wait_record(123, 2000);
    send_slot(21);
    wait_records();
    if (drops != 0) fail($sformatf("%0d dropped slots, expected none", drops));
  endtask

  // A descriptor of slot 6 arrives while the start of slot 6 waits for the
  // buffer of slot 5, which the stopped completion ring keeps. The slot is
  // then taken, so the descriptor is rejected.
  task automatic scenario_late_while_binding();
    add_job(130, 7, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(131, 5, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(132, 6, 0, 1, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    repeat (3000) @(posedge clk);
    cpl_hold = 1'b1;
    send_slot(5);
    fork
      send_slot(6);
      begin
        do @(posedge clk); while (!(slot_query.valid && slot_query.ready));
        add_job(133, 6, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_REJ_SLOT_DONE);
        repeat (1000) @(posedge clk);
        if (slot_answer.valid) fail("slot 6 answered while slot 5 held both buffers");
        cpl_hold = 1'b0;
      end
    join
    send_slot(7);
    wait_records();
    if (drops != 0) fail($sformatf("%0d dropped slots, expected none", drops));
  endtask

  // A job-less slot start with no predecessor is dropped and changes
  // nothing. A corrupted number in place of slot 41 is newer than the newest
  // slot but does not follow slot 40, so it loses slot 41 only, and slots 42
  // and 50 run.
  task automatic scenario_corrupt_number();
    add_job(110, 40, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(111, 40, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(112, 41, 0, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_SLOT_MISSING);
    add_job(114, 42, 0, 1, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(104);
    add_job(113, 50, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (1000) @(posedge clk);
    if (record_count != 0) fail("record written after a dropped slot start");
    send_slot(40);
    send_slot(45);
    repeat (1000) @(posedge clk);
    if (records.exists(112)) fail("slot 41 retired at the corrupted number");
    send_slot(42);
    send_slot(50);
    wait_records();
    if (drops != 2) fail($sformatf("%0d dropped slots, expected 2", drops));
  endtask

  // ABORT_ALL with the answer that binds slot 60: the slot is taken and its
  // jobs are aborted, and slot 61, whose only job was aborted with them, is
  // dropped. ABORT_ALL with the start of slot 62 gives the same as slot 60.
  task automatic scenario_abort_binding();
    add_job(140, 60, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_ABORTED);
    add_job(141, 60, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    add_job(142, 61, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    repeat (2000) @(posedge clk);
    send_slot(60, -1, 40, 1'b0, 1'b1);
    if (drops != 0) fail("slot 60 dropped");
    add_job(143, 62, 0, 2, 1, 14'h3fff, 1'b0, ST_OK, ST_ABORTED);
    add_job(144, 62, 2, 1, 2, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    repeat (2000) @(posedge clk);
    send_slot(61);
    if (drops != 1) fail("slot 61 taken although its only job was aborted");
    send_slot(62, -1, 40, 1'b1, 1'b0);
    add_job(145, 63, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(63);
    wait_records();
    if (drops != 1) fail($sformatf("%0d dropped slots, expected 1", drops));
  endtask

  // Four queued slots and a stream that skips them all. The first job-less
  // start has no predecessor and changes nothing. The second follows it by
  // one, so the four slots complete as missing, the descriptor of a later
  // slot gets a slot entry and the later slots run.
  task automatic scenario_stream_gap();
    for (int s = 0; s < 4; s++) begin
      add_job(160 + s, 30 + s, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_SLOT_MISSING);
    end
    add_job(164, 40, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(38);
    repeat (2000) @(posedge clk);
    if (record_count != 0) fail("record written after the first job-less slot start");
    send_slot(39);
    for (int s = 0; s < 4; s++) wait_record(160 + s, 5000);
    if (records.exists(164)) fail("job of slot 40 recorded before its slot");
    add_job(165, 41, 0, 1, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(40);
    send_slot(41);
    wait_records();
    if (drops != 2) fail($sformatf("%0d dropped slots, expected 2", drops));
  endtask

  // Slot 254 runs and slots 255 and 0 follow with no job. Each follows its
  // predecessor by one, so slot 0 becomes the newest slot. Late descriptors
  // of slots 255 and 0 are rejected and an early one of slot 1 is taken.
  task automatic scenario_idle_stream();
    add_job(170, 254, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(254);
    send_slot(255);
    send_slot(0);
    add_job(171, 255, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_REJ_SLOT_DONE);
    add_job(172, 0, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_REJ_SLOT_DONE);
    add_job(173, 1, 0, 1, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    wait_record(171, 2000);
    wait_record(172, 2000);
    repeat (2000) @(posedge clk);
    send_slot(1);
    wait_records();
    if (drops != 2) fail($sformatf("%0d dropped slots, expected 2", drops));
  endtask

  // A job record read while the completion ring is stopped gives way to a
  // rejection that ends after it, so the rejection is written first
  task automatic scenario_record_order();
    add_job(180, 80, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    cpl_hold = 1'b1;
    send_slot(80);
    while (blocks.exists(180) ? blocks[180] != expected[180].blocks : 1'b1) @(posedge clk);
    repeat (50) @(posedge clk);
    add_job(181, 79, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_REJ_SLOT_DONE);
    repeat (200) @(posedge clk);
    if (record_count != 0) fail("record written with the completion ring stopped");
    cpl_hold = 1'b0;
    wait_records();
    if (record_tags.size() != 2 || record_tags[0] != 181) begin
      fail($sformatf("records in order %p, expected 181 first", record_tags));
    end
  endtask

  // An offer that the completion path refuses, as a ring with an invalid
  // SIZE does, is held with its payload until it is taken, so the job
  // record offered first stays ahead of a rejection that ends after it
  task automatic scenario_refused_offer();
    add_job(185, 85, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    cpl_hold   = 1'b1;
    cpl_refuse = 1'b1;
    send_slot(85);
    while (!cpl.valid) @(posedge clk);
    add_job(186, 84, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_REJ_SLOT_DONE);
    repeat (200) @(posedge clk);
    if (record_count != 0) fail("record written with the completion path refusing");
    cpl_refuse = 1'b0;
    cpl_hold   = 1'b0;
    wait_records();
    if (record_tags.size() != 2 || record_tags[0] != 185) begin
      fail($sformatf("records in order %p, expected the held record of 185 first", record_tags));
    end
  endtask

  // One descriptor at a time with the scheduler otherwise empty: it is busy
  // from the cycle after a descriptor is taken until that descriptor's
  // record has been written
  bit          check_idle = 1'b0;
  int unsigned outstanding = 0;

  always @(posedge clk) begin
    if (rst_n && check_idle && outstanding != 0 && sched_idle) begin
      fail($sformatf("idle with %0d descriptors taken and not recorded", outstanding));
    end
    if (rst_n && ul_desc.valid && ul_desc.ready) outstanding++;
    if (rst_n && cpl.valid && cpl.ready) outstanding--;
  end

  task automatic scenario_idle_intake();
    repeat (200) @(posedge clk);
    if (!sched_idle) fail("not idle before the first descriptor");
    check_idle = 1'b1;
    add_job(150, 70, 20, 1, 1, 14'h3fff, 1'b0, ST_REJ_PRB, ST_REJ_PRB);
    wait_record(150, 2000);
    repeat (200) @(posedge clk);
    add_job(151, 70, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(70);
    wait_records();
    repeat (200) @(posedge clk);
    if (!sched_idle) fail("not idle after the last record");
  endtask

  // Reset in the middle of traffic: the models forget everything in flight
  task automatic reset_engine();
    rst_n <= 1'b0;
    @(posedge clk);
    desc_queue.delete();
    noise_beats.delete();
    chan_beats.delete();
    gram_jobs.delete();
    weight_jobs.delete();
    stats_queue.delete();
    store_queue.delete();
    mf_queue.delete();
    eq_done_queue.delete();
    fb_done_queue.delete();
    soft_queue[0].delete();
    soft_queue[1].delete();
    delta_queue.delete();
    delta_instance.delete();
    delta_held.delete();
    delta_held_instance.delete();
    fb_jobs.delete();
    soft_sent.delete();
    fb_stats_sent.delete();
    fb_records.delete();
    fb_done_pending = 0;
    llr_queue.delete();
    llr_last_queue.delete();
    row_count = 0;
    spill_beats.delete();
    sent_beats.delete();
    sent_record.delete();
    unit_tag.delete();
    spill_mem.delete();
    spill_set.delete();
    reload_unit.delete();
    reload_end.delete();
    reload_step.delete();
    reloaded.delete();
    expected.delete();
    records.delete();
    blocks.delete();
    next_symbol.delete();
    next_layer.delete();
    erasing.delete();
    for (int r = 0; r < NumSlotBuf * NumSymbol; r++) begin
      released[r] = 1'b1;
      written[r]  = 1'b0;
      readers[r]  = 0;
    end
    slot_query.valid  <= 1'b0;
    slot_answer.ready <= 1'b0;
    symbol_done_valid <= 1'b0;
    slot_event_valid  <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (ul_desc.ready || cpl.valid || noise_req.valid || chan_req.valid || gram_req.valid ||
          gram_rows.valid || weight_job.valid || slot_answer.valid || slot_query.ready ||
          mf_req.valid || eq_cmd.valid || llr_out.valid || llr_in.ready || release_valid ||
          flush_done || fb_weight_job.valid || fb_cmd.valid || fb_gram.valid ||
          spill_wr_req.valid || spill_wr_data.valid || spill_rd_req.valid || feedback_burst ||
          fb_done.ready || soft_done.ready || delta.ready || fb_weight_stats.ready) begin
        fail("port active in reset");
      end
    end
    record_count    = 0;
    job_done_events = 0;
    drops           = 0;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic scenario_reset();
    add_job(80, 100, 0, 4, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(81, 100, 4, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(82, 101, 0, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    fork
      send_slot(100);
      repeat (250) @(posedge clk);
    join_any
    disable fork;
    reset_engine();
    add_job(80, 110, 0, 2, 1, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(83, 110, 2, 3, 2, 14'h3f0f, 1'b1, ST_OK, ST_OK);
    add_empty(84, 111, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(110);
    send_slot(111);
    wait_records();
  endtask

  // A channel table across a carry out of the low 32 address bits
  task automatic scenario_address_carry();
    chan_base = 64'h0000_0001_0000_0000 - 64'h4000 - 64'(91) * 64'h10000;
    add_job(90, 120, 0, 1, 1, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(91, 120, 1, 12, 2, 14'h0fff, 1'b1, ST_OK, ST_OK);
    repeat (6000) @(posedge clk);
    send_slot(120);
    wait_records();
  endtask

  // --------------------------------------------------------------------------
  // Feedback passes
  // --------------------------------------------------------------------------
  // One two-pass slot with jobs of both waveforms, a cleared symbol, a
  // single-layer job and a job that ends on symbol 9
  task automatic scenario_two_pass();
    add_job(200, 50, 0, 3, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(201, 50, 3, 2, 1, 14'h3ff7, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(202, 50, 5, 1, NUM_LAYER, 14'h0301, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    run_slots(50, 1);
  endtask

  // Three- and four-pass jobs in one slot, then a four-pass slot alone
  task automatic scenario_multi_pass();
    add_job(210, 51, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 3);
    add_job(211, 51, 2, 1, 1, 14'h2000, 1'b1, ST_OK, ST_OK, 1'b1, 4);
    add_job(212, 52, 0, 2, 3, 14'h0ff0, 1'b1, ST_OK, ST_OK, 1'b1, 4);
    run_slots(51, 2);
  endtask

  // One-, two- and four-pass jobs in one slot beside an empty-slot
  // descriptor, then a single-pass slot whose first pass overlaps the
  // feedback passes of the first
  task automatic scenario_mixed_passes();
    add_job(220, 53, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 1);
    add_job(221, 53, 2, 2, 1, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(222, 53, 4, 1, 2, 14'h1fff, 1'b1, ST_OK, ST_OK, 1'b1, 4);
    add_job(223, 54, 0, 3, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 1);
    add_empty(224, 55, ST_OK);
    run_slots(53, 3);
  endtask

  // One two-pass slot beside a single-pass job, every Gram spilled and
  // reloaded
  task automatic scenario_spill_reload();
    add_job(150, 80, 0, 3, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(151, 80, 3, 2, NUM_LAYER, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 1);
    add_job(152, 80, 5, 2, 1, 14'h0ff7, 1'b1, ST_OK, ST_OK, 1'b1, 3);
    run_slots(80, 1);
    check_reloads();
    if (spill_write_count != 9 + 6) begin
      fail($sformatf("%0d spill writes, expected 15", spill_write_count));
    end
    if (spill_set[150] != 0 || spill_set[152] != 0) fail("first entry not in spill set 0");
  endtask

  // Four two-pass slots back to back take spill sets 0, 1, 2 and 0
  task automatic scenario_spill_wrap();
    for (int n = 0; n < 4; n++) begin
      add_job(160 + 2 * n, 81 + n, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
      add_job(161 + 2 * n, 81 + n, 2, 3, 1, 14'h1fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    end
    run_slots(81, 4, 4000);
    check_reloads();
    for (int n = 0; n < 4; n++) begin
      if (spill_set[160+2*n] != n % 3 || spill_set[161+2*n] != n % 3) begin
        fail($sformatf("slot %0d spilled to set %0d, expected %0d", 81 + n, spill_set[160+2*n],
                       n % 3));
      end
    end
  endtask

  // A spill write error fails its job, which is never reloaded
  task automatic scenario_spill_write_error();
    spill_write_error_tag = 171;
    add_job(170, 85, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(171, 85, 2, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_AXI_ERROR, 1'b1, 2);
    run_slots(85, 1);
    check_reloads();
    if (reload_end.exists(171)) fail("tag 171 reloaded after its spill write failed");
  endtask

  // A reload read error fails its job, and every beat of it is still sent
  task automatic scenario_spill_read_error();
    spill_read_error_tag = 173;
    add_job(172, 86, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(173, 86, 2, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_AXI_ERROR, 1'b1, 3);
    repeat (3000) @(posedge clk);
    send_slot(86);
    wait_records();
    check_reloads();
    if (!reload_end.exists(173)) fail("tag 173 took no reload");
  endtask

  // Slot 90 is in its feedback pass when slot 92 takes its buffer. Slot
  // 92's tables are read and its first pass runs in buffer 0 behind the
  // releases of slot 90's last pass, each symbol on its own samples.
  task automatic scenario_handover_overlap();
    fb_done_percent = 1;
    add_job(180, 90, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(181, 90, 2, 3, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    add_job(182, 91, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 1);
    add_job(183, 92, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(184, 92, 2, 1, 1, 14'h1fff, 1'b1, ST_OK, ST_OK, 1'b1, 1);
    run_slots(90, 3);
    check_reloads();
    begin
      automatic int unsigned fb_end = last_command_cycle[pass_key(180, 0, 1)];
      if (last_command_cycle[pass_key(181, 0, 1)] > fb_end) begin
        fb_end = last_command_cycle[pass_key(181, 0, 1)];
      end
      $display("slot 90 feedback ends at %0d, slot 92 Gram request at %0d, answer at %0d, first command at %0d",
               fb_end, gram_req_cycle[183], answer_cycle[92],
               first_command_cycle[pass_key(183, 0, 0)]);
      if (gram_req_cycle[183] >= fb_end) fail("slot 92 tables read after slot 90's feedback pass");
      if (answer_cycle[92] >= fb_end) fail("slot 92 answered after slot 90's feedback pass");
      if (first_command_cycle[pass_key(183, 0, 0)] >= fb_end) begin
        fail("slot 92 first pass after slot 90's feedback pass");
      end
    end
  endtask

  // Five two-pass slots back to back with slow feedback passes. Spill sets
  // run 0, 1, 2, 0, 1, and slot 98 waits with its Gram requests until slot
  // 95 has walked its feedback pass past symbol 9
  task automatic scenario_spill_set_wait();
    fb_done_percent = 1;
    for (int n = 0; n < 5; n++) begin
      add_job(186 + 2 * n, 95 + n, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
      add_job(187 + 2 * n, 95 + n, 2, 3, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    end
    run_slots(95, 5, 4000, 400000);
    check_reloads();
    for (int n = 0; n < 5; n++) begin
      if (spill_set[186+2*n] != n % 3 || spill_set[187+2*n] != n % 3) begin
        fail($sformatf("slot %0d spilled to set %0d, expected %0d", 95 + n, spill_set[186+2*n],
                       n % 3));
      end
    end
    begin
      automatic int unsigned freed = symbol_command_cycle[pass_key(186, 9, 1)];
      automatic int unsigned blocked = gram_req_cycle[186 + 6] - answer_cycle[96];
      $display("slot 95 pass 1 symbol 9 at %0d, slot 98 Gram request at %0d, set wait cycles %0d",
               freed, gram_req_cycle[186 + 6], set_wait_cycles);
      if (gram_req_cycle[186 + 6] <= freed) fail("slot 98 spilled into set 0 ahead of slot 95");
      if (set_wait_cycles == 0) fail("no Gram request waited for a spill set");
      if (blocked == 0) fail("slot 98 Gram request before slot 96 was answered");
    end
  endtask

  // Slot 102 is answered into buffer 0 while slot 100 still owns its
  // regions, so its samples wait for the releases of slot 100's last pass. Slot 103 is
  // answered into buffer 1 while slot 101 still owns its regions, and waits
  // for them in the same way. Slot 102 turns corrupt
  // after three symbols while slot 100 still runs, which fails slot 102's
  // jobs only, and slot 104 takes buffer 0 while slot 100 still holds
  // regions that slot 102 never wrote.
  task automatic scenario_handover_wait();
    fb_done_percent = 1;
    add_job(200, 100, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(201, 100, 2, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    add_job(202, 101, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    add_job(203, 102, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_INPUT_ERROR, 1'b1, 2);
    add_job(204, 103, 0, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 1);
    add_job(205, 104, 0, 1, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 1);
    repeat (3000) @(posedge clk);
    send_slot(100);
    send_slot(101);
    send_slot(102, 3);
    send_slot(103);
    send_slot(104);
    wait_records(400000);
    check_feedback_records();
    begin
      automatic int unsigned fb_end = last_command_cycle[pass_key(200, 0, 1)];
      $display("slot 100 feedback ends at %0d, slot 102 answered at %0d and corrupt at %0d, slot 104 answered at %0d",
               fb_end, answer_cycle[102], corrupt_cycle[102], answer_cycle[104]);
      if (answer_cycle[102] >= fb_end) fail("slot 102 answered after slot 100's feedback pass");
      if (corrupt_cycle[102] >= fb_end) fail("slot 102 corrupt after slot 100's feedback pass");
      if (answer_cycle[103] <= first_command_cycle[pass_key(202, 0, 0)]) begin
        fail("slot 103 answered before slot 101's first pass");
      end
      if (region_wait[102] == 0) fail("slot 102 found its first region free");
      if (region_wait[103] == 0) fail("slot 103 found its first region free");
      if (input_errors != 1) fail($sformatf("%0d input errors, expected 1", input_errors));
    end
  endtask

  // Slot 131 turns corrupt inside symbol 0 after its first pass has begun,
  // so its job fails in pass 0 and holds every region of buffer 1, none of
  // them written, until its erasure pass, which waits behind the slow
  // feedback pass of slot 130. Slot 132 takes buffer 0 and turns corrupt at
  // once. Slot 133 takes buffer 1 as heir and writes its symbols while slot
  // 131 still holds the regions, and runs OK on its own samples.
  task automatic scenario_heir_arrival();
    fb_done_percent = 1;
    add_job(110, 130, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(111, 130, 2, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    add_job(112, 131, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_INPUT_ERROR, 1'b1, 2);
    add_job(113, 132, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_INPUT_ERROR, 1'b1, 1);
    add_job(114, 133, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 1);
    repeat (3000) @(posedge clk);
    send_slot(130);
    send_slot(131, 0, 40, 1'b0, 1'b0, 200);
    send_slot(132, 0);
    send_slot(133);
    wait_records(400000);
    check_feedback_records();
    begin
      automatic int unsigned held_until = first_command_cycle[pass_key(112, 0, 1)];
      $display("slot 133 answered at %0d, symbol 0 written at %0d, slot 131 erasure pass at %0d",
               answer_cycle[133], symbol_cycle[133*NumSymbol], held_until);
      if (!symbol_cycle.exists(133 * NumSymbol) || symbol_cycle[133*NumSymbol] >= held_until) begin
        fail("slot 133 wrote symbol 0 after slot 131 gave up its region");
      end
      if (input_errors != 2) fail($sformatf("%0d input errors, expected 2", input_errors));
    end
  endtask

  // Tag 71 is aborted once its pass-1 record is sent, and its figures are
  // held until 1,000 cycles after its completion record. A job of slot 142
  // reuses tag 71 in the same buffer, and its tables are read only once
  // those figures have arrived.
  task automatic scenario_late_figures();
    int unsigned first_record = 0;
    fb_hold_tag    = 71;
    fb_hold_cycles = 1000;
    add_job(70, 140, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(71, 140, 2, 1, 1, 14'h0030, 1'b1, ST_OK, ST_ABORTED, 1'b1, 2);
    add_job(72, 141, 0, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 1);
    expected[71].passes_done = 1;
    repeat (3000) @(posedge clk);
    fork
      send_slot(140);
      begin
        wait_feedback_record(71, 1);
        abort_one(71);
      end
    join
    wait_record(71, 100000);
    first_record = record_cycle[71];
    forget_tag(71);
    add_job(71, 142, 2, 1, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 1);
    send_slot(141);
    send_slot(142);
    wait_records();
    begin
      automatic int unsigned figures = fb_stats_cycle.exists(pass_key(71, 0, 1)) ?
          fb_stats_cycle[pass_key(71, 0, 1)] : 0;
      $display("tag 71 record at %0d, its pass-1 figures at %0d, its reuse read at %0d",
               first_record, figures, gram_req_cycle[71]);
      if (figures == 0) fail("tag 71 figures never sent");
      else if (first_record >= figures) fail("tag 71 figures arrived before its record");
      if (gram_req_cycle[71] <= figures) fail("tag 71 reused before its late figures arrived");
    end
  endtask

  // Soft rows of the first pass held back, so the first-pass commands of the
  // entry pile up in the command, register and soft-row queues
  int unsigned commands_peak = 0;

  always @(posedge clk) begin
    for (int e = 0; e < NumEntry; e++) begin
      if (rst_n && int'(dut.entry_commands[e]) > int'(commands_peak)) begin
        commands_peak <= int'(dut.entry_commands[e]);
      end
    end
  end

  task automatic scenario_first_pass_backlog();
    soft_hold_lane = 0;
    add_job(120, 150, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(121, 150, 2, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    run_slots(150, 1);
    $display("peak of %0d first-pass commands of one entry, bound %0d", commands_peak,
             CmdDepth + 1 + SoftDepth);
    if (commands_peak > CmdDepth + 1 + SoftDepth) fail("first-pass command count above its bound");
    if (commands_peak < SoftDepth) fail("first-pass commands never filled the soft-row queue");
  endtask

  // Every job took one feedback record per pass after its first
  task automatic check_feedback_records();
    foreach (expected[tag]) begin
      if (expected[tag].status == ST_OK && !expected[tag].empty) begin
        for (int p = 1; p < int'(equalized_passes(expected[tag])); p++) begin
          if (!fb_records.exists(pass_key(tag, 0, p))) begin
            fail($sformatf("tag %0d has no feedback record of pass %0d", tag, p));
          end
        end
      end
    end
  endtask

  // Two three-pass jobs on every symbol whose soft rows of pass 1 are held
  // back, so the non-final commands of the pass queue up to the limit
  task automatic scenario_soft_backlog();
    soft_hold_lane = 1;
    add_job(240, 58, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 3);
    add_job(241, 58, 2, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 3);
    run_slots(58, 1);
  endtask

  // Slot n has a three-pass job on symbol 13 only and slot n+1 a two-pass
  // job on every symbol, with soft rows returned late, so every command
  // of a later pass waits for the soft rows of its symbol
  task automatic scenario_soft_order();
    soft_wait = 400;
    add_job(230, 56, 0, 1, 2, 14'h2000, 1'b1, ST_OK, ST_OK, 1'b1, 3);
    add_job(231, 57, 0, 4, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    run_slots(56, 2);
  endtask

  // Three slots of 32 two-pass jobs fill the queue of 96 jobs
  task automatic scenario_queue_two_pass();
    for (int n = 0; n < 3; n++) begin
      for (int j = 0; j < 32; j++) begin
        add_job(n * 32 + j, 72 + n, 3 * j, 3, 1 + (j % 2), 14'h0401 << (j % 3), j == 31,
                ST_OK, ST_OK, 1'b1, 2);
      end
    end
    run_slots(72, 3, 12000);
  endtask

  task automatic wait_commands(input int unsigned tag, input int unsigned pass,
                               input int unsigned count);
    int unsigned started = cycle;
    while (!(commands_seen.exists(pass_key(tag, 0, pass)) &&
             commands_seen[pass_key(tag, 0, pass)] >= count)) begin
      if (cycle - started > 100000) begin
        fail($sformatf("tag %0d never sent %0d commands in pass %0d", tag, count, pass));
        break;
      end
      @(posedge clk);
    end
  endtask

  task automatic wait_feedback_record(input int unsigned tag, input int unsigned pass);
    int unsigned started = cycle;
    while (!fb_records.exists(pass_key(tag, 0, pass))) begin
      if (cycle - started > 100000) begin
        fail($sformatf("tag %0d has no feedback record of pass %0d", tag, pass));
        break;
      end
      @(posedge clk);
    end
  endtask

  task automatic abort_one(input int unsigned tag);
    abort_tag       <= 8'(tag);
    abort_tag_valid <= 1'b1;
    @(posedge clk);
    abort_tag_valid <= 1'b0;
  endtask

  // A two-pass job aborted at symbol 6 of its first pass sends nothing more
  // in that pass and all its blocks as erasures in pass 1, beside a job
  // that goes on
  task automatic scenario_abort_first_pass();
    add_job(240, 60, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_ABORTED, 1'b1, 2);
    add_job(241, 60, 2, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    expected[240].passes_done = 0;
    repeat (3000) @(posedge clk);
    fork
      send_slot(60);
      begin
        wait_commands(240, 0, 6);
        abort_one(240);
      end
    join
    wait_records();
    if (commands_seen[pass_key(240, 0, 0)] > 6 + CmdDepth) begin
      fail($sformatf("tag 240 sent %0d first-pass commands after its abort",
                     commands_seen[pass_key(240, 0, 0)]));
    end
    if (commands_seen[pass_key(240, 0, 1)] != 14) fail("tag 240 did not send 14 erasures in pass 1");
  endtask

  // A two-pass job aborted after its slot start is accepted and before its
  // first symbol sends no first-pass command, and its 14 erasures of pass 1
  // are counted to it, beside a single-pass job that goes on
  task automatic scenario_abort_bound();
    add_job(244, 59, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_ABORTED, 1'b1, 2);
    add_job(245, 59, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 1);
    expected[244].passes_done = 0;
    repeat (3000) @(posedge clk);
    fork
      send_slot(59, -1, 1000);
      begin
        repeat (300) @(posedge clk);
        abort_one(244);
      end
    join
    wait_records();
    if (commands_seen.exists(pass_key(244, 0, 0))) fail("tag 244 sent a first-pass command");
    if (!commands_seen.exists(pass_key(244, 0, 1)) || commands_seen[pass_key(244, 0, 1)] != 14)
      fail("tag 244 did not send 14 erasures in pass 1");
  endtask

  // Aborts in the second pass: a three-pass job once its feedback record is
  // sent (during its re-inversion), a two-pass job after four feedback
  // commands, and a two-pass job of the next slot while it is queued
  task automatic scenario_abort_feedback();
    soft_wait = 60;
    add_job(250, 61, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_ABORTED, 1'b1, 3);
    add_job(251, 61, 2, 2, 1, 14'h3fff, 1'b0, ST_OK, ST_ABORTED, 1'b1, 2);
    add_job(252, 61, 4, 1, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 3);
    add_job(253, 62, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_ABORTED, 1'b1, 2);
    expected[250].passes_done = 1;
    expected[251].passes_done = 1;
    expected[253].passes_done = 0;
    repeat (3000) @(posedge clk);
    fork
      send_slot(61);
      begin
        wait_feedback_record(250, 1);
        abort_one(250);
        wait_commands(251, 1, 4);
        abort_one(251);
        abort_one(253);
      end
    join
    send_slot(62);
    wait_records();
    if (fb_records.exists(pass_key(250, 0, 2))) fail("tag 250 took a record in pass 2");
    if (commands_seen[pass_key(250, 0, 1)] > CmdDepth + 1) begin
      fail($sformatf("tag 250 sent %0d commands in the pass of its abort",
                     commands_seen[pass_key(250, 0, 1)]));
    end
    if (commands_seen[pass_key(250, 0, 2)] != 14) fail("tag 250 did not send 14 erasures in pass 2");
  endtask

  // ABORT_ALL while slot 63 is in its second pass and slot 64 is queued or
  // in its first, then a two-pass slot
  task automatic scenario_abort_all_feedback();
    add_job(160, 63, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_ABORTED, 1'b1, 3);
    add_job(161, 63, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_ABORTED, 1'b1, 2);
    add_job(162, 64, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_ABORTED, 1'b1, 2);
    repeat (3000) @(posedge clk);
    fork
      begin
        send_slot(63);
        send_slot(64);
      end
      begin
        wait_commands(160, 1, 3);
        abort_all <= 1'b1;
        @(posedge clk);
        abort_all <= 1'b0;
      end
    join
    for (int tag = 160; tag < 163; tag++) wait_record(tag, 100000);
    add_job(163, 65, 0, 1, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    repeat (3000) @(posedge clk);
    send_slot(65);
    wait_records();
  endtask

  // Flush while slot 66 is in its second pass, then a two-pass slot
  task automatic scenario_flush_feedback();
    add_job(170, 66, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_ABORTED, 1'b1, 2);
    add_job(171, 66, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_ABORTED, 1'b1, 4);
    add_job(172, 67, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_ABORTED, 1'b1, 2);
    repeat (3000) @(posedge clk);
    fork
      send_slot(66);
      begin
        wait_commands(170, 1, 5);
        flush_req <= 1'b1;
        while (!flush_done) @(posedge clk);
        flush_req <= 1'b0;
        repeat (2) @(posedge clk);
        foreach (expected[tag]) begin
          if (!records.exists(tag)) fail($sformatf("flush_done before the record of tag %0d", tag));
        end
      end
    join
    wait_records();
    add_job(173, 68, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    repeat (3000) @(posedge clk);
    send_slot(68);
    wait_records();
  endtask

  // Reset while slot 69 is in its second pass, then two-pass slots again
  task automatic scenario_reset_feedback();
    add_job(176, 69, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 3);
    add_job(177, 69, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    repeat (3000) @(posedge clk);
    fork
      send_slot(69);
      begin
        wait_commands(176, 1, 4);
        @(posedge clk);
      end
    join_any
    disable fork;
    reset_engine();
    commands_seen.delete();
    add_job(176, 70, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(178, 70, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 3);
    add_job(179, 71, 0, 1, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    repeat (3000) @(posedge clk);
    send_slot(70);
    send_slot(71);
    wait_records();
    check_feedback_records();
  endtask

  task automatic scenario_job_count();
    for (int j = 0; j < 32; j++) add_job(100 + j, 90, 2 * j, 2, 1, 14'h0003, 1'b0, ST_OK, ST_OK);
    add_job(140, 90, 100, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_REJ_JOB_COUNT);
    add_job(141, 90, 101, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_REJ_JOB_COUNT);
    repeat (8000) @(posedge clk);
    send_slot(90);
    wait_records();
  endtask

  // Three jobs without last_in_slot, the one of a far slot posted first.
  // Slot 165 takes buffer 0 and slot 161 buffer 1, slot 161 runs and hands
  // its buffer to slot 162 after its first pass, and slot 165 runs last.
  task automatic scenario_far_slot_ahead();
    add_job(170, 165, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(171, 161, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(172, 162, 2, 3, 1, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    repeat (3000) @(posedge clk);
    fork
      begin
        send_slot(161);
        send_slot(162);
        send_slot(165);
      end
    join_none
    wait_records(100000);
    check_feedback_records();
    if (drops != 0) fail($sformatf("%0d dropped slots, expected none", drops));
  endtask

  // Jobs with symbol_mask 0 and two, three and four passes beside a
  // one-pass and a two-pass job with data, then three slots of one job
  // each. The mask-0 jobs end OK with their first pass and take no
  // feedback record.
  task automatic scenario_mask_zero_passes();
    add_job(180, 170, 0, 2, 2, 14'h0000, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(181, 170, 2, 2, 1, 14'h0000, 1'b0, ST_OK, ST_OK, 1'b1, 3);
    add_job(182, 170, 4, 1, NUM_LAYER, 14'h0000, 1'b0, ST_OK, ST_OK, 1'b1, 4);
    add_job(183, 170, 5, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 1);
    add_job(184, 170, 7, 1, 1, 14'h1ff8, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    add_job(185, 171, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    add_job(186, 172, 0, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 1);
    add_job(187, 173, 0, 1, 2, 14'h0f0f, 1'b1, ST_OK, ST_OK, 1'b1, 3);
    run_slots(170, 4);
    for (int tag = 180; tag <= 182; tag++) begin
      if (fb_records.exists(pass_key(tag, 0, 1))) fail($sformatf("tag %0d feedback record", tag));
      check_first_pass_record(tag);
    end
  endtask

  // The record of a job whose final pass is pass 0 carries the
  // weight_stats beat sent for it and Delta_p = 1 on each of its layers
  task automatic check_first_pass_record(input int unsigned tag);
    if (!stats_sent.exists(tag)) begin
      fail($sformatf("tag %0d has no weight_stats", tag));
    end else if (!record_data.exists(tag)) begin
      fail($sformatf("tag %0d has no record", tag));
    end else begin
      automatic weight_stats_t stats = stats_sent[tag];
      automatic cpl_rec_t      rec = record_data[tag];
      if (rec.singular_count != stats.singular_count ||
          rec.residual_count != stats.residual_count ||
          rec.fallback_count != stats.fallback_count) begin
        fail($sformatf("tag %0d counts differ from its weight_stats", tag));
      end
      for (int l = 0; l < MaxLayer; l++) begin
        automatic logic [15:0] field = l < int'(expected[tag].layers) ? 16'hffff : 16'h0000;
        if (rec.kappa[16*l+:16] != stats.kappa[l] || rec.gamma[16*l+:16] != stats.gamma[l] ||
            rec.sinr_log2[16*l+:16] != stats.sinr_log2[l]) begin
          fail($sformatf("tag %0d layer %0d figures differ from its weight_stats", tag, l));
        end
        if (rec.delta[16*l+:16] != field) begin
          fail($sformatf("tag %0d layer %0d delta %h, expected %h", tag, l, rec.delta[16*l+:16],
                         field));
        end
      end
    end
  endtask

  // A three-pass job aborted in its first pass while the soft rows of its
  // first-pass commands are held back, so its record is written before
  // they return. A job with the same tag enters the queue before they
  // return, and they must neither be counted to its entry nor be taken as
  // its own soft rows.
  task automatic scenario_abort_index_reuse();
    soft_hold_lane  = 0;
    soft_idle_limit = 1000000;
    add_job(190, 175, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_ABORTED, 1'b1, 3);
    add_job(191, 175, 2, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 1);
    add_job(192, 176, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    expected[190].passes_done = 0;
    repeat (3000) @(posedge clk);
    fork
      send_slot(175);
      begin
        wait_commands(190, 0, 4);
        abort_one(190);
      end
    join
    wait_record(190, 100000);
    if (soft_queue[0].size() == 0) fail("tag 190 has no soft rows outstanding at its record");
    forget_tag(190);
    spill_set.delete(190);
    add_job(190, 177, 4, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    while (desc_queue.size() != 0) @(posedge clk);
    repeat (50) @(posedge clk);
    soft_hold_lane = -1;
    while (soft_queue[0].size() != 0) @(posedge clk);
    repeat (50) @(posedge clk);
    for (int symbol = 0; symbol < NumSymbol; symbol++) soft_sent.delete(pass_key(190, symbol, 0));
    send_slot(176);
    send_slot(177);
    wait_records();
    check_feedback_records();
  endtask

  // Slot 69 runs while the completion ring is stopped, so its record holds
  // the record writer. The only job of slot 70 is then aborted and its record
  // cannot be read, so its lost entry cannot retire. Two further jobs of slot
  // 70, taken before the slot start, one of them on the PRBs of the aborted
  // job, are bound to the slot.
  task automatic scenario_bind_lost_entry();
    add_job(219, 69, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(220, 70, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_ABORTED);
    repeat (2000) @(posedge clk);
    cpl_hold = 1'b1;
    send_slot(69);
    repeat (1000) @(posedge clk);
    if (!dut.u_out.busy) fail("record of slot 69 not held in the writer");
    abort_one(220);
    repeat (1000) @(posedge clk);
    if (!blocks.exists(220) || blocks[220] != 28) fail("erasures of tag 220 not sent");
    if (dut.job_recorded[dut.entry_list[1][0]]) fail("record of tag 220 read into the writer");
    add_job(218, 70, 4, 1, 1, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(221, 70, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (500) @(posedge clk);
    send_slot(70);
    cpl_hold = 1'b0;
    wait_records(20000);
    if (drops != 0) fail($sformatf("%0d dropped slots, expected none", drops));
  endtask

  // Queued jobs of slots 30 to 33, which the stream skips, hold every slot
  // entry, so the two descriptors of slot 34 wait in the intake stages. The
  // start of slot 34 counts them. Slots 30 to 33 retire as missing, the two
  // jobs enter the queue and slot 34 is taken.
  task automatic scenario_bind_entry_room();
    for (int s = 0; s < 4; s++) begin
      add_job(222 + s, 30 + s, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_SLOT_MISSING);
    end
    add_job(226, 34, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(227, 34, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    if (desc_queue.size() != 0 || !dut.u_intake.a_valid || !dut.u_intake.b_valid) begin
      fail("descriptors of slot 34 not held in the intake stages");
    end
    send_slot(34);
    wait_records(20000);
    if (drops != 0) fail($sformatf("%0d dropped slots, expected none", drops));
  endtask

  // Queued jobs of slots 35 to 38, posted ahead of the job of slot 34, hold
  // every slot entry. The start of slot 34 cannot wait for them, so it is
  // dropped and the job is rejected as late at once. Slots 35 to 38 then run.
  task automatic scenario_bind_room_newer();
    for (int s = 0; s < 4; s++) begin
      add_job(228 + s, 35 + s, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    end
    add_job(232, 34, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_REJ_SLOT_DONE);
    repeat (2000) @(posedge clk);
    send_slot(34);
    wait_record(232, 1000);
    for (int s = 0; s < 4; s++) send_slot(35 + s);
    wait_records(40000);
    if (drops != 1) fail($sformatf("%0d dropped slots, expected 1", drops));
  endtask

  // Slot 48 is cut after two symbols, so its erasures keep the sequencer
  // busy when slot 50 starts. The job of slot 49, posted behind slot 50,
  // becomes missing at that start and completes while slot 50 still waits
  // for its first symbol.
  task automatic scenario_lost_first();
    add_job(233, 48, 0, 4, NUM_LAYER, 14'h3fff, 1'b0, ST_OK, ST_INPUT_ERROR);
    add_job(234, 48, 4, 4, NUM_LAYER, 14'h3fff, 1'b1, ST_OK, ST_INPUT_ERROR);
    add_job(235, 50, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_INPUT_ERROR);
    add_job(236, 49, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_SLOT_MISSING);
    repeat (3000) @(posedge clk);
    send_slot(48, 2);
    fork
      send_slot(50, 0, 40, 1'b0, 1'b0, 20000);
      begin
        while (!answer_cycle.exists(50)) @(posedge clk);
        if (dut.u_seq.state == 3'd0) fail("sequencer idle when slot 50 was bound");
        wait_record(236, 3000);
        if (records.exists(235)) fail("slot 50 recorded before the job of slot 49");
      end
    join
    wait_records(20000);
    if (drops != 0) fail($sformatf("%0d dropped slots, expected none", drops));
  endtask

  // Slot 90 pauses inside symbol 5 for 40,000 cycles while the sequencer
  // runs it. The queued jobs of slots 91 (two passes) and 92 are aborted
  // 1,000 cycles into the pause, and their erasures and records leave
  // before the stream resumes. Slot 91 is then dropped.
  task automatic scenario_abort_paused();
    add_job(120, 90, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(121, 91, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_ABORTED, 1'b1, 2);
    add_job(122, 92, 0, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    expected[121].passes_done = 0;
    pause_symbol = 5;
    pause_cycles = 40000;
    repeat (3000) @(posedge clk);
    fork
      send_slot(90);
      begin
        while (!paused) @(posedge clk);
        repeat (1000) @(posedge clk);
        if (dut.entry_slot[dut.seq_current] != 8'd90 || dut.u_seq.state == 3'd0) begin
          fail("sequencer not on slot 90 in the pause");
        end
        abort_one(121);
        repeat (10) @(posedge clk);
        abort_one(122);
        wait_record(121, 10000);
        wait_record(122, 10000);
        if (!paused) fail("aborted jobs recorded only after the stream resumed");
        if (records.exists(120)) fail("slot 90 recorded before its stream resumed");
        if (records.exists(121) && records.exists(122)) begin
          $display("tags 121 and 122 recorded at %0d and %0d, in the pause", record_cycle[121],
                   record_cycle[122]);
        end
      end
    join
    pause_symbol = -1;
    wait_records(20000);
    send_slot(91);
    repeat (200) @(posedge clk);
    if (drops != 1) fail($sformatf("%0d dropped slots, expected 1", drops));
  endtask

  // A flush while the channel table of a long job is read. The flush ends
  // only after the table work, with the unit idle, and no read follows it.
  task automatic scenario_flush_tables();
    automatic int unsigned waited = 0;
    automatic int unsigned late_reads = 0;
    add_job(80, 74, 0, 100, 2, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    while (!(chan_req.valid && chan_req.ready) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) fail("no channel table read");
    repeat (136 + $urandom % 264) @(posedge clk);
    flush_req <= 1'b1;
    waited = 0;
    while (!flush_done && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (!flush_done) fail("no flush done");
    if (!sched_idle) fail("not idle at flush done");
    if (chan_beats.size() != 0 || chan_data.valid || noise_beats.size() != 0 || noise_data.valid)
      fail("table beats still due at flush done");
    flush_req <= 1'b0;
    repeat (3000) begin
      @(posedge clk);
      if ((chan_req.valid && chan_req.ready) || (noise_req.valid && noise_req.ready)) late_reads++;
    end
    if (late_reads != 0) fail($sformatf("%0d table reads after flush done", late_reads));
    wait_records();
  endtask

  // rst_n falls between two edges while an LLR beat is offered, and the
  // beat must be gone at the first edge that samples the reset
  bit          check_llr_reset = 1'b0;
  int unsigned llr_reset_samples = 0;

  always @(posedge clk) begin
    if (check_llr_reset && !rst_n) begin
      llr_reset_samples++;
      if (llr_out.valid) fail("LLR valid in reset");
    end
  end

  task automatic scenario_reset_llr_first();
    automatic int unsigned waited = 0;
    add_job(81, 75, 0, 4, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (3000) @(posedge clk);
    fork
      send_slot(75);
      begin
        do begin
          @(negedge clk);
          waited++;
        end while (!llr_out.valid && waited < 100000);
      end
    join_any
    disable fork;
    if (!llr_out.valid) fail("no LLR beat offered");
    check_llr_reset = 1'b1;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    check_llr_reset = 1'b0;
    if (llr_reset_samples != 2) fail($sformatf("%0d reset cycles sampled", llr_reset_samples));
    reset_engine();
  endtask

  // A two-pass job aborted once its first-pass commands are sent, while the
  // Delta records of those commands are held back. Its pass-1 erasures can
  // leave before them, and a job that reuses its tag must not take them.
  task automatic scenario_late_delta();
    automatic int unsigned first_record;
    automatic int unsigned waited = 0;
    delta_hold_tag    = 190;
    delta_hold_pass   = 0;
    delta_hold_cycles = 4000;
    add_job(190, 212, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_ABORTED, 1'b1, 2);
    repeat (3000) @(posedge clk);
    fork
      send_slot(212);
      begin
        wait_commands(190, 0, 14);
        abort_one(190);
      end
    join
    wait_record(190, 100000);
    first_record   = record_cycle[190];
    delta_hold_tag = -1;
    forget_tag(190);
    spill_set.delete(190);
    add_job(190, 213, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    while (!(dut.accept_valid && dut.accept.rec.tag == 8'd190) && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    delta_release = 1'b1;
    repeat (3000) @(posedge clk);
    send_slot(213);
    wait_records();
    check_feedback_records();
    delta_release = 1'b0;
    $display("tag 190 Delta records released at %0d, its first record at %0d",
             delta_release_cycle, first_record);
    if (first_record <= delta_release_cycle) fail("tag 190 record before its Delta records");
  endtask

  // Two-pass jobs of slot 205 are posted ahead of two-pass slots 201, 202
  // and 203, so slot 205 takes buffer 0 and a spill set long before it
  // runs. Slot 203 is read after slots 201 and 202 have taken the other
  // two sets, and it must not wait for the set of slot 205, which is sent
  // after it.
  task automatic scenario_spill_far_slot();
    fb_done_percent = 1;
    add_job(240, 205, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
    add_job(241, 205, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_OK, 1'b1, 1);
    for (int n = 0; n < 3; n++) begin
      add_job(242 + 2 * n, 201 + n, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK, 1'b1, 2);
      add_job(243 + 2 * n, 201 + n, 2, 3, 1, 14'h1fff, 1'b1, ST_OK, ST_OK, 1'b1, 2);
    end
    repeat (3000) @(posedge clk);
    fork
      begin
        send_slot(201);
        send_slot(202);
        send_slot(203);
        send_slot(205);
      end
    join_none
    wait_records(150000);
    check_feedback_records();
    check_reloads();
    $display("spill sets: slot 205 %0d, slots 201 to 203 %0d %0d %0d, set wait cycles %0d",
             spill_set[240], spill_set[242], spill_set[244], spill_set[246], set_wait_cycles);
    for (int n = 0; n < 3; n++) begin
      if (spill_set.exists(242 + 2 * n) && spill_set.exists(240) &&
          spill_set[242+2*n] == spill_set[240]) begin
        fail($sformatf("slot %0d spilled into the set of slot 205", 201 + n));
      end
    end
    if (drops != 0) fail($sformatf("%0d dropped slots, expected none", drops));
  endtask

  // Job 250 of slot 210 is aborted while the slot is queued. Job 252 on its
  // PRBs enters the queue, while job 253 on the PRBs of the live job 251 is
  // rejected. Job 254 is aborted in the intake and enters the queue one
  // cycle ahead of job 255 on the same PRBs, which then enters as well.
  bit bypass_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n && dut.u_intake.b_valid && dut.u_intake.b_desc.tag == 8'd255 &&
        dut.u_intake.same_slot && dut.u_intake.bypass_tag == 8'd254) begin
      bypass_seen <= 1'b1;
    end
  end

  task automatic scenario_overlap_aborted();
    add_job(250, 210, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_ABORTED);
    add_job(251, 210, 4, 1, 1, 14'h3fff, 1'b0, ST_OK, ST_OK);
    while (desc_queue.size() != 0 || dut.u_intake.busy) @(posedge clk);
    repeat (20) @(posedge clk);
    abort_one(250);
    repeat (20) @(posedge clk);
    add_job(252, 210, 1, 2, 1, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(253, 210, 4, 2, 1, 14'h3fff, 1'b0, ST_OK, ST_REJ_OVERLAP);
    while (desc_queue.size() != 0 || dut.u_intake.busy) @(posedge clk);
    repeat (20) @(posedge clk);
    desc_gap = 100;
    add_job(254, 210, 8, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_ABORTED);
    add_job(255, 210, 8, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    do @(posedge clk); while (!(ul_desc.valid && dut.u_intake.load_desc.tag == 8'd254));
    abort_one(254);
    while (desc_queue.size() != 0 || dut.u_intake.busy) @(posedge clk);
    if (!bypass_seen) fail("tag 255 not checked against tag 254 in the intake bypass");
    repeat (2000) @(posedge clk);
    send_slot(210);
    wait_records(50000);
    if (drops != 0) fail($sformatf("%0d dropped slots, expected none", drops));
  endtask

  // A failed last_in_slot job of a queued slot no longer closes it. Job 201
  // of slot 220 is aborted once queued and job 205 of slot 221 fails its
  // table read, so jobs 202 and 206 with last_in_slot enter and close their
  // slots again. Job 208 of slot 222 is aborted in the intake and job 209
  // enters after it. Slot 223 has 32 jobs, one of them aborted, and one more
  // is rejected because a failed job keeps its place in the slot.
  function automatic bit job_failed_by_tag(input int unsigned tag, input status_e status);
    for (int j = 0; j < NumJob; j++) begin
      if (dut.job_valid[j] && dut.job_tag[j] == 8'(tag) && dut.job_status[j] == status) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_intake();
    while (desc_queue.size() != 0 || dut.u_intake.busy) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic scenario_last_aborted();
    int unsigned waited;

    // Abort of a queued last job
    add_job(200, 220, 0, 2, 2, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(201, 220, 2, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    wait_intake();
    abort_one(201);
    repeat (20) @(posedge clk);
    add_job(202, 220, 4, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    add_job(203, 220, 6, 2, 1, 14'h3fff, 1'b0, ST_OK, ST_REJ_LAST);
    wait_intake();

    // Table read error of a queued last job
    error_page = chan_base + 64'(205) * 64'h10000;
    add_job(204, 221, 0, 2, 1, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(205, 221, 2, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_AXI_ERROR);
    wait_intake();
    waited = 0;
    while (!job_failed_by_tag(205, ST_AXI_ERROR) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited == 20000) fail("table read of job 205 did not fail");
    add_job(206, 221, 4, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    wait_intake();

    // Abort of a last job in the intake
    desc_gap = 100;
    add_job(207, 222, 0, 2, 1, 14'h3fff, 1'b0, ST_OK, ST_OK);
    add_job(208, 222, 2, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    add_job(209, 222, 4, 2, 1, 14'h3fff, 1'b1, ST_OK, ST_OK);
    do @(posedge clk); while (!(ul_desc.valid && dut.u_intake.load_desc.tag == 8'd208));
    abort_one(208);
    wait_intake();
    desc_gap = 30;

    // Job count with an aborted job
    for (int j = 0; j < 32; j++) add_job(100 + j, 223, 2 * j, 2, 1, 14'h0003, 1'b0, ST_OK,
                                         j == 10 ? ST_ABORTED : ST_OK);
    wait_intake();
    abort_one(110);
    repeat (20) @(posedge clk);
    add_job(140, 223, 100, 1, 1, 14'h3fff, 1'b1, ST_OK, ST_REJ_JOB_COUNT);
    wait_intake();

    repeat (3000) @(posedge clk);
    send_slot(220);
    send_slot(221);
    send_slot(222);
    send_slot(223);
    wait_records(100000);
    if (drops != 0) fail($sformatf("%0d dropped slots, expected none", drops));
  endtask

  initial begin
    rst_n             = 1'b0;
    cycle             = 0;
    errors            = 0;
    drops             = 0;
    input_errors      = 0;
    job_done_events   = 0;
    record_count      = 0;
    slot_query.valid  = 1'b0;
    slot_query.last   = 1'b1;
    slot_query.data   = '0;
    slot_answer.ready = 1'b0;
    symbol_done_valid = 1'b0;
    symbol_done       = '0;
    slot_event_valid  = 1'b0;
    slot_event        = '0;
    abort_all         = 1'b0;
    abort_tag_valid   = 1'b0;
    abort_tag         = '0;
    flush_req         = 1'b0;
    for (int r = 0; r < NumSlotBuf * NumSymbol; r++) begin
      released[r] = 1'b1;
      written[r]  = 1'b0;
      readers[r]  = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    case (test_name)
      "basic":  scenario_basic();
      "reject": scenario_reject();
      "missing": scenario_missing();
      "corrupt": scenario_corrupt();
      "axi_error": scenario_axi_error();
      "abort": scenario_abort();
      "flush": scenario_flush();
      "queue_full": scenario_queue_full();
      "job_count": scenario_job_count();
      "out_of_order": scenario_out_of_order();
      "reset": scenario_reset();
      "address_carry": scenario_address_carry();
      "tag_reuse": scenario_tag_reuse();
      "ooo_hang": scenario_out_of_order_hang();
      "abort_intake": scenario_abort_intake();
      "abort_done": scenario_abort_done();
      "late_descriptor": scenario_late_descriptor();
      "late_while_binding": scenario_late_while_binding();
      "corrupt_number": scenario_corrupt_number();
      "abort_binding": scenario_abort_binding();
      "idle_intake": scenario_idle_intake();
      "stream_gap": scenario_stream_gap();
      "idle_stream": scenario_idle_stream();
      "record_order": scenario_record_order();
      "refused_offer": scenario_refused_offer();
      "two_pass": scenario_two_pass();
      "multi_pass": scenario_multi_pass();
      "mixed_passes": scenario_mixed_passes();
      "soft_order": scenario_soft_order();
      "soft_backlog": scenario_soft_backlog();
      "queue_two_pass": scenario_queue_two_pass();
      "abort_first_pass": scenario_abort_first_pass();
      "abort_bound": scenario_abort_bound();
      "abort_feedback": scenario_abort_feedback();
      "abort_all_feedback": scenario_abort_all_feedback();
      "flush_feedback": scenario_flush_feedback();
      "reset_feedback": scenario_reset_feedback();
      "spill_reload": scenario_spill_reload();
      "spill_wrap": scenario_spill_wrap();
      "handover_overlap": scenario_handover_overlap();
      "spill_set_wait": scenario_spill_set_wait();
      "handover_wait": scenario_handover_wait();
      "spill_write_error": scenario_spill_write_error();
      "spill_read_error": scenario_spill_read_error();
      "heir_arrival": scenario_heir_arrival();
      "late_figures": scenario_late_figures();
      "first_pass_backlog": scenario_first_pass_backlog();
      "far_slot_ahead": scenario_far_slot_ahead();
      "mask_zero_passes": scenario_mask_zero_passes();
      "abort_index_reuse": scenario_abort_index_reuse();
      "bind_lost_entry": scenario_bind_lost_entry();
      "bind_entry_room": scenario_bind_entry_room();
      "bind_room_newer": scenario_bind_room_newer();
      "lost_first": scenario_lost_first();
      "abort_paused": scenario_abort_paused();
      "flush_tables": scenario_flush_tables();
      "reset_llr_first": scenario_reset_llr_first();
      "late_delta": scenario_late_delta();
      "spill_far_slot": scenario_spill_far_slot();
      "overlap_aborted": scenario_overlap_aborted();
      "last_aborted": scenario_last_aborted();
      "abort_reads": scenario_abort_reads();
      "flush_reads": scenario_flush_reads();
      default:  fail({"unknown test ", test_name});
    endcase
    if (job_done_events != record_count) begin
      fail($sformatf("%0d job done events for %0d records", job_done_events, record_count));
    end
    begin
      automatic int unsigned block_total = 0;
      foreach (blocks[tag]) block_total += blocks[tag];
      $display("%0d records, %0d blocks, %0d dropped slots, %0d input errors, %0d cycles",
               record_count, block_total, drops, input_errors, cycle);
      $display("%0d feedback records, %0d feedback commands, %0d soft records", fb_records.size(),
               fb_commands, soft_records);
    end
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

  // Channel reads of a long table after an abort or flush at a random point
  int unsigned cut_reads_late;

  task automatic cut_reads(input int unsigned tag, input bit by_flush);
    automatic int unsigned waited = 0;
    automatic int unsigned stop_cycle;
    automatic int unsigned full_rows;
    add_job(tag, 76, 0, 273, 2, 14'h3fff, 1'b1, ST_OK, ST_ABORTED);
    full_rows = NoiseBeats + (tag % 2 == 0 ? 3 : 1) * 273 * NUM_ANT;
    while (!(chan_req.valid && chan_req.ready) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 20000) fail("no channel table read");
    // The reads of the whole table are sent in about 300 cycles here
    repeat (4 + $urandom % 60) @(posedge clk);
    if (by_flush) begin
      flush_req <= 1'b1;
    end else begin
      abort_tag       <= 8'(tag);
      abort_tag_valid <= 1'b1;
    end
    @(posedge clk);
    abort_tag_valid <= 1'b0;
    stop_cycle     = cycle;
    cut_reads_late = 0;
    fork
      begin
        automatic bit quiet = 1'b0;
        repeat (3000) begin
          @(posedge clk);
          // The status of the job changes in the cycle after the abort, and a
          // read then on offer is still taken
          if (chan_req.valid && chan_req.ready && quiet) cut_reads_late++;
          if (cycle > stop_cycle + 1 && !chan_req.valid) quiet = 1'b1;
        end
      end
      if (by_flush) begin
        waited = 0;
        while (!flush_done && waited < 200000) begin
          @(posedge clk);
          waited++;
        end
        if (!flush_done) fail("no flush done");
        if (!sched_idle) fail("not idle at flush done");
        flush_req <= 1'b0;
      end
    join
    if (cut_reads_late != 0) fail($sformatf("%0d channel reads after the abort", cut_reads_late));
    wait_records();
    if (!cut_rows.exists(tag)) begin
      fail($sformatf("the rows of tag %0d were not cut, %0d rows in full", tag, full_rows));
    end else begin
      $display("tag %0d: rows cut after %0d of %0d", tag, cut_rows[tag], full_rows);
    end
  endtask

  task automatic scenario_abort_reads();
    cut_reads(86, 1'b0);
    cut_reads(87, 1'b0);
    // A job after the cut one runs as usual
    add_job(88, 77, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(77);
    wait_records();
  endtask

  task automatic scenario_flush_reads();
    cut_reads(90, 1'b1);
    add_job(91, 78, 0, 2, 2, 14'h3fff, 1'b1, ST_OK, ST_OK);
    repeat (2000) @(posedge clk);
    send_slot(78);
    wait_records();
    if (!sched_idle) fail("not idle after the last record");
  endtask

  initial begin
    #600000;
    $display("TEST FAILED watchdog");
    $finish;
  end

endmodule
