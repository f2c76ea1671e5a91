// ============================================================================
// zm_dfe_feed.sv : Gram beats to inverter request rows
// ============================================================================

module zm_dfe_feed
  import zm_pkg::*;
  import zm_gram_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic        job_valid,
    input  weight_job_t job,
    output logic        job_pop,

    zm_stream_if.sink   gram_in,
    zm_stream_if.source inv_req
);

  localparam int unsigned Entries      = NUM_LAYER * (NUM_LAYER + 1) / 2;
  localparam int unsigned EntryPerBeat = NUM_LAYER / 2;
  localparam int unsigned BeatCount    = Entries / EntryPerBeat;
  localparam int unsigned BeatWidth    = $clog2(BeatCount);
  localparam int unsigned RowBits     = $clog2(NUM_LAYER);

  // Position of entry (p, q) in the row-major upper triangle
  function automatic int unsigned entry_index(int unsigned p, int unsigned q);
    entry_index = p * NUM_LAYER - p * (p - 1) / 2 + (q - p);
  endfunction

  typedef enum logic {
    COLLECT,
    SEND
  } state_e;

  gram_beat_t               beat;
  logic                     beat_firstpass;
  logic                     beat_take;
  logic                     granule_done;
  logic                     job_last_granule;
  logic [GranuleWidth-1:0]  job_granules;
  state_e                   state_q;
  logic [BeatWidth-1:0]     beat_q;
  logic [GranuleWidth-1:0]  granule_q;
  logic [RowBits-1:0]      row_q;
  gram_tag_t                tag_q;
  logic signed [7:0]        exp_q;
  logic [MaxLayer-1:0][15:0] scale_q;
  inv_mode_e                mode_q;
  logic [2:0]               factors_q;
  cplx16_t                  upper [NUM_LAYER][NUM_LAYER];
  inv_req_t                 request;

  assign beat           = gram_in.data;

  // Fields that the feed does not read
  logic unused_fields;
  assign unused_fields = ^{job.tag, job.buffer, job.pass, job.waveform, job.num_layers,
                           job.prb_start, beat.beat, beat.tag.error, tag_q.error, tag_q.client};
  assign beat_firstpass = (beat.tag.client == CLIENT_FIRSTPASS);

  // --------------------------------------------------------------------------
  // Gram collection
  // --------------------------------------------------------------------------
  assign gram_in.ready = rst_n && (state_q == COLLECT) && (job_valid || !beat_firstpass);
  assign beat_take     = gram_in.valid && gram_in.ready && beat_firstpass;
  assign granule_done  = beat_take && (beat_q == BeatWidth'(BeatCount - 1));

  assign job_granules     = (job.granule == 4'd12) ? GranuleWidth'(job.prb_count) :
      GranuleWidth'(3 * job.prb_count);
  assign job_last_granule = (granule_q == job_granules - GranuleWidth'(1));
  assign job_pop          = granule_done && job_last_granule;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= COLLECT;
      beat_q    <= '0;
      granule_q <= '0;
      row_q     <= '0;
    end else begin
      if (beat_take) begin
        beat_q <= granule_done ? '0 : beat_q + BeatWidth'(1);
      end
      if (granule_done) begin
        state_q   <= SEND;
        granule_q <= job_last_granule ? '0 : granule_q + GranuleWidth'(1);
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
    if (granule_done) begin
      tag_q     <= beat.tag;
      exp_q     <= beat.exp;
      scale_q   <= job.layer_scale;
      mode_q    <= job.inv_mode;
      factors_q <= job.neumann_factors;
    end
  end

  // Each entry sits at a fixed beat and lane, so the bank is plain registers.
  // Diagonal entries keep only their real part.
  for (genvar p = 0; p < NUM_LAYER; p++) begin : g_row
    for (genvar q = 0; q < NUM_LAYER; q++) begin : g_col
      localparam int unsigned Index = entry_index(p, q);
      if (q < p) begin : g_lower
        assign upper[p][q] = '0;
      end else if (q == p) begin : g_diag
        logic signed [IqWidth-1:0] value_q;
        always_ff @(posedge clk) begin
          if (beat_take && beat_q == BeatWidth'(Index / EntryPerBeat)) begin
            value_q <= beat.entry[Index%EntryPerBeat].re;
          end
        end
        assign upper[p][q] = '{im: '0, re: value_q};
      end else begin : g_upper
        cplx16_t value_q;
        always_ff @(posedge clk) begin
          if (beat_take && beat_q == BeatWidth'(Index / EntryPerBeat)) begin
            value_q <= beat.entry[Index%EntryPerBeat];
          end
        end
        assign upper[p][q] = value_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request rows
  // --------------------------------------------------------------------------
  always_comb begin
    request                 = '0;
    request.tag.client      = CLIENT_FIRSTPASS;
    request.tag.job         = tag_q.job_tag;
    request.tag.granule     = tag_q.granule;
    request.tag.slot_buf    = tag_q.buffer;
    request.inv_mode        = mode_q;
    request.neumann_factors = factors_q;
    request.num_layers      = tag_q.num_layers;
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
