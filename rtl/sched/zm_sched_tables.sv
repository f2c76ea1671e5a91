// ============================================================================
// zm_sched_tables.sv : table reads and row stream to zm_gram
// ============================================================================

module zm_sched_tables
  import zm_pkg::*;
  import zm_sched_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // Next job from the slot entries
    input  logic                offer_valid,
    input  logic [JobWidth-1:0] offer_job,
    input  logic                offer_buffer,
    input  logic                offer_skip,
    output logic                offer_ready,

    // Job record copy
    input logic                    rec_write,
    input logic     [JobWidth-1:0] rec_write_job,
    input job_rec_t                rec_write_data,

    // Jobs that have failed or been aborted
    input logic [NumJob-1:0] job_failed,

    zm_stream_if.source noise_req,
    zm_stream_if.sink   noise_data,
    zm_stream_if.source chan_req,
    zm_stream_if.sink   chan_data,
    zm_stream_if.source gram_req,
    zm_stream_if.source gram_rows,
    zm_stream_if.source weight_job,

    // Job events
    output logic                error_valid,
    output logic [JobWidth-1:0] error_job,
    output logic                busy
);

  localparam int unsigned NoiseBeats = NUM_ANT / AntPerBeat;
  localparam int unsigned AntShift = $clog2(NUM_ANT);
  localparam int unsigned FwdWidth = JobWidth + BeatCntWidth;
  localparam int unsigned FwdDepth = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_ANNOUNCE,
    ST_GRAM,
    ST_CHAN
  } state_e;

  state_e                      state;
  logic     [    JobWidth-1:0] job_q;
  logic                        buffer_q;
  job_rec_t                    rec;
  logic     [GranuleWidth-1:0] read_granules;
  logic     [GranuleWidth-1:0] granules;
  logic     [GranuleWidth-1:0] first_granule;
  logic     [BeatCntWidth-1:0] chan_beats;
  logic     [BeatCntWidth-1:0] remaining;
  logic     [AxiAddrWidth-1:0] chan_addr;
  logic                        address_carry;
  logic                        address_wait;
  logic                        gram_sent;
  logic                        noise_sent;
  logic     [             8:0] request_beats;
  logic                        read_cut;
  logic                        read_held;
  logic                        read_offer;
  logic                        noise_end;
  logic                        cut_valid;
  logic     [BeatCntWidth-1:0] cut_beats;

  logic                        start_valid;
  logic                        fwd_push;
  logic                        fwd_room;
  logic                        fwd_valid;
  logic     [    FwdWidth-1:0] fwd_data;
  logic                        fwd_pop;
  logic     [    JobWidth-1:0] fwd_job;
  logic     [BeatCntWidth-1:0] fwd_beats;
  logic     [             2:0] fwd_count;
  logic     [BeatCntWidth-1:0] head_beats;
  logic                        noise_phase;
  logic     [BeatCntWidth-1:0] beat_count;
  logic                        error_seen;
  logic                        row_fire;
  logic                        row_error;

  // --------------------------------------------------------------------------
  // Job record copy
  // --------------------------------------------------------------------------
  logic     [ JobRecWidth-1:0] rec_bits;

  zm_ram_1r1w #(
      .DEPTH(NumJob),
      .WIDTH(JobRecWidth)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (rec_write),
      .wr_addr(rec_write_job),
      .wr_data(rec_write_data),
      .rd_en  (offer_valid && offer_ready && !offer_skip),
      .rd_addr(offer_job),
      .rd_data(rec_bits)
  );

  assign rec = job_rec_t'(rec_bits);

  // --------------------------------------------------------------------------
  // Request sequence
  // --------------------------------------------------------------------------
  assign offer_ready = rst_n && state == ST_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      gram_sent  <= 1'b0;
      noise_sent <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (offer_valid && !offer_skip) state <= ST_READ;
        end
        ST_READ: state <= ST_ANNOUNCE;
        ST_ANNOUNCE: begin
          if (weight_job.valid && weight_job.ready) state <= ST_GRAM;
        end
        ST_GRAM: begin
          if (gram_req.valid && gram_req.ready) gram_sent <= 1'b1;
          if (noise_req.valid && noise_req.ready) noise_sent <= 1'b1;
          if ((gram_sent || gram_req.ready) && (noise_sent || noise_req.ready)) begin
            gram_sent  <= 1'b0;
            noise_sent <= 1'b0;
            state      <= ST_CHAN;
          end
        end
        ST_CHAN: begin
          if (read_cut) begin
            state <= ST_IDLE;
          end else if (chan_req.valid && chan_req.ready && remaining <= BeatCntWidth'(ReadBeats) &&
              remaining == BeatCntWidth'(request_beats)) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (offer_valid && offer_ready) begin
      job_q    <= offer_job;
      buffer_q <= offer_buffer;
    end
    if (state == ST_READ) begin
      granules      <= read_granules;
      first_granule <= GranuleWidth'(rec.prb_start) * GranuleWidth'(3);
      chan_beats    <= BeatCntWidth'(read_granules) << AntShift;
    end
    if (state == ST_GRAM) begin
      remaining     <= chan_beats;
      chan_addr     <= rec.chan_addr;
      address_carry <= 1'b0;
    end else if (chan_req.valid && chan_req.ready) begin
      remaining                        <= remaining - BeatCntWidth'(request_beats);
      {address_carry, chan_addr[31:0]} <= {1'b0, chan_addr[31:0]} + (33'(request_beats) << 6);
    end else if (address_carry) begin
      chan_addr[63:32] <= chan_addr[63:32] + 1'b1;
      address_carry    <= 1'b0;
    end
  end

  // The address advances in two cycles, low half then carry, so a request
  // waits one cycle after the one before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address_wait <= 1'b0;
    end else begin
      address_wait <= chan_req.valid && chan_req.ready;
    end
  end

  assign read_granules = rec.granule == 4'd4 ? GranuleWidth'(rec.prb_count) * GranuleWidth'(3) :
                                               GranuleWidth'(rec.prb_count);

  assign request_beats = remaining >= BeatCntWidth'(ReadBeats) ? 9'(ReadBeats) : remaining[8:0];

  // --------------------------------------------------------------------------
  // Reads of a failed job
  // --------------------------------------------------------------------------
  // The channel reads of a job that fails are cut after the read on offer has
  // been taken. Reads are whole multiples of NUM_ANT beats, so the rows sent
  // end on a granule, and the last of them, or the last noise beat when no
  // channel read was sent, carries last and ends the Gram request early.
  assign read_cut = state == ST_CHAN && job_failed[job_q] && !chan_req.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_held <= 1'b0;
    end else begin
      read_held <= chan_req.valid && !chan_req.ready;
    end
  end

  assign read_offer = !job_failed[job_q] || read_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_valid <= 1'b0;
      cut_beats <= '0;
    end else if (read_cut) begin
      cut_valid <= 1'b1;
      cut_beats <= chan_beats - remaining;
    end else if (cut_valid && fwd_pop && fwd_count == 3'd1) begin
      cut_valid <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Request payloads
  // --------------------------------------------------------------------------
  always_comb begin
    weight_job.data.tag             = rec.tag;
    weight_job.data.buffer          = buffer_q;
    weight_job.data.pass            = 2'd0;
    weight_job.data.waveform        = rec.waveform;
    weight_job.data.num_layers      = rec.num_layers;
    weight_job.data.granule         = rec.granule;
    weight_job.data.prb_start       = rec.prb_start;
    weight_job.data.prb_count       = rec.prb_count;
    weight_job.data.layer_scale     = '{default: UnitScale};
    weight_job.data.inv_mode        = rec.inv_mode;
    weight_job.data.neumann_factors = rec.neumann_factors;
  end

  assign weight_job.valid            = state == ST_ANNOUNCE && fwd_room && !cut_valid;
  assign weight_job.last             = 1'b1;

  assign gram_req.valid              = state == ST_GRAM && !gram_sent;
  assign gram_req.last               = 1'b1;
  assign gram_req.data.num_granules  = granules;
  assign gram_req.data.first_granule = first_granule;
  assign gram_req.data.granule       = rec.granule;
  assign gram_req.data.chan_exp      = rec.chan_exp;
  assign gram_req.data.num_layers    = rec.num_layers;
  assign gram_req.data.buffer        = buffer_q;
  assign gram_req.data.job_tag       = rec.tag;

  assign noise_req.valid             = state == ST_GRAM && !noise_sent;
  assign noise_req.last              = 1'b1;
  assign noise_req.data.addr         = rec.noise_addr;
  assign noise_req.data.beats        = 8'(NoiseBeats);
  assign noise_req.data.tag          = rec.tag;

  assign chan_req.valid              = state == ST_CHAN && !address_wait && read_offer;
  assign chan_req.last               = 1'b1;
  assign chan_req.data.addr          = chan_addr;
  assign chan_req.data.beats         = request_beats[7:0];
  assign chan_req.data.tag           = rec.tag;

  // --------------------------------------------------------------------------
  // Row stream, one job after the other
  // --------------------------------------------------------------------------
  assign start_valid                 = weight_job.valid && weight_job.ready;
  assign fwd_push                    = start_valid;

  zm_fifo #(
      .WIDTH(FwdWidth),
      .DEPTH(FwdDepth)
  ) u_forward (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fwd_push),
      .in_ready (fwd_room),
      .in_data  ({job_q, chan_beats}),
      .out_valid(fwd_valid),
      .out_ready(fwd_pop),
      .out_data (fwd_data),
      .count    (fwd_count)
  );

  assign {fwd_job, fwd_beats} = fwd_data;

  // A cut job is the newest one queued, and no job is queued behind it
  assign head_beats = (cut_valid && fwd_count == 3'd1) ? cut_beats : fwd_beats;

  assign gram_rows.valid = fwd_valid && (noise_phase ? noise_data.valid : chan_data.valid);
  assign gram_rows.data = noise_phase ? noise_data.data : chan_data.data;
  assign noise_end = beat_count == BeatCntWidth'(NoiseBeats - 1);
  assign gram_rows.last = noise_phase ? noise_end && head_beats == '0 : beat_count == head_beats - 1'b1;
  assign noise_data.ready = rst_n && fwd_valid && noise_phase && gram_rows.ready;
  assign chan_data.ready = rst_n && fwd_valid && !noise_phase && gram_rows.ready;

  assign row_fire = gram_rows.valid && gram_rows.ready;
  assign row_error = gram_rows.data.error;
  assign fwd_pop = row_fire && gram_rows.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      noise_phase <= 1'b1;
      beat_count  <= '0;
      error_seen  <= 1'b0;
    end else if (row_fire) begin
      if (noise_phase) begin
        if (gram_rows.last) begin
          beat_count <= '0;
          error_seen <= 1'b0;
        end else if (beat_count == BeatCntWidth'(NoiseBeats - 1)) begin
          noise_phase <= 1'b0;
          beat_count  <= '0;
          error_seen  <= error_seen || row_error;
        end else begin
          beat_count <= beat_count + 1'b1;
          error_seen <= error_seen || row_error;
        end
      end else if (gram_rows.last) begin
        noise_phase <= 1'b1;
        beat_count  <= '0;
        error_seen  <= 1'b0;
      end else begin
        beat_count <= beat_count + 1'b1;
        error_seen <= error_seen || row_error;
      end
    end
  end

  assign error_valid = fwd_pop && (error_seen || row_error);
  assign error_job   = fwd_job;
  assign busy        = state != ST_IDLE || fwd_valid;

  logic unused_fields;
  assign unused_fields = ^{rec.empty, rec.slot_num, rec.passes, rec.symbol_mask, rec.modulation, noise_data.last, chan_data.last,
                           NUM_LAYER[0]};

endmodule
