// ============================================================================
// zm_gram.sv : weighted and plain Gram unit
// ============================================================================

module zm_gram #(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [3:0] dl_share,

    zm_stream_if.sink ul_req,
    zm_stream_if.sink ul_rows,
    zm_stream_if.sink dl_req,
    zm_stream_if.sink dl_rows,

    zm_stream_if.source ul_out,
    zm_stream_if.source spill_out,
    zm_stream_if.source dl_out,

    zm_mem_if.requester chan_store,
    zm_stream_if.source store_done
);

  import zm_pkg::*;
  import zm_gram_pkg::*;

  localparam int unsigned AntIdxWidth = $clog2(NUM_ANT);
  localparam int unsigned NoiseBeats = NUM_ANT / WordsPerBeat;
  localparam int unsigned WordsPerGran = NUM_ANT / RowsPerWord;
  localparam int unsigned BufferWords = StoreGranules * WordsPerGran;
  localparam int unsigned NumSlot = MaxSlot;

  localparam int unsigned Ul = 0;
  localparam int unsigned Dl = 1;

  // Uplink rows wait here while the weights of their job are computed
  localparam int unsigned RowQueueDepth = 32;
  localparam int unsigned QueueRowWidth = NUM_LAYER * CplxWidth;
  localparam int unsigned NoiseBeatWidth = (NoiseBeats > 1) ? $clog2(NoiseBeats) : 1;

  typedef enum logic [1:0] {
    LOAD_IDLE = 2'd0,
    LOAD_ROWS = 2'd1,
    LOAD_SKIP = 2'd2
  } load_state_e;

  typedef struct packed {
    logic [SlotIdxWidth-1:0]   slot;
    logic [2:0]                index;
    logic                      error;
    logic                      store;
    logic [1:0]                position;
    logic [StoreAddrWidth-1:0] addr;
    logic                      job_last;
    gram_done_t                done;
  } side_t;

  typedef struct packed {
    logic                     error;
    logic [QueueRowWidth-1:0] data;
  } queued_row_t;

  typedef struct packed {
    logic                      table_index;
    logic [NoiseBeatWidth-1:0] beat;
    logic                      error;
    logic [AxiDataWidth-1:0]   data;
  } noise_beat_t;

  // --------------------------------------------------------------------------
  // Job contexts, two uplink entries used in turn and one downlink
  // --------------------------------------------------------------------------
  gram_req_t                    request       [2];
  logic      [             1:0] req_accept;
  logic      [             1:0] ctx_valid;
  logic      [             1:0] ctx_release;
  gram_req_t                    ul_job        [2];
  logic      [             1:0] ul_job_valid;
  logic      [GranuleWidth-1:0] ul_granule    [2];
  logic      [GranuleWidth-1:0] ul_left       [2];
  logic      [GranuleWidth-1:0] ul_skip       [2];
  logic                         ul_rowless;
  logic                         alloc_entry;
  logic                         issue_entry;
  gram_req_t                    dl_job;
  logic                         dl_job_valid;
  logic      [GranuleWidth-1:0] dl_granule;
  logic      [GranuleWidth-1:0] dl_left;
  logic      [GranuleWidth-1:0] ul_step;

  logic                         take_active;
  logic                         take_last_row;
  logic                         take_cancel;

  assign request[Ul] = ul_req.data;
  assign request[Dl] = dl_req.data;

  // An uplink job needs a free entry, and the stream may hold no beat of an
  // earlier job except its last beat taken in the same cycle
  assign ul_req.ready = rst_n && !ul_job_valid[alloc_entry] &&
                        (!take_active || take_last_row || take_cancel);
  assign dl_req.ready = rst_n && (!dl_job_valid || ctx_release[Dl]);
  assign req_accept[Ul] = ul_req.valid && ul_req.ready;
  assign req_accept[Dl] = dl_req.valid && dl_req.ready;

  assign ctx_valid[Ul] = ul_job_valid[issue_entry];
  assign ctx_valid[Dl] = dl_job_valid;

  load_state_e                    state;
  logic                           client;
  logic        [ AntIdxWidth-1:0] antenna;
  logic                           row_issue;
  logic                           skip_end;
  logic                           granule_end;
  logic        [GranuleWidth-1:0] granules_left;

  assign granules_left = (client == 1'(Dl)) ? dl_left : ul_left[issue_entry];
  assign granule_end   = (row_issue && antenna == AntIdxWidth'(NUM_ANT - 1)) || skip_end;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      ctx_release[c] = granule_end && client == 1'(c) && granules_left == GranuleWidth'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ul_job_valid <= '0;
      dl_job_valid <= 1'b0;
      alloc_entry  <= 1'b0;
      issue_entry  <= 1'b0;
    end else begin
      if (req_accept[Ul]) begin
        ul_job_valid[alloc_entry] <= 1'b1;
        alloc_entry <= ~alloc_entry;
      end
      if (ctx_release[Ul]) begin
        ul_job_valid[issue_entry] <= 1'b0;
        issue_entry <= ~issue_entry;
      end
      if (req_accept[Dl]) begin
        dl_job_valid <= 1'b1;
      end else if (ctx_release[Dl]) begin
        dl_job_valid <= 1'b0;
      end
    end
  end

  // Slot granules count four subcarriers, so an uplink granule of 12 steps by three
  assign ul_step = (ul_job[issue_entry].granule == 4'd12) ? GranuleWidth'(3) : GranuleWidth'(1);

  // The accepted entry is never the one being issued
  always_ff @(posedge clk) begin
    if (req_accept[Ul]) begin
      ul_job[alloc_entry]     <= request[Ul];
      ul_granule[alloc_entry] <= request[Ul].first_granule;
      ul_left[alloc_entry]    <= request[Ul].num_granules;
    end
    if (granule_end && client == 1'(Ul)) begin
      ul_granule[issue_entry] <= ul_granule[issue_entry] + ul_step;
      ul_left[issue_entry]    <= ul_left[issue_entry] - 1'b1;
    end
    if (req_accept[Dl]) begin
      dl_job     <= request[Dl];
      dl_granule <= request[Dl].first_granule;
      dl_left    <= request[Dl].num_granules;
    end else if (granule_end && client == 1'(Dl)) begin
      dl_granule <= dl_granule + GranuleWidth'(1);
      dl_left    <= dl_left - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Uplink stream, noise beats and rows taken ahead of the loader
  // --------------------------------------------------------------------------
  logic                             take_entry;
  logic                             take_noise;
  logic        [NoiseBeatWidth-1:0] take_beat;
  logic        [  GranuleWidth-1:0] take_left;
  logic        [   AntIdxWidth-1:0] take_antenna;
  logic                             noise_take;
  logic                             row_take;
  logic                             noise_room;
  logic                             row_room;
  noise_beat_t                      noise_push;

  assign noise_take = take_active && take_noise && ul_rows.valid && noise_room;
  assign row_take = take_active && !take_noise && ul_rows.valid && row_room;
  assign take_last_row = row_take && take_antenna == AntIdxWidth'(NUM_ANT - 1)
                      && take_left == GranuleWidth'(1);

  // A last beat before the last row ends the request early
  assign take_cancel = (noise_take || row_take) && ul_rows.last && !take_last_row;
  assign ul_rows.ready = rst_n && (noise_take || row_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_active <= 1'b0;
    end else if (req_accept[Ul]) begin
      take_active <= 1'b1;
    end else if (take_last_row || take_cancel) begin
      take_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_entry   <= 1'b0;
      take_noise   <= 1'b0;
      take_beat    <= '0;
      take_left    <= '0;
      take_antenna <= '0;
    end else if (req_accept[Ul]) begin
      take_entry   <= alloc_entry;
      take_noise   <= 1'b1;
      take_beat    <= '0;
      take_left    <= request[Ul].num_granules;
      take_antenna <= '0;
    end else if (noise_take) begin
      take_beat <= take_beat + 1'b1;
      if (take_beat == NoiseBeatWidth'(NoiseBeats - 1)) begin
        take_noise <= 1'b0;
      end
    end else if (row_take) begin
      take_antenna <= take_antenna + 1'b1;
      if (take_antenna == AntIdxWidth'(NUM_ANT - 1)) begin
        take_left <= take_left - 1'b1;
      end
    end
  end

  // Granules of an ended request, which have no rows
  always_ff @(posedge clk) begin
    for (int t = 0; t < 2; t++) begin
      if (!rst_n) begin
        ul_skip[t] <= '0;
      end else if (req_accept[Ul] && alloc_entry == 1'(t)) begin
        ul_skip[t] <= '0;
      end else if (take_cancel && take_entry == 1'(t)) begin
        ul_skip[t] <= take_noise ? take_left : take_left - 1'b1;
      end else if (skip_end && issue_entry == 1'(t)) begin
        ul_skip[t] <= ul_skip[t] - 1'b1;
      end
    end
  end

  assign ul_rowless = ul_skip[issue_entry] != '0 && ul_left[issue_entry] == ul_skip[issue_entry];

  rd_data_t ul_rows_data;
  rd_data_t dl_rows_data;

  assign ul_rows_data = ul_rows.data;
  assign dl_rows_data = dl_rows.data;

  assign noise_push.table_index = take_entry;
  assign noise_push.beat = take_beat;
  assign noise_push.error = ul_rows_data.error;
  assign noise_push.data = ul_rows_data.data;

  // Noise beats, fed to the reciprocals four variances per cycle
  logic                                   noise_valid;
  noise_beat_t                            noise_head;
  logic        [                     1:0] noise_word;
  logic                                   noise_pop;
  logic        [$clog2(NoiseBeats+1)-1:0] unused_noise_count;

  zm_fifo #(
      .WIDTH($bits(noise_beat_t)),
      .DEPTH(NoiseBeats)
  ) u_noise_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (noise_take),
      .in_ready (noise_room),
      .in_data  (noise_push),
      .out_valid(noise_valid),
      .out_ready(noise_pop),
      .out_data (noise_head),
      .count    (unused_noise_count)
  );

  assign noise_pop = noise_valid && noise_word == 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      noise_word <= '0;
    end else if (noise_valid) begin
      noise_word <= noise_word + 1'b1;
    end
  end

  // Rows of uplink jobs
  logic                                      row_valid;
  logic                                      row_pop;
  queued_row_t                               row_push;
  queued_row_t                               row_head;
  logic        [$clog2(RowQueueDepth+1)-1:0] unused_row_count;

  assign row_push.error = ul_rows_data.error;
  assign row_push.data  = ul_rows_data.data[QueueRowWidth-1:0];

  zm_fifo #(
      .WIDTH($bits(queued_row_t)),
      .DEPTH(RowQueueDepth)
  ) u_row_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_take),
      .in_ready (row_room),
      .in_data  (row_push),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data (row_head),
      .count    (unused_row_count)
  );

  // --------------------------------------------------------------------------
  // Arbitration per granule
  // --------------------------------------------------------------------------
  logic [1:0] arb_request;
  logic [1:0] arb_grant;
  logic       advance;
  logic       ul_pending;
  logic [1:0] out_room;
  logic       ul_offered;

  assign ul_offered      = take_active && take_entry == issue_entry && ul_rows.valid;

  // An uplink job requests as soon as its noise beats or rows are offered.
  // Only a client whose output queue has room for a whole matrix is offered.
  assign ul_pending      = row_valid || ul_offered || ul_rowless;
  assign arb_request[Ul] = ctx_valid[Ul] && ul_pending && out_room[Ul];
  assign arb_request[Dl] = ctx_valid[Dl] && dl_rows.valid && out_room[Dl];
  assign advance         = (state == LOAD_IDLE) && (arb_grant != '0);

  zm_wrr_arb #(
      .NUM_REQ    (2),
      .SHARE_WIDTH(4)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(arb_request),
      .advance(advance),
      .share  (dl_share),
      .suspend(1'b0),
      .grant  (arb_grant)
  );

  // --------------------------------------------------------------------------
  // Loader
  // --------------------------------------------------------------------------
  logic        [             1:0] weights_done;
  logic signed [             7:0] table_exp_max[2];
  logic signed [             7:0] exp_max;
  logic        [             1:0] noise_error;
  logic        [SlotIdxWidth-1:0] fill_slot;
  logic        [     MaxSlot-1:0] slot_free;
  logic                           store_credit;
  logic                           rows_valid;
  rd_data_t                       rows_data;
  logic                           slot_ok;
  logic                           store_ok;

  always_comb begin
    rows_data = dl_rows_data;
    if (client == 1'(Ul)) begin
      rows_data       = '0;
      rows_data.data  = AxiDataWidth'(row_head.data);
      rows_data.error = row_head.error;
    end
  end

  assign rows_valid = (client == 1'(Dl)) ? dl_rows.valid :
                      row_valid && weights_done[issue_entry] && !ul_rowless;
  assign exp_max = table_exp_max[issue_entry];

  assign slot_ok = antenna[2:0] != 3'd0 || slot_free[fill_slot];
  assign store_ok = client == 1'(Dl) || antenna[1:0] != 2'd3 || store_credit;
  assign row_issue = (state == LOAD_ROWS) && rows_valid && slot_ok && store_ok;

  assign row_pop = row_issue && client == 1'(Ul);
  assign dl_rows.ready = rst_n && row_issue && client == 1'(Dl);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= LOAD_IDLE;
      client    <= 1'b0;
      antenna   <= '0;
      fill_slot <= '0;
    end else begin
      case (state)
        LOAD_IDLE: begin
          if (advance) begin
            client  <= arb_grant[Dl];
            antenna <= '0;
            state   <= (arb_grant[Ul] && ul_rowless) ? LOAD_SKIP : LOAD_ROWS;
          end
        end
        LOAD_ROWS: begin
          // A granule granted on noise beats alone may lose its rows to a cancel
          if (client == 1'(Ul) && ul_rowless) begin
            state <= LOAD_SKIP;
          end else if (row_issue) begin
            antenna <= antenna + 1'b1;
            if (antenna[2:0] == 3'd7) begin
              fill_slot <= (fill_slot == SlotIdxWidth'(NumSlot - 1)) ? '0 : fill_slot + 1'b1;
            end
            if (granule_end) begin
              state <= LOAD_IDLE;
            end
          end
        end
        LOAD_SKIP: begin
          if (skip_end) begin
            state <= LOAD_IDLE;
          end
        end
        default: state <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < 2; t++) begin
      if (req_accept[Ul] && alloc_entry == 1'(t)) begin
        noise_error[t] <= 1'b0;
      end else if (noise_valid && noise_word == 2'd0 && noise_head.table_index == 1'(t)) begin
        noise_error[t] <= noise_error[t] | noise_head.error;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Noise weights
  // --------------------------------------------------------------------------
  logic        [AntIdxWidth-1:0] noise_antenna;
  ufloat_t     [            3:0] noise_variance;
  logic        [           15:0] weight_mant;
  logic signed [            7:0] weight_exp;
  logic                          weight_zero;

  assign noise_antenna = AntIdxWidth'({noise_head.beat, noise_word, 2'd0});

  for (genvar i = 0; i < 4; i++) begin : g_variance
    assign noise_variance[i] = noise_head.data[(4*noise_word+i)*32+:$bits(ufloat_t)];
  end

  zm_gram_noise #(
      .NUM_ANT(NUM_ANT)
  ) u_noise (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (req_accept[Ul]),
      .start_table   (alloc_entry),
      .in_valid      (noise_valid),
      .in_table      (noise_head.table_index),
      .in_antenna    (noise_antenna),
      .in_variance   (noise_variance),
      .done          (weights_done),
      .exp_max       (table_exp_max),
      .lookup_table  (issue_entry),
      .lookup_antenna(antenna),
      .lookup_mant   (weight_mant),
      .lookup_exp    (weight_exp),
      .lookup_zero   (weight_zero)
  );

  // --------------------------------------------------------------------------
  // Granule fields and exponents
  // --------------------------------------------------------------------------
  gram_req_t                      job;
  logic        [GranuleWidth-1:0] granule;
  logic                           job_last;
  logic signed [             9:0] exp_base;
  logic signed [             9:0] store_exp_wide;
  logic signed [             7:0] store_exp;
  gram_tag_t                      claim_tag;
  logic        [             9:0] weight_shift;
  cplx16_t     [   NUM_LAYER-1:0] masked_row;

  logic                           unused_fields;

  assign unused_fields = ^{rows_data.tag, ul_rows_data.tag, job.num_granules, job.first_granule,
                           job.granule, unused_noise_count, unused_row_count};

  assign job = (client == 1'(Dl)) ? dl_job : ul_job[issue_entry];
  assign granule = (client == 1'(Dl)) ? dl_granule : ul_granule[issue_entry];
  assign job_last = granules_left == GranuleWidth'(1) && antenna == AntIdxWidth'(NUM_ANT - 1);

  always_comb begin
    if (client == 1'(Dl)) begin
      exp_base = 10'(job.chan_exp) + 10'(job.chan_exp) + 10'sd22;
    end else begin
      exp_base = 10'(exp_max) + 10'(job.chan_exp) + 10'(job.chan_exp) + 10'sd23;
    end
  end

  assign store_exp_wide = 10'(exp_max) + 10'(job.chan_exp) + 10'sd16;

  always_comb begin
    if (store_exp_wide > 10'sd127) begin
      store_exp = 8'sd127;
    end else if (store_exp_wide < -10'sd128) begin
      store_exp = -8'sd128;
    end else begin
      store_exp = 8'(store_exp_wide);
    end
  end

  always_comb begin
    claim_tag.error      = (client == 1'(Ul)) && noise_error[issue_entry];
    claim_tag.num_layers = job.num_layers;
    claim_tag.buffer     = job.buffer;
    claim_tag.granule    = granule;
    claim_tag.job_tag    = job.job_tag;
    claim_tag.client     = (client == 1'(Dl)) ? CLIENT_DOWNLINK : CLIENT_FIRSTPASS;
  end

  assign weight_shift = 10'd1 + 10'(exp_max) - 10'(weight_exp);

  always_comb begin
    for (int l = 0; l < NUM_LAYER; l++) begin
      if (LayerCntWidth'(l) < job.num_layers) begin
        masked_row[l] = rows_data.data[l*CplxWidth+:CplxWidth];
      end else begin
        masked_row[l] = '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Weighting pipeline
  // --------------------------------------------------------------------------
  side_t                   issue_side;
  side_t                   out_side;
  logic                    weighted_valid;
  cplx16_t [NUM_LAYER-1:0] weighted_row;
  cplx16_t [NUM_LAYER-1:0] plain_row;

  always_comb begin
    issue_side.slot = fill_slot;
    issue_side.index = antenna[2:0];
    issue_side.error = rows_data.error;
    issue_side.store = client == 1'(Ul);
    issue_side.position = antenna[1:0];
    issue_side.addr          = StoreAddrWidth'(job.buffer ? BufferWords : 0)
                             + StoreAddrWidth'(granule) * StoreAddrWidth'(WordsPerGran)
                             + StoreAddrWidth'(antenna >> 2);
    issue_side.job_last = job_last;
    issue_side.done.chan_store_exp = store_exp;
    issue_side.done.buffer = job.buffer;
    issue_side.done.job_tag = job.job_tag;
  end

  zm_gram_weight #(
      .NUM_LAYER (NUM_LAYER),
      .SIDE_WIDTH($bits(side_t))
  ) u_weight (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (row_issue),
      .in_weighted (client == 1'(Ul)),
      .in_row      (masked_row),
      .in_mant     (weight_mant),
      .in_shift    (weight_shift),
      .in_zero     (weight_zero),
      .in_side     (issue_side),
      .out_valid   (weighted_valid),
      .out_weighted(weighted_row),
      .out_row     (plain_row),
      .out_side    (out_side)
  );

  // --------------------------------------------------------------------------
  // Channel store writes
  // --------------------------------------------------------------------------
  zm_gram_store #(
      .NUM_LAYER(NUM_LAYER)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .claim       (row_issue && client == 1'(Ul) && antenna[1:0] == 2'd3),
      .credit_ok   (store_credit),
      .row_valid   (weighted_valid && out_side.store),
      .row_weighted(weighted_row),
      .row_position(out_side.position),
      .row_addr    (out_side.addr),
      .row_job_last(out_side.job_last),
      .row_done    (out_side.done),
      .store       (chan_store),
      .done        (store_done)
  );

  // --------------------------------------------------------------------------
  // Multiply-accumulate array
  // --------------------------------------------------------------------------
  logic        [             1:0] bank_full;
  gram_tag_t                      bank_tag     [2];
  logic signed [             9:0] bank_exp_base[2];
  logic        [            30:0] bank_diag_or [2];
  logic                           read_valid;
  logic                           read_bank;
  logic        [BeatIdxWidth-1:0] read_group;
  logic                           read_release;
  logic        [NUM_ANT/8*64-1:0] read_data;

  zm_gram_array #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_array (
      .clk           (clk),
      .rst_n         (rst_n),
      .claim_valid   (row_issue && antenna[2:0] == 3'd0),
      .claim_slot    (fill_slot),
      .claim_tag     (claim_tag),
      .claim_exp_base(exp_base),
      .claim_first   (antenna == '0),
      .claim_last    (antenna == AntIdxWidth'(NUM_ANT - AntPerGroup)),
      .slot_free     (slot_free),
      .row_valid     (weighted_valid),
      .row_slot      (out_side.slot),
      .row_index     (out_side.index),
      .row_error     (out_side.error),
      .row_weighted  (weighted_row),
      .row_plain     (plain_row),
      .bank_full     (bank_full),
      .bank_tag      (bank_tag),
      .bank_exp_base (bank_exp_base),
      .bank_diag_or  (bank_diag_or),
      .read_valid    (read_valid),
      .read_bank     (read_bank),
      .read_group    (read_group),
      .read_release  (read_release),
      .read_data     (read_data)
  );

  // --------------------------------------------------------------------------
  // Quantization and output
  // --------------------------------------------------------------------------
  logic       beat_valid;
  logic       beat_ready;
  logic       beat_last;
  gram_beat_t beat;

  zm_gram_readout #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_readout (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank_full    (bank_full),
      .bank_tag     (bank_tag),
      .bank_exp_base(bank_exp_base),
      .bank_diag_or (bank_diag_or),
      .read_valid   (read_valid),
      .read_bank    (read_bank),
      .read_group   (read_group),
      .read_release (read_release),
      .read_data    (read_data),
      .out_valid    (beat_valid),
      .out_ready    (beat_ready),
      .out_last     (beat_last),
      .out_beat     (beat)
  );

  // --------------------------------------------------------------------------
  // Granules without rows
  // --------------------------------------------------------------------------
  // Each granule of an ended request is sent as a zero matrix with error set,
  // without array work, so that the inverter feed still takes every granule.
  // Its beats wait until every uplink matrix of the array has been read out.
  localparam int unsigned MatrixBeats = NUM_LAYER * (NUM_LAYER + 1) / 2 / (NUM_ANT / AntPerGroup);
  localparam int unsigned FlightWidth = 3;

  logic       [ FlightWidth-1:0] ul_flight;
  logic                          flight_start;
  logic                          flight_end;
  logic       [BeatIdxWidth-1:0] skip_beat;
  logic                          skip_valid;
  logic                          skip_fire;
  gram_beat_t                    skip_data;
  logic                          queue_valid;
  logic                          queue_ready;
  logic                          queue_last;
  gram_beat_t                    queue_beat;

  assign flight_start = row_issue && client == 1'(Ul) && antenna == '0;
  assign flight_end   = beat_valid && beat_ready && beat_last && beat.tag.client != CLIENT_DOWNLINK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ul_flight <= '0;
    end else begin
      ul_flight <= ul_flight + FlightWidth'(flight_start) - FlightWidth'(flight_end);
    end
  end

  assign skip_valid = state == LOAD_SKIP && ul_flight == '0 && !beat_valid;
  assign skip_fire  = skip_valid && queue_ready;
  assign skip_end   = skip_fire && skip_beat == BeatIdxWidth'(MatrixBeats - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_beat <= '0;
    end else if (skip_end) begin
      skip_beat <= '0;
    end else if (skip_fire) begin
      skip_beat <= skip_beat + 1'b1;
    end
  end

  always_comb begin
    skip_data           = '0;
    skip_data.tag       = claim_tag;
    skip_data.tag.error = 1'b1;
    skip_data.beat      = skip_beat;
  end

  assign queue_valid = beat_valid || skip_valid;
  assign queue_last  = beat_valid ? beat_last : skip_beat == BeatIdxWidth'(MatrixBeats - 1);
  assign queue_beat  = beat_valid ? beat : skip_data;
  assign beat_ready  = queue_ready;

  // --------------------------------------------------------------------------
  // Output queues per direction
  // --------------------------------------------------------------------------
  zm_gram_outq #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_outq (
      .clk      (clk),
      .rst_n    (rst_n),
      .reserve  (advance ? arb_grant : 2'b00),
      .room     (out_room),
      .in_valid (queue_valid),
      .in_ready (queue_ready),
      .in_last  (queue_last),
      .in_beat  (queue_beat),
      .ul_out   (ul_out),
      .spill_out(spill_out),
      .dl_out   (dl_out)
  );

endmodule
