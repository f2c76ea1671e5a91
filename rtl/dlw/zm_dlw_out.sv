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
    output logic                                     release_job,
    output logic                                     slot_record_taken,

    zm_stream_if.source weight_out,
    zm_stream_if.source done_out
);

  import zm_prec_pkg::weight_beat_t;
  import zm_prec_pkg::WEIGHT_ROW;
  import zm_prec_pkg::WEIGHT_JOB;

  localparam int unsigned AntIndexWidth = $clog2(NUM_ANT);
  localparam int unsigned TreeLevels = $clog2(NUM_LAYER);
  localparam int unsigned QueueCountWidth = $clog2(OutQueueDepth + 1);
  localparam int unsigned ReadDepth = 5;
  localparam int unsigned ShiftWidth = 7;
  localparam int unsigned TermBits = 27;

  typedef enum logic [2:0] {
    OUT_IDLE   = 3'd0,
    OUT_NORM   = 3'd1,
    OUT_DRAIN  = 3'd2,
    OUT_SCALAR = 3'd3,
    OUT_RECORD = 3'd4,
    OUT_ROWS   = 3'd5
  } out_state_e;

  typedef struct packed {
    logic                     rows;
    logic                     half;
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
  // Sequence of one PRB
  // --------------------------------------------------------------------------
  out_state_e                       state_q;
  logic                             half_q;
  logic       [  AntIndexWidth-1:0] antenna_q;
  logic                             norm_last_done;
  logic                             scalar_done;
  logic                             queue_room;
  logic       [QueueCountWidth-1:0] queue_count;
  logic       [QueueCountWidth-1:0] inflight_q;
  logic                             queue_push;
  logic                             issue_row;
  logic                             issue_record;
  prb_meta_t                        meta;
  dlw_job_t                         job;

  assign meta         = info_meta[half_q];
  assign job          = job_record[meta.job];
  assign queue_room   = (queue_count + inflight_q) < QueueCountWidth'(OutQueueDepth);
  assign issue_record = state_q == OUT_RECORD && queue_room;
  assign issue_row    = state_q == OUT_ROWS && queue_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= OUT_IDLE;
      half_q       <= 1'b0;
      antenna_q    <= '0;
      info_valid_q <= '0;
    end else begin
      if (prb_done) info_valid_q[prb_done_half] <= 1'b1;
      case (state_q)
        OUT_IDLE: begin
          if (info_valid_q[half_q] && job_powers_ready[meta.job]) begin
            state_q   <= OUT_NORM;
            antenna_q <= '0;
          end
        end
        OUT_NORM: begin
          antenna_q <= antenna_q + AntIndexWidth'(1);
          if (antenna_q == AntIndexWidth'(NUM_ANT - 1)) state_q <= OUT_DRAIN;
        end
        OUT_DRAIN: begin
          if (norm_last_done) state_q <= OUT_SCALAR;
        end
        OUT_SCALAR: begin
          if (scalar_done) begin
            state_q   <= meta.first ? OUT_RECORD : OUT_ROWS;
            antenna_q <= '0;
          end
        end
        OUT_RECORD: begin
          if (issue_record) state_q <= OUT_ROWS;
        end
        OUT_ROWS: begin
          if (issue_row) begin
            antenna_q <= antenna_q + AntIndexWidth'(1);
            if (antenna_q == AntIndexWidth'(NUM_ANT - 1)) begin
              state_q              <= OUT_IDLE;
              half_q               <= !half_q;
              info_valid_q[half_q] <= 1'b0;
            end
          end
        end
        default: state_q <= OUT_IDLE;
      endcase
    end
  end

  assign half_release = issue_row && antenna_q == AntIndexWidth'(NUM_ANT - 1);
  assign w_rd_en      = state_q == OUT_NORM || issue_row;
  assign w_rd_addr    = {half_q, antenna_q};

  // --------------------------------------------------------------------------
  // Read pipeline shared by both passes
  // --------------------------------------------------------------------------
  logic        [  ReadDepth:1] read_valid_q;
  read_token_t [  ReadDepth:1] read_token_q;
  read_token_t                 read_issue;
  sum_t        [NUM_LAYER-1:0] raw_q;
  cplx16_t     [NUM_LAYER-1:0] w_q;

  assign read_issue = '{
          rows: state_q == OUT_ROWS,
          half: half_q,
          antenna: antenna_q,
          last: antenna_q == AntIndexWidth'(NUM_ANT - 1)
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= {read_valid_q[ReadDepth-1:1], w_rd_en};
    end
  end

  always_ff @(posedge clk) begin
    read_token_q[1] <= read_issue;
    for (int s = 2; s <= ReadDepth; s++) begin
      read_token_q[s] <= read_token_q[s-1];
    end
  end

  // 2: register the read port, 3: column scaling to w
  always_ff @(posedge clk) begin
    if (read_valid_q[1]) begin
      raw_q <= w_rd_data;
    end
    if (read_valid_q[2]) begin
      for (int l = 0; l < NUM_LAYER; l++) begin
        w_q[l].re <= round_sat16s(raw_q[l].re, info_shift[read_token_q[2].half][l]);
        w_q[l].im <= round_sat16s(raw_q[l].im, info_shift[read_token_q[2].half][l]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Norm pass: column energies and maxima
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
      if (read_valid_q[3] && !read_token_q[3].rows) begin
        square_re_q[l] <= 32'(w_q[l].re * w_q[l].re);
        square_im_q[l] <= 32'(w_q[l].im * w_q[l].im);
        part_max_q[l]  <= (mag_im > mag_re) ? mag_im : mag_re;
      end
      if (read_valid_q[4] && !read_token_q[4].rows) begin
        square_sum_q[l] <= square_re_q[l] + square_im_q[l];
        part_max2_q[l]  <= part_max_q[l];
      end
    end
  end

  // 6: rounded squares into the column sums
  logic norm_take;
  logic norm_end_q;

  assign norm_take = read_valid_q[5] && !read_token_q[5].rows;

  always_ff @(posedge clk) begin
    if (norm_take) begin
      for (int l = 0; l < NUM_LAYER; l++) begin
        logic [EnergyWidth-1:0] rounded;
        rounded = EnergyWidth'((33'(square_sum_q[l]) + 33'd128) >> 8);
        if (read_token_q[5].antenna == '0) begin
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
      norm_end_q <= norm_take && read_token_q[5].last;
    end
  end

  assign norm_last_done = norm_end_q;

  // --------------------------------------------------------------------------
  // Scalar steps of one PRB
  // --------------------------------------------------------------------------
  localparam int unsigned SumStep = 5;
  localparam int unsigned NormStep = SumStep + TreeLevels;
  localparam int unsigned WaitStep = NormStep + 2;
  localparam int unsigned StepWidth = 5;

  logic        [StepWidth-1:0]                       step_q;
  logic                                              scalar_active;
  logic        [NUM_LAYER-1:0]                       active;
  wide_exp_t   [NUM_LAYER-1:0]                       column_exp_q;
  wide_float_t [NUM_LAYER-1:0]                       energy_float_q;
  wide_float_t [NUM_LAYER-1:0]                       power_float_q;
  logic        [NUM_LAYER-1:0][          31:0]       product_q;
  wide_exp_t   [NUM_LAYER-1:0]                       product_exp_q;
  logic        [NUM_LAYER-1:0][          15:0]       term_mant_q;
  wide_exp_t   [NUM_LAYER-1:0]                       term_exp_q;
  logic        [NUM_LAYER-1:0]                       term_valid_q;
  wide_exp_t                                         norm_exp_q;
  logic        [ TreeLevels:0][ NUM_LAYER-1:0][31:0] sum_q;
  ufloat_t                                           norm_q;
  logic                                              rsqrt_in_valid;
  logic                                              rsqrt_out_valid;
  ufloat_t                                           rsqrt_out_value;
  ufloat_t     [NUM_LAYER-1:0]                       root_power_q;
  logic        [NUM_LAYER-1:0][          31:0]       gain_product_q;
  wide_exp_t   [NUM_LAYER-1:0]                       gain_product_exp_q;
  logic        [NUM_LAYER-1:0][          15:0]       gain_mant_q;
  wide_exp_t   [NUM_LAYER-1:0]                       gain_exp_q;
  logic        [NUM_LAYER-1:0][          31:0]       bound_q;
  logic        [          3:0]                       weight_exp_q;
  logic        [NUM_LAYER-1:0][ShiftWidth-1:0]       out_shift_q;
  logic                                              gain_stage;
  wide_exp_t   [NUM_LAYER-1:0]                       position_q;
  wide_exp_t   [NUM_LAYER-1:0]                       term_exp_masked;
  wide_exp_t                                         term_exp_max;
  wide_exp_t                                         position_max;

  // Absent terms sit at the floor of the maximum trees, below any exponent
  // that a term can have
  localparam wide_exp_t ExpFloor = {1'b1, {(WideExpWidth - 1) {1'b0}}};

  for (genvar l = 0; l < NUM_LAYER; l++) begin : g_term_mask
    assign term_exp_masked[l] = term_valid_q[l] ? term_exp_q[l] : ExpFloor;
  end

  zm_max_tree #(
      .COUNT (NUM_LAYER),
      .WIDTH (WideExpWidth),
      .SIGNED(1'b1)
  ) u_term_max (
      .values (term_exp_masked),
      .maximum(term_exp_max)
  );

  zm_max_tree #(
      .COUNT (NUM_LAYER),
      .WIDTH (WideExpWidth),
      .SIGNED(1'b1)
  ) u_position_max (
      .values (position_q),
      .maximum(position_max)
  );

  for (genvar l = 0; l < NUM_LAYER; l++) begin : g_active
    assign active[l] = LayerCntWidth'(l) < meta.num_layers;
  end

  assign scalar_active = state_q == OUT_SCALAR;

  // Steps 0 to NormStep run one per cycle, then the steps after the inverse
  // square root follow its result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (!scalar_active) begin
      step_q <= '0;
    end else if (step_q != StepWidth'(WaitStep) || rsqrt_out_valid) begin
      step_q <= step_q + StepWidth'(1);
    end
  end

  assign rsqrt_in_valid = scalar_active && step_q == StepWidth'(NormStep + 1);
  assign gain_stage     = scalar_active && step_q == StepWidth'(WaitStep) && rsqrt_out_valid;
  assign scalar_done    = scalar_active && step_q == StepWidth'(WaitStep + 6);

  always_ff @(posedge clk) begin
    if (scalar_active) begin
      // 0: exponents, energy and powers as floats
      if (step_q == StepWidth'(0)) begin
        for (int l = 0; l < NUM_LAYER; l++) begin
          column_exp_q[l] <= wide_exp_t'(signed'(info_exp[half_q][l])) -
              wide_exp_t'(signed'(info_exp_max[half_q])) + wide_exp_t'(info_shift[half_q][l]);
          energy_float_q[l] <= to_wide_float(32'(energy_q[l]), '0);
          power_float_q[l] <= '{
              exp: wide_exp_t'(job_power[meta.job][l].exp),
              mant: job_power[meta.job][l].mant
          };
          root_power_q[l] <= job_root_power[meta.job][l];
        end
      end

      // 1: power times energy
      if (step_q == StepWidth'(1)) begin
        for (int l = 0; l < NUM_LAYER; l++) begin
          product_q[l]     <= 32'(power_float_q[l].mant) * 32'(energy_float_q[l].mant);
          product_exp_q[l] <= power_float_q[l].exp + energy_float_q[l].exp;
        end
      end

      // 2: normalize, scale by 2^(2 c_l)
      if (step_q == StepWidth'(2)) begin
        for (int l = 0; l < NUM_LAYER; l++) begin
          wide_float_t value;
          value = product_normalize(product_q[l], product_exp_q[l]);
          term_mant_q[l]  <= value.mant;
          term_exp_q[l]   <= value.exp + 2 * column_exp_q[l];
          term_valid_q[l] <= active[l] && value.mant != '0;
        end
      end

      // 3: largest exponent
      if (step_q == StepWidth'(3)) begin
        norm_exp_q <= term_exp_max;
      end

      // 4: aligned terms
      if (step_q == StepWidth'(4)) begin
        for (int l = 0; l < NUM_LAYER; l++) begin
          wide_exp_t distance;
          distance = norm_exp_q - term_exp_q[l];
          if (!term_valid_q[l] || distance >= wide_exp_t'(TermBits)) begin
            sum_q[0][l] <= '0;
          end else begin
            sum_q[0][l] <= 32'({term_mant_q[l], 11'd0} >> 5'(distance));
          end
        end
      end

      // 5 onwards: sum, one tree level per step
      for (int v = 1; v <= TreeLevels; v++) begin
        if (step_q == StepWidth'(SumStep + v - 1)) begin
          for (int n = 0; n < NUM_LAYER; n++) begin
            if (n < (NUM_LAYER >> v)) begin
              sum_q[v][n] <= sum_q[v-1][2*n] + sum_q[v-1][2*n+1];
            end else begin
              sum_q[v][n] <= '0;
            end
          end
        end
      end

      // Norm as ufloat_t
      if (step_q == StepWidth'(NormStep)) begin
        wide_float_t value;
        wide_exp_t   exponent;
        value    = to_wide_float(sum_q[TreeLevels][0], wide_exp_t'(11));
        exponent = value.exp + norm_exp_q - wide_exp_t'(15);
        if (value.mant == '0) begin
          norm_q <= '0;
        end else if (exponent > wide_exp_t'(127)) begin
          norm_q <= '{exp: 8'sd127, mant: value.mant};
        end else if (exponent < -wide_exp_t'(128)) begin
          norm_q <= '{exp: -8'sd128, mant: value.mant};
        end else begin
          norm_q <= '{exp: 8'(exponent), mant: value.mant};
        end
      end

      // Root power times the inverse norm
      if (gain_stage) begin
        for (int l = 0; l < NUM_LAYER; l++) begin
          gain_product_q[l] <= 32'(root_power_q[l].mant) * 32'(rsqrt_out_value.mant);
          gain_product_exp_q[l] <= wide_exp_t'(root_power_q[l].exp) +
              wide_exp_t'(rsqrt_out_value.exp);
        end
      end

      // Gains and their bounds
      if (step_q == StepWidth'(WaitStep + 1)) begin
        for (int l = 0; l < NUM_LAYER; l++) begin
          wide_float_t value;
          value = product_normalize(gain_product_q[l], gain_product_exp_q[l]);
          gain_mant_q[l] <= value.mant;
          gain_exp_q[l]  <= value.exp + column_exp_q[l] - wide_exp_t'(4);
        end
      end
      if (step_q == StepWidth'(WaitStep + 2)) begin
        for (int l = 0; l < NUM_LAYER; l++) begin
          bound_q[l] <= 32'(column_max_q[l]) * 32'(gain_mant_q[l]);
        end
      end
      if (step_q == StepWidth'(WaitStep + 3)) begin
        for (int l = 0; l < NUM_LAYER; l++) begin
          position_q[l] <= (active[l] && bound_q[l] != '0) ?
              wide_exp_t'(msb32(bound_q[l])) + gain_exp_q[l] : ExpFloor;
        end
      end
      if (step_q == StepWidth'(WaitStep + 4)) begin
        if (position_max == ExpFloor || position_max >= wide_exp_t'(14)) begin
          weight_exp_q <= '0;
        end else if (position_max <= -wide_exp_t'(1)) begin
          weight_exp_q <= 4'd15;
        end else begin
          weight_exp_q <= 4'(wide_exp_t'(14) - position_max);
        end
      end
      if (step_q == StepWidth'(WaitStep + 5)) begin
        for (int l = 0; l < NUM_LAYER; l++) begin
          wide_exp_t amount;
          amount = -(gain_exp_q[l] + wide_exp_t'(weight_exp_q));
          // A non-zero product is at least 2^15, so it saturates at every
          // shift up to zero and the shift is clamped there
          if (amount < wide_exp_t'(0)) begin
            out_shift_q[l] <= '0;
          end else if (amount > wide_exp_t'(47)) begin
            out_shift_q[l] <= ShiftWidth'(47);
          end else begin
            out_shift_q[l] <= ShiftWidth'(amount);
          end
        end
      end
    end
  end

  zm_rsqrt #(
      .TAG_WIDTH(1)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsqrt_in_valid),
      .in_tag   (1'b0),
      .in_value (norm_q),
      .out_valid(rsqrt_out_valid),
      .out_tag  (),
      .out_value(rsqrt_out_value),
      .out_zero ()
  );

  // --------------------------------------------------------------------------
  // Output pass: weight rows
  // --------------------------------------------------------------------------
  logic signed [NUM_LAYER-1:0][32:0] scaled_re_q;
  logic signed [NUM_LAYER-1:0][32:0] scaled_im_q;
  logic signed [NUM_LAYER-1:0][33:0] half_re_q;
  logic signed [NUM_LAYER-1:0][33:0] half_im_q;
  cplx16_t     [NUM_LAYER-1:0]       weight_q;
  logic                              weight_valid_q;
  read_token_t                       weight_token_q;

  // The sequence may already hold the next PRB while rows drain, so the
  // layer count follows the row's own half
  logic        [NUM_LAYER-1:0]       row_active;

  for (genvar l = 0; l < NUM_LAYER; l++) begin : g_row_active
    assign row_active[l] = LayerCntWidth'(l) < info_meta[read_token_q[5].half].num_layers;
  end

  // First rounding step: shift to one bit above the result
  function automatic logic signed [33:0] shift_step(logic signed [32:0] value,
                                                    logic [ShiftWidth-1:0] amount);
    if (amount == '0) begin
      shift_step = 34'(value) <<< 1;
    end else begin
      shift_step = 34'(value) >>> (amount - ShiftWidth'(1));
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
    for (int l = 0; l < NUM_LAYER; l++) begin
      if (read_valid_q[3] && read_token_q[3].rows) begin
        scaled_re_q[l] <= 33'(w_q[l].re) * signed'(33'(gain_mant_q[l]));
        scaled_im_q[l] <= -(33'(w_q[l].im) * signed'(33'(gain_mant_q[l])));
      end
      if (read_valid_q[4] && read_token_q[4].rows) begin
        half_re_q[l] <= shift_step(signed'(scaled_re_q[l]), out_shift_q[l]);
        half_im_q[l] <= shift_step(signed'(scaled_im_q[l]), out_shift_q[l]);
      end
      if (read_valid_q[5] && read_token_q[5].rows) begin
        weight_q[l].re <= row_active[l] ? round_sat16(signed'(half_re_q[l])) : '0;
        weight_q[l].im <= row_active[l] ? round_sat16(signed'(half_im_q[l])) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_valid_q <= 1'b0;
    end else begin
      weight_valid_q <= read_valid_q[5] && read_token_q[5].rows;
    end
  end

  always_ff @(posedge clk) begin
    weight_token_q <= read_token_q[5];
  end

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------
  queue_entry_t push_entry;
  queue_entry_t head;
  logic         head_valid;
  logic         head_take;
  weight_beat_t record_beat;
  weight_beat_t row_beat;

  always_comb begin
    record_beat                 = '0;
    record_beat.kind            = WEIGHT_JOB;
    record_beat.job.tag         = job.tag;
    record_beat.job.slot_num    = job.slot_num;
    record_beat.job.prb_start   = job.prb_start;
    record_beat.job.prb_count   = job.prb_count;
    record_beat.job.num_layers  = job.num_layers;
    record_beat.job.aborted     = 1'b0;

    row_beat                    = '0;
    row_beat.kind               = WEIGHT_ROW;
    row_beat.prb                = info_meta[weight_token_q.half].prb;
    row_beat.antenna            = AntWidth'(weight_token_q.antenna);
    row_beat.exponent           = weight_exp_q;
    row_beat.row[NUM_LAYER-1:0] = weight_q;
  end

  assign queue_push = issue_record || weight_valid_q;

  always_comb begin
    push_entry = '0;
    if (weight_valid_q) begin
      push_entry.job = info_meta[weight_token_q.half].job;
      push_entry.job_end = info_meta[weight_token_q.half].last && weight_token_q.last;
      push_entry.last    = push_entry.job_end &&
          job_record[info_meta[weight_token_q.half].job].last_in_slot;
      push_entry.beat = row_beat;
    end else begin
      push_entry.job  = meta.job;
      push_entry.beat = record_beat;
    end
  end

  // A record and a row never meet at the queue, because a record is issued
  // only when no row of the previous PRB is still in the read pipeline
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

  assign done_block = head.job_end && done_valid_q;
  assign out_load   = head_valid && !done_block && (!out_valid_q || weight_out.ready);
  assign head_take  = out_load;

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
      end
    end
  end

  assign weight_out.valid = rst_n && out_valid_q;
  assign weight_out.last  = out_q.last;
  assign weight_out.data  = out_q.beat;

  logic out_take;
  logic unused_fields;

  assign unused_fields = ^{meta, job, weight_token_q.rows};

  assign out_take = weight_out.valid && weight_out.ready;
  assign slot_record_taken = out_take && out_q.beat.kind == WEIGHT_JOB && job_slot_first[out_q.job];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else if (out_take && out_q.job_end) begin
      done_valid_q <= 1'b1;
    end else if (done_out.ready) begin
      done_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_take && out_q.job_end) begin
      done_q <= '{
          tag: job_record[out_q.job].tag,
          slot_num: job_record[out_q.job].slot_num,
          error: job_error[out_q.job],
          singular_count: job_singular[out_q.job],
          residual_count: job_residual[out_q.job],
          fallback_count: job_fallback[out_q.job]
      };
    end
  end

  assign done_out.valid = rst_n && done_valid_q;
  assign done_out.last  = 1'b1;
  assign done_out.data  = done_q;
  assign release_job    = done_out.valid && done_out.ready;

endmodule
