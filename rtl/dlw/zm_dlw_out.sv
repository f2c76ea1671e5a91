// ============================================================================
// zm_dlw_out.sv : column energies, norm, layer gains and weight rows
// ============================================================================

module zm_dlw_out
  import zm_pkg::*;
  import zm_dlw_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // Finished PRBs from the array
    input  logic                                     prb_done,
    input  logic                                     prb_done_half,
    input  prb_meta_t                                prb_done_meta,
    input  logic      [NUM_LAYER-1:0][          7:0] prb_done_exp,
    input  logic      [          7:0]                prb_done_exp_max,
    input  logic      [NUM_LAYER-1:0][BitsWidth-1:0] prb_done_bits,
    output logic                                     half_release,

    // W store reads
    output logic                         w_rd_en,
    output logic [$clog2(2*NUM_ANT)-1:0] w_rd_addr,
    input  sum_t [        NUM_LAYER-1:0] w_rd_data,

    // Scaled W store
    output logic                            scaled_wr_en,
    output logic    [$clog2(2*NUM_ANT)-1:0] scaled_wr_addr,
    output cplx16_t [        NUM_LAYER-1:0] scaled_wr_data,
    output logic                            scaled_rd_en,
    output logic    [$clog2(2*NUM_ANT)-1:0] scaled_rd_addr,
    input  cplx16_t [        NUM_LAYER-1:0] scaled_rd_data,

    // Job table
    input  dlw_job_t [NumJobSlot-1:0]                job_record,
    input  logic     [NumJobSlot-1:0]                job_slot_first,
    input  logic     [NumJobSlot-1:0]                job_powers_ready,
    input  ufloat_t  [NumJobSlot-1:0][NUM_LAYER-1:0] job_root_power,
    input  ufloat_t  [NumJobSlot-1:0][NUM_LAYER-1:0] job_power,
    input  logic     [NumJobSlot-1:0]                job_error,
    input  logic     [NumJobSlot-1:0]                job_aborted,
    input  logic     [NumJobSlot-1:0]                abort_hit,
    input  logic     [NumJobSlot-1:0][         15:0] job_singular,
    input  logic     [NumJobSlot-1:0][         15:0] job_residual,
    input  logic     [NumJobSlot-1:0][         15:0] job_fallback,
    input  logic     [NumJobSlot-1:0]                job_valid,
    input  logic     [JobSlotWidth-1:0]              oldest_job,
    output logic                                     release_job,
    output logic                                     slot_record_taken,

    // Flush
    input logic                    flush,
    input logic                    prb_start,
    input logic                    skip_start,
    input logic [JobSlotWidth-1:0] skip_job,

    zm_stream_if.source weight_out,
    zm_stream_if.source done_out
);

  import zm_prec_pkg::weight_beat_t;
  import zm_prec_pkg::WEIGHT_ROW;
  import zm_prec_pkg::WEIGHT_JOB;

  localparam int unsigned AntIndexWidth = $clog2(NUM_ANT);
  localparam int unsigned QueueCountWidth = $clog2(OutQueueDepth + 1);
  localparam int unsigned NormDepth = 5;
  localparam int unsigned RowDepth = 4;

  typedef enum logic [1:0] {
    NORM_IDLE  = 2'd0,
    NORM_READ  = 2'd1,
    NORM_DRAIN = 2'd2,
    NORM_HOLD  = 2'd3
  } norm_state_e;

  typedef enum logic [1:0] {
    ROW_IDLE   = 2'd0,
    ROW_RECORD = 2'd1,
    ROW_READ   = 2'd2
  } row_state_e;

  typedef struct packed {
    logic [AntIndexWidth-1:0] antenna;
    logic                     last;
  } read_token_t;

  typedef struct packed {
    logic [JobSlotWidth-1:0] job;
    logic                    job_end;
    logic                    last;
    weight_beat_t            beat;
  } queue_entry_t;

  // --------------------------------------------------------------------------
  // Finished PRBs, one record per W half
  // --------------------------------------------------------------------------
  logic      [1:0]                     info_valid_q;
  prb_meta_t [1:0]                     info_meta;
  logic      [1:0][NUM_LAYER-1:0][4:0] info_shift;
  logic      [1:0][NUM_LAYER-1:0][7:0] info_exp;
  logic      [1:0][          7:0]      info_exp_max;

  always_ff @(posedge clk) begin
    if (prb_done) begin
      info_meta[prb_done_half]    <= prb_done_meta;
      info_exp[prb_done_half]     <= prb_done_exp;
      info_exp_max[prb_done_half] <= prb_done_exp_max;
      for (int l = 0; l < NUM_LAYER; l++) begin
        info_shift[prb_done_half][l] <= (prb_done_bits[l] > BitsWidth'(16)) ?
            5'(prb_done_bits[l] - BitsWidth'(16)) : 5'd0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Norm pass sequence
  // --------------------------------------------------------------------------
  // The W store is read once per PRB. The scaled rows go to the scaled W
  // store, from which the row pass sends the previous PRB meanwhile.
  norm_state_e                     norm_state_q;
  logic                            norm_half_q;
  logic                            store_half_q;
  logic        [              1:0] store_busy_q;
  logic        [AntIndexWidth-1:0] norm_antenna_q;
  logic                            norm_start;
  logic                            norm_handoff;
  logic                            norm_end_q;
  logic                            gain_busy;
  prb_meta_t                       norm_meta;
  logic                            row_last_issue;
  logic                            row_half_q;

  assign norm_meta = info_meta[norm_half_q];
  assign norm_start   = norm_state_q == NORM_IDLE && info_valid_q[norm_half_q] &&
      job_powers_ready[norm_meta.job] && !store_busy_q[store_half_q];
  assign norm_handoff = !gain_busy &&
      ((norm_state_q == NORM_DRAIN && norm_end_q) || norm_state_q == NORM_HOLD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_state_q   <= NORM_IDLE;
      norm_half_q    <= 1'b0;
      store_half_q   <= 1'b0;
      store_busy_q   <= '0;
      norm_antenna_q <= '0;
      info_valid_q   <= '0;
    end else begin
      if (prb_done) info_valid_q[prb_done_half] <= 1'b1;
      if (row_last_issue) store_busy_q[row_half_q] <= 1'b0;
      case (norm_state_q)
        NORM_IDLE: begin
          if (norm_start) begin
            norm_state_q               <= NORM_READ;
            norm_antenna_q             <= '0;
            store_busy_q[store_half_q] <= 1'b1;
          end
        end
        NORM_READ: begin
          norm_antenna_q <= norm_antenna_q + AntIndexWidth'(1);
          if (norm_antenna_q == AntIndexWidth'(NUM_ANT - 1)) norm_state_q <= NORM_DRAIN;
        end
        NORM_DRAIN: begin
          if (norm_end_q && gain_busy) norm_state_q <= NORM_HOLD;
        end
        default: ;
      endcase
      if (norm_handoff) begin
        norm_state_q              <= NORM_IDLE;
        norm_half_q               <= !norm_half_q;
        store_half_q              <= !store_half_q;
        info_valid_q[norm_half_q] <= 1'b0;
      end
    end
  end

  assign half_release = norm_handoff;
  assign w_rd_en      = norm_state_q == NORM_READ;
  assign w_rd_addr    = {norm_half_q, norm_antenna_q};

  // --------------------------------------------------------------------------
  // Norm pass pipeline
  // --------------------------------------------------------------------------
  logic        [  NormDepth:1] norm_valid_q;
  read_token_t [  NormDepth:1] norm_token_q;
  sum_t        [NUM_LAYER-1:0] raw_q;
  cplx16_t     [NUM_LAYER-1:0] w_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_valid_q <= '0;
    end else begin
      norm_valid_q <= {norm_valid_q[NormDepth-1:1], w_rd_en};
    end
  end

  always_ff @(posedge clk) begin
    norm_token_q[1] <= '{
        antenna: norm_antenna_q,
        last: norm_antenna_q == AntIndexWidth'(NUM_ANT - 1)
    };
    for (int s = 2; s <= NormDepth; s++) begin
      norm_token_q[s] <= norm_token_q[s-1];
    end
  end

  // 2: register the read port, 3: column scaling to w
  always_ff @(posedge clk) begin
    if (norm_valid_q[1]) begin
      raw_q <= w_rd_data;
    end
    if (norm_valid_q[2]) begin
      for (int l = 0; l < NUM_LAYER; l++) begin
        w_q[l].re <= round_sat16s(raw_q[l].re, info_shift[norm_half_q][l]);
        w_q[l].im <= round_sat16s(raw_q[l].im, info_shift[norm_half_q][l]);
      end
    end
  end

  assign scaled_wr_en   = norm_valid_q[3];
  assign scaled_wr_addr = {store_half_q, norm_token_q[3].antenna};
  assign scaled_wr_data = w_q;

  // --------------------------------------------------------------------------
  // Column energies and maxima
  // --------------------------------------------------------------------------
  logic [NUM_LAYER-1:0][           31:0] square_re_q;
  logic [NUM_LAYER-1:0][           31:0] square_im_q;
  logic [NUM_LAYER-1:0][           14:0] part_max_q;
  logic [NUM_LAYER-1:0][           31:0] square_sum_q;
  logic [NUM_LAYER-1:0][           14:0] part_max2_q;
  logic [NUM_LAYER-1:0][EnergyWidth-1:0] energy_q;
  logic [NUM_LAYER-1:0][           14:0] column_max_q;

  function automatic logic [14:0] magnitude(logic signed [15:0] value);
    return value[15] ? 15'(-value) : value[14:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYER; l++) begin
      logic [14:0] mag_re;
      logic [14:0] mag_im;
      mag_re = magnitude(w_q[l].re);
      mag_im = magnitude(w_q[l].im);
      if (norm_valid_q[3]) begin
        square_re_q[l] <= 32'(w_q[l].re * w_q[l].re);
        square_im_q[l] <= 32'(w_q[l].im * w_q[l].im);
        part_max_q[l]  <= (mag_im > mag_re) ? mag_im : mag_re;
      end
      if (norm_valid_q[4]) begin
        square_sum_q[l] <= square_re_q[l] + square_im_q[l];
        part_max2_q[l]  <= part_max_q[l];
      end
    end
  end

  // 6: rounded squares into the column sums
  always_ff @(posedge clk) begin
    if (norm_valid_q[5]) begin
      for (int l = 0; l < NUM_LAYER; l++) begin
        logic [EnergyWidth-1:0] rounded;
        rounded = EnergyWidth'((33'(square_sum_q[l]) + 33'd128) >> 8);
        if (norm_token_q[5].antenna == '0) begin
          energy_q[l]     <= rounded;
          column_max_q[l] <= part_max2_q[l];
        end else begin
          energy_q[l] <= energy_q[l] + rounded;
          if (part_max2_q[l] > column_max_q[l]) column_max_q[l] <= part_max2_q[l];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_end_q <= 1'b0;
    end else begin
      norm_end_q <= norm_valid_q[5] && norm_token_q[5].last;
    end
  end

  // --------------------------------------------------------------------------
  // Norm steps and layer gains
  // --------------------------------------------------------------------------
  logic                                          gain_valid;
  logic                                          gain_take;
  prb_meta_t                                     gain_meta;
  logic      [NUM_LAYER-1:0][              15:0] gain_mant;
  logic      [NUM_LAYER-1:0][GainShiftWidth-1:0] gain_shift;
  logic      [          3:0]                     gain_exp;

  zm_dlw_gain #(
      .NUM_LAYER(NUM_LAYER)
  ) u_gain (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (norm_handoff),
      .start_meta    (norm_meta),
      .start_energy  (energy_q),
      .start_max     (column_max_q),
      .start_exp     (info_exp[norm_half_q]),
      .start_exp_max (info_exp_max[norm_half_q]),
      .start_shift   (info_shift[norm_half_q]),
      .busy          (gain_busy),
      .job_root_power(job_root_power),
      .job_power     (job_power),
      .result_valid  (gain_valid),
      .result_take   (gain_take),
      .result_meta   (gain_meta),
      .result_gain   (gain_mant),
      .result_shift  (gain_shift),
      .result_exp    (gain_exp)
  );

  // --------------------------------------------------------------------------
  // Row pass sequence
  // --------------------------------------------------------------------------
  row_state_e                                           row_state_q;
  logic       [  AntIndexWidth-1:0]                     row_antenna_q;
  prb_meta_t                                            row_meta_q;
  logic       [      NUM_LAYER-1:0][              15:0] row_gain_q;
  logic       [      NUM_LAYER-1:0][GainShiftWidth-1:0] row_shift_q;
  logic       [                3:0]                     row_exp_q;
  logic                                                 queue_room;
  logic       [QueueCountWidth-1:0]                     queue_count;
  logic       [QueueCountWidth-1:0]                     inflight_q;
  logic                                                 queue_push;
  logic                                                 issue_row;
  logic                                                 issue_record;
  dlw_job_t                                             job;

  // A PRB is taken only once the rows of the previous one have left the
  // pipeline, which still reads the gains, shifts and meta of its own PRB
  assign gain_take      = row_state_q == ROW_IDLE && gain_valid && inflight_q == '0;
  assign job            = job_record[row_meta_q.job];
  assign queue_room     = (queue_count + inflight_q) < QueueCountWidth'(OutQueueDepth);
  assign issue_record   = row_state_q == ROW_RECORD && queue_room;
  assign issue_row      = row_state_q == ROW_READ && queue_room;
  assign row_last_issue = issue_row && row_antenna_q == AntIndexWidth'(NUM_ANT - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_state_q   <= ROW_IDLE;
      row_half_q    <= 1'b0;
      row_antenna_q <= '0;
    end else begin
      case (row_state_q)
        ROW_IDLE: begin
          if (gain_take) begin
            row_state_q   <= gain_meta.first ? ROW_RECORD : ROW_READ;
            row_antenna_q <= '0;
          end
        end
        ROW_RECORD: begin
          if (issue_record) row_state_q <= ROW_READ;
        end
        ROW_READ: begin
          if (issue_row) begin
            row_antenna_q <= row_antenna_q + AntIndexWidth'(1);
            if (row_last_issue) begin
              row_state_q <= ROW_IDLE;
              row_half_q  <= !row_half_q;
            end
          end
        end
        default: row_state_q <= ROW_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (gain_take) begin
      row_meta_q  <= gain_meta;
      row_gain_q  <= gain_mant;
      row_shift_q <= gain_shift;
      row_exp_q   <= gain_exp;
    end
  end

  assign scaled_rd_en   = issue_row;
  assign scaled_rd_addr = {row_half_q, row_antenna_q};

  // --------------------------------------------------------------------------
  // Row pass pipeline
  // --------------------------------------------------------------------------
  logic        [   RowDepth:1]       row_valid_q;
  read_token_t [   RowDepth:1]       row_token_q;
  cplx16_t     [NUM_LAYER-1:0]       scaled_q;
  logic signed [NUM_LAYER-1:0][32:0] product_re_q;
  logic signed [NUM_LAYER-1:0][32:0] product_im_q;
  logic signed [NUM_LAYER-1:0][33:0] half_re_q;
  logic signed [NUM_LAYER-1:0][33:0] half_im_q;
  cplx16_t     [NUM_LAYER-1:0]       weight_q;
  logic        [NUM_LAYER-1:0]       row_active;

  for (genvar l = 0; l < NUM_LAYER; l++) begin : g_row_active
    assign row_active[l] = LayerCntWidth'(l) < row_meta_q.num_layers;
  end

  // First rounding step: shift to one bit above the result
  function automatic logic signed [33:0] shift_step(logic signed [32:0] value,
                                                    logic [GainShiftWidth-1:0] amount);
    if (amount == '0) begin
      shift_step = 34'(value) <<< 1;
    end else begin
      shift_step = 34'(value) >>> (amount - GainShiftWidth'(1));
    end
  endfunction

  function automatic logic signed [15:0] round_sat16(logic signed [33:0] half);
    logic signed [33:0] rounded;
    rounded = (half + 34'sd1) >>> 1;
    if (rounded > 34'sd32767) begin
      round_sat16 = 16'sh7fff;
    end else if (rounded < -34'sd32768) begin
      round_sat16 = -16'sh8000;
    end else begin
      round_sat16 = rounded[15:0];
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid_q <= '0;
    end else begin
      row_valid_q <= {row_valid_q[RowDepth-1:1], issue_row};
    end
  end

  always_ff @(posedge clk) begin
    row_token_q[1] <= '{
        antenna: row_antenna_q,
        last: row_antenna_q == AntIndexWidth'(NUM_ANT - 1)
    };
    for (int s = 2; s <= RowDepth; s++) begin
      row_token_q[s] <= row_token_q[s-1];
    end
  end

  // 2: register the read port, 3: gain, 4: shift, 5: round
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYER; l++) begin
      if (row_valid_q[1]) begin
        scaled_q[l] <= scaled_rd_data[l];
      end
      if (row_valid_q[2]) begin
        product_re_q[l] <= 33'(scaled_q[l].re) * signed'(33'(row_gain_q[l]));
        product_im_q[l] <= -(33'(scaled_q[l].im) * signed'(33'(row_gain_q[l])));
      end
      if (row_valid_q[3]) begin
        half_re_q[l] <= shift_step(signed'(product_re_q[l]), row_shift_q[l]);
        half_im_q[l] <= shift_step(signed'(product_im_q[l]), row_shift_q[l]);
      end
      if (row_valid_q[4]) begin
        weight_q[l].re <= row_active[l] ? round_sat16(signed'(half_re_q[l])) : '0;
        weight_q[l].im <= row_active[l] ? round_sat16(signed'(half_im_q[l])) : '0;
      end
    end
  end

  logic        weight_valid_q;
  read_token_t weight_token_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_valid_q <= 1'b0;
    end else begin
      weight_valid_q <= row_valid_q[4];
    end
  end

  always_ff @(posedge clk) begin
    weight_token_q <= row_token_q[4];
  end

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------
  queue_entry_t push_entry;
  queue_entry_t head;
  logic         head_valid;
  logic         head_take;
  weight_beat_t record_beat;
  weight_beat_t skip_beat;
  weight_beat_t row_beat;
  dlw_job_t     skip_record;

  assign skip_record = job_record[skip_job];

  always_comb begin
    record_beat                 = '0;
    record_beat.kind            = WEIGHT_JOB;
    record_beat.job.tag         = job.tag;
    record_beat.job.slot_num    = job.slot_num;
    record_beat.job.prb_start   = job.prb_start;
    record_beat.job.prb_count   = job.prb_count;
    record_beat.job.num_layers  = job.num_layers;
    record_beat.job.aborted     = 1'b0;

    skip_beat                   = record_beat;
    skip_beat.job.tag           = skip_record.tag;
    skip_beat.job.slot_num      = skip_record.slot_num;
    skip_beat.job.prb_start     = skip_record.prb_start;
    skip_beat.job.prb_count     = skip_record.prb_count;
    skip_beat.job.num_layers    = skip_record.num_layers;

    row_beat                    = '0;
    row_beat.kind               = WEIGHT_ROW;
    row_beat.prb                = row_meta_q.prb;
    row_beat.antenna            = AntWidth'(weight_token_q.antenna);
    row_beat.exponent           = row_exp_q;
    row_beat.row[NUM_LAYER-1:0] = weight_q;
  end

  assign queue_push = issue_record || weight_valid_q || skip_start;

  // A job that came aborted is one job record that ends it, and the pipeline is empty then
  always_comb begin
    push_entry = '0;
    if (skip_start) begin
      push_entry.job     = skip_job;
      push_entry.job_end = 1'b1;
      push_entry.last    = skip_record.last_in_slot;
      push_entry.beat    = skip_beat;
    end else if (weight_valid_q) begin
      push_entry.job     = row_meta_q.job;
      push_entry.job_end = row_meta_q.last && weight_token_q.last;
      push_entry.last    = push_entry.job_end && job.last_in_slot;
      push_entry.beat    = row_beat;
    end else begin
      push_entry.job  = row_meta_q.job;
      push_entry.beat = record_beat;
    end
  end

  // A record and a row never meet at the queue, because a record is issued
  // only after every row of the previous PRB has been pushed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + QueueCountWidth'(issue_row) - QueueCountWidth'(weight_valid_q);
    end
  end

  zm_fifo #(
      .WIDTH($bits(queue_entry_t)),
      .DEPTH(OutQueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(head_take),
      .out_data (head),
      .count    (queue_count)
  );

  // --------------------------------------------------------------------------
  // Output register, done records
  // --------------------------------------------------------------------------
  logic         out_valid_q;
  queue_entry_t out_q;
  logic         out_load;
  logic         done_valid_q;
  dlw_done_t    done_q;
  logic         done_block;

  // In a flush the queue is emptied without offering its beats
  assign done_block = head.job_end && done_valid_q;
  assign out_load   = head_valid && !done_block && (!out_valid_q || weight_out.ready) && !flush;
  assign head_take  = out_load || (head_valid && flush);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (weight_out.ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_q <= head;
      if (head.beat.kind == WEIGHT_JOB) begin
        out_q.beat.job.aborted <= job_aborted[head.job] || abort_hit[head.job];
      end else if (head.job_end) begin
        out_q.beat.job.aborted <= job_error[head.job];
      end
    end
  end

  assign weight_out.valid = rst_n && out_valid_q;
  assign weight_out.last  = out_q.last;
  assign weight_out.data  = out_q.beat;

  logic out_take;
  logic unused_fields;

  assign unused_fields = ^{row_meta_q, job, skip_record};

  assign out_take = weight_out.valid && weight_out.ready;
  assign slot_record_taken = out_take && out_q.beat.kind == WEIGHT_JOB && job_slot_first[out_q.job];

  // PRBs from their start to the push of their last row
  localparam int unsigned FlightWidth = $clog2(2 * NumPrbSlot + 1);

  logic [FlightWidth-1:0] prbs_in_flight_q;
  logic                   prb_end;
  logic                   drain_done;
  logic                   done_load;
  logic [JobSlotWidth-1:0] done_job;

  assign prb_end = weight_valid_q && weight_token_q.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prbs_in_flight_q <= '0;
    end else begin
      prbs_in_flight_q <= prbs_in_flight_q + FlightWidth'(prb_start) - FlightWidth'(prb_end);
    end
  end

  // Once a flush has emptied the unit, the jobs left in the table end oldest first
  assign drain_done = flush && prbs_in_flight_q == '0 && !head_valid && !queue_push &&
                      !out_valid_q && !done_valid_q && job_valid[oldest_job];
  assign done_load  = (out_take && out_q.job_end) || drain_done;
  assign done_job   = drain_done ? oldest_job : out_q.job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else if (done_load) begin
      done_valid_q <= 1'b1;
    end else if (done_out.ready) begin
      done_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (done_load) begin
      done_q <= '{
          tag: job_record[done_job].tag,
          slot_num: job_record[done_job].slot_num,
          error: job_error[done_job],
          singular_count: job_singular[done_job],
          residual_count: job_residual[done_job],
          fallback_count: job_fallback[done_job]
      };
    end
  end

  assign done_out.valid = rst_n && done_valid_q;
  assign done_out.last  = 1'b1;
  assign done_out.data  = done_q;
  assign release_job    = done_out.valid && done_out.ready;

endmodule
