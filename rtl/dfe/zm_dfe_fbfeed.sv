// ============================================================================
// zm_dfe_fbfeed.sv : feedback G bank and inverter request rows
// ============================================================================

module zm_dfe_fbfeed
  import zm_pkg::*;
  import zm_gram_pkg::*;
  import zm_inv_pkg::*;
  import zm_dfe_pkg::*;
#(
    parameter  int unsigned NUM_LAYER  = 16,
    localparam int unsigned XWordWidth = 32 * NUM_LAYER + 48,
    localparam int unsigned GAddrWidth = $clog2(UnitCount * NUM_LAYER / 8)
) (
    input logic clk,
    input logic rst_n,

    input logic hold,
    input logic g_rd_busy,

    input  logic        job_valid,
    input  weight_job_t job,
    output logic        job_pop,

    zm_stream_if.sink   gram_in,
    zm_stream_if.source inv_req,

    output logic [    XBanks-1:0] g_wr_en,
    output logic [GAddrWidth-1:0] g_wr_addr,
    output logic [XWordWidth-1:0] g_wr_data[XBanks],
    output logic                  g_rd_en,
    output logic [GAddrWidth-1:0] g_rd_addr,
    input  logic [XWordWidth-1:0] g_rd_data[XBanks]
);

  localparam int unsigned Entries = NUM_LAYER * (NUM_LAYER + 1) / 2;
  localparam int unsigned EntryPerBeat = NUM_LAYER / 2;
  localparam int unsigned BeatCount = Entries / EntryPerBeat;
  localparam int unsigned BeatWidth = $clog2(BeatCount);
  localparam int unsigned RowBits = $clog2(NUM_LAYER);
  localparam int unsigned PairWords = NUM_LAYER / 2;
  localparam int unsigned ReadCycles = NUM_LAYER / 8;
  localparam int unsigned StepWidth = $clog2(ReadCycles + 1);

  // Position of entry (p, q) in the row-major upper triangle
  function automatic int unsigned entry_index(int unsigned p, int unsigned q);
    entry_index = p * NUM_LAYER - p * (p - 1) / 2 + (q - p);
  endfunction

  // Word and lane of g_pq (p <= q) in the pair words
  function automatic int unsigned word_of(int unsigned p);
    word_of = (p < PairWords) ? p : NUM_LAYER - 1 - p;
  endfunction

  function automatic int unsigned lane_of(int unsigned p, int unsigned q);
    if (p < PairWords) lane_of = q;
    else if (q == p) lane_of = NUM_LAYER;
    else lane_of = q - p - 1;
  endfunction

  typedef enum logic [1:0] {
    COLLECT,
    LOAD,
    SEND
  } state_e;

  gram_beat_t                            beat;
  logic                                  beat_feedback;
  logic                                  beat_take;
  logic                                  granule_done;
  logic                                  load_start;
  logic                                  load_issue;
  logic                                  load_done;
  logic                                  job_last_granule;
  logic        [ GranuleWidth-1:0]       job_granules;
  logic        [    UnitWidth-1:0]       job_unit;
  state_e                                state_q;
  logic        [    BeatWidth-1:0]       beat_q;
  logic        [ GranuleWidth-1:0]       granule_q;
  logic        [      RowBits-1:0]       row_q;
  logic        [    StepWidth-1:0]       step_q;
  logic                                  capture_q;
  logic        [    StepWidth-1:0]       capture_step_q;
  logic                                  write_g_q;
  logic        [    UnitWidth-1:0]       unit_q;
  inv_tag_t                              tag_q;
  logic        [LayerCntWidth-1:0]       layers_q;
  logic signed [              7:0]       exp_q;
  logic        [     MaxLayer-1:0][15:0] scale_q;
  inv_mode_e                             mode_q;
  logic        [              2:0]       factors_q;
  cplx16_t                               upper            [NUM_LAYER][NUM_LAYER];
  inv_req_t                              request;

  assign beat = gram_in.data;

  // Fields that the feed does not read
  logic unused_fields;
  assign unused_fields = ^{job.waveform, beat.beat, beat.tag.error, beat.tag.client};
  assign beat_feedback = (beat.tag.client == CLIENT_FEEDBACK);

  assign job_granules = (job.granule == 4'd12) ? GranuleWidth'(job.prb_count) :
      GranuleWidth'(3 * job.prb_count);
  assign job_unit = (job.granule == 4'd12) ?
      UnitWidth'(3 * (32'(job.prb_start) + 32'(granule_q))) :
      UnitWidth'(3 * 32'(job.prb_start) + 32'(granule_q));
  assign job_last_granule = (granule_q == job_granules - GranuleWidth'(1));

  // --------------------------------------------------------------------------
  // Gram collection on pass 1, G bank loads on passes 2 and 3
  // --------------------------------------------------------------------------
  // A granule starts only while the equalizer loads nothing, so new results
  // never overwrite X words that wait to be loaded, and the equalizer's
  // loads take the G bank read port first
  assign gram_in.ready = rst_n && (state_q == COLLECT) &&
      (!beat_feedback || (job_valid && job.pass == 2'd1 && (beat_q != '0 || !hold)));
  assign beat_take = gram_in.valid && gram_in.ready && beat_feedback;
  assign granule_done = beat_take && (beat_q == BeatWidth'(BeatCount - 1));
  assign load_start = rst_n && (state_q == COLLECT) && job_valid && (job.pass != 2'd1) && !hold;
  assign load_issue = (state_q == LOAD) && (32'(step_q) < ReadCycles) && !g_rd_busy;
  assign load_done = (state_q == LOAD) && (32'(step_q) == ReadCycles);
  assign job_pop = (granule_done || load_done) && job_last_granule;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= COLLECT;
      beat_q    <= '0;
      granule_q <= '0;
      row_q     <= '0;
      step_q    <= '0;
      capture_q <= 1'b0;
      write_g_q <= 1'b0;
    end else begin
      capture_q <= load_issue;
      if (beat_take) begin
        beat_q <= granule_done ? '0 : beat_q + BeatWidth'(1);
      end
      if (load_start) begin
        state_q <= LOAD;
        step_q  <= '0;
      end else if (load_issue) begin
        step_q <= step_q + StepWidth'(1);
      end
      if (granule_done || load_done) begin
        state_q   <= SEND;
        granule_q <= job_last_granule ? '0 : granule_q + GranuleWidth'(1);
      end
      if (granule_done) begin
        write_g_q <= 1'b1;
      end else if (32'(row_q) == ReadCycles - 1) begin
        write_g_q <= 1'b0;
      end
      if (state_q == SEND && inv_req.ready) begin
        row_q <= row_q + RowBits'(1);
        if (row_q == RowBits'(NUM_LAYER - 1)) begin
          state_q <= COLLECT;
          row_q   <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_issue) begin
      capture_step_q <= step_q;
    end
  end

  // Request fields of pass 1 come with the beats, later passes take them from
  // the job record and the granule unit
  always_ff @(posedge clk) begin
    if (granule_done) begin
      tag_q.client   <= CLIENT_FEEDBACK;
      tag_q.job      <= beat.tag.job_tag;
      tag_q.granule  <= beat.tag.granule;
      tag_q.slot_buf <= beat.tag.buffer;
      layers_q       <= beat.tag.num_layers;
      exp_q          <= beat.exp;
    end else if (load_start) begin
      tag_q.client   <= CLIENT_FEEDBACK;
      tag_q.job      <= job.tag;
      tag_q.granule  <= GranuleWidth'(job_unit);
      tag_q.slot_buf <= job.buffer;
      layers_q       <= job.num_layers;
    end else if (capture_q && capture_step_q == '0) begin
      exp_q <= g_rd_data[0][32*NUM_LAYER+32+:8];
    end
    if (granule_done || load_start) begin
      unit_q    <= job_unit;
      scale_q   <= job.layer_scale;
      mode_q    <= job.inv_mode;
      factors_q <= job.neumann_factors;
    end
  end

  // Each entry sits at a fixed beat and lane or at a fixed word and lane, so
  // the bank is plain registers. Diagonal entries keep only their real part.
  for (genvar p = 0; p < NUM_LAYER; p++) begin : g_row
    for (genvar q = 0; q < NUM_LAYER; q++) begin : g_col
      localparam int unsigned Index = entry_index(p, q);
      localparam int unsigned Word = word_of(p);
      localparam int unsigned Lane = lane_of(p, q);
      if (q < p) begin : g_lower
        assign upper[p][q] = '0;
      end else if (q == p) begin : g_diag
        logic signed [IqWidth-1:0] value_q;
        always_ff @(posedge clk) begin
          if (beat_take && beat_q == BeatWidth'(Index / EntryPerBeat)) begin
            value_q <= beat.entry[Index%EntryPerBeat].re;
          end else if (capture_q && 32'(capture_step_q) == Word / XBanks) begin
            value_q <= g_rd_data[Word%XBanks][32*Lane+:IqWidth];
          end
        end
        assign upper[p][q] = '{im: '0, re: value_q};
      end else begin : g_upper
        cplx16_t value_q;
        always_ff @(posedge clk) begin
          if (beat_take && beat_q == BeatWidth'(Index / EntryPerBeat)) begin
            value_q <= beat.entry[Index%EntryPerBeat];
          end else if (capture_q && 32'(capture_step_q) == Word / XBanks) begin
            value_q <= g_rd_data[Word%XBanks][32*Lane+:32];
          end
        end
        assign upper[p][q] = value_q;
      end
    end
  end

  assign g_rd_en   = load_issue;
  assign g_rd_addr = GAddrWidth'(job_unit) * GAddrWidth'(ReadCycles) + GAddrWidth'(step_q);

  // --------------------------------------------------------------------------
  // G bank writes of pass 1, one word per bank and cycle while the rows leave
  // --------------------------------------------------------------------------
  always_comb begin
    for (int bank = 0; bank < XBanks; bank++) begin
      int unsigned k;
      int unsigned partner;
      k = XBanks * int'(row_q) + bank;
      partner = NUM_LAYER - 1 - k;
      g_wr_data[bank] = '0;
      g_wr_en[bank] = write_g_q && (k < PairWords);
      if (k < PairWords) begin
        for (int j = 0; j < NUM_LAYER; j++) begin
          if (j < k) begin
            g_wr_data[bank][32*j+:32] = upper[partner][partner+1+j];
          end else begin
            g_wr_data[bank][32*j+:32] = upper[k][j];
          end
        end
        g_wr_data[bank][32*NUM_LAYER+:32]   = upper[partner][partner];
        g_wr_data[bank][32*NUM_LAYER+32+:8] = exp_q;
      end
    end
  end

  assign g_wr_addr = GAddrWidth'(unit_q) * GAddrWidth'(ReadCycles) + GAddrWidth'(row_q);

  // --------------------------------------------------------------------------
  // Request rows
  // --------------------------------------------------------------------------
  always_comb begin
    request                 = '0;
    request.tag             = tag_q;
    request.inv_mode        = mode_q;
    request.neumann_factors = factors_q;
    request.num_layers      = layers_q;
    request.gram_exp        = exp_q;
    request.diag_load.mant  = 16'h8000;
    request.diag_load.exp   = 8'sd0;
    request.layer_scale     = scale_q;
    for (int q = 0; q < NUM_LAYER; q++) begin
      request.gram_row[q] = upper[row_q][q];
    end
  end

  assign inv_req.valid = rst_n && (state_q == SEND);
  assign inv_req.last  = (row_q == RowBits'(NUM_LAYER - 1));
  assign inv_req.data  = request;

endmodule
