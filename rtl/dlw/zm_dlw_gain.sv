// ============================================================================
// zm_dlw_gain.sv : per-PRB norm, layer gains and weight exponent
// ============================================================================

module zm_dlw_gain
  import zm_pkg::*;
  import zm_dlw_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // Column figures of one PRB
    input  logic                                       start,
    input  prb_meta_t                                  start_meta,
    input  logic      [NUM_LAYER-1:0][EnergyWidth-1:0] start_energy,
    input  logic      [NUM_LAYER-1:0][           14:0] start_max,
    input  logic      [NUM_LAYER-1:0][            7:0] start_exp,
    input  logic      [          7:0]                  start_exp_max,
    input  logic      [NUM_LAYER-1:0][            4:0] start_shift,
    output logic                                       busy,

    // Job powers
    input ufloat_t [NumJobSlot-1:0][NUM_LAYER-1:0] job_root_power,
    input ufloat_t [NumJobSlot-1:0][NUM_LAYER-1:0] job_power,

    // Gains of the PRB, held until taken
    output logic                                          result_valid,
    input  logic                                          result_take,
    output prb_meta_t                                     result_meta,
    output logic      [NUM_LAYER-1:0][              15:0] result_gain,
    output logic      [NUM_LAYER-1:0][GainShiftWidth-1:0] result_shift,
    output logic      [          3:0]                     result_exp
);

  localparam int unsigned TreeLevels = $clog2(NUM_LAYER);
  localparam int unsigned TermBits = 27;
  localparam int unsigned SumStep = 5;
  localparam int unsigned NormStep = SumStep + TreeLevels;
  localparam int unsigned WaitStep = NormStep + 2;
  localparam int unsigned LastStep = WaitStep + 5;
  localparam int unsigned StepWidth = 5;

  // --------------------------------------------------------------------------
  // Step counter
  // --------------------------------------------------------------------------
  logic                    running_q;
  logic    [StepWidth-1:0] step_q;
  logic                    result_valid_q;
  logic                    rsqrt_in_valid;
  logic                    rsqrt_out_valid;
  ufloat_t                 rsqrt_out_value;
  logic                    gain_stage;

  // Steps 1 to NormStep run one per cycle, then the steps after the inverse
  // square root follow its result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q      <= 1'b0;
      step_q         <= '0;
      result_valid_q <= 1'b0;
    end else begin
      if (start) begin
        running_q <= 1'b1;
        step_q    <= StepWidth'(1);
      end else if (running_q && (step_q != StepWidth'(WaitStep) || rsqrt_out_valid)) begin
        step_q <= step_q + StepWidth'(1);
      end
      if (running_q && step_q == StepWidth'(LastStep)) begin
        running_q      <= 1'b0;
        result_valid_q <= 1'b1;
      end else if (result_take) begin
        result_valid_q <= 1'b0;
      end
    end
  end

  assign busy           = running_q || result_valid_q;
  assign rsqrt_in_valid = running_q && step_q == StepWidth'(NormStep + 1);
  assign gain_stage     = running_q && step_q == StepWidth'(WaitStep) && rsqrt_out_valid;

  // --------------------------------------------------------------------------
  // Norm and gains
  // --------------------------------------------------------------------------
  prb_meta_t                                             meta_q;
  logic        [NUM_LAYER-1:0]                           active;
  logic        [NUM_LAYER-1:0][              14:0]       column_max_q;
  wide_exp_t   [NUM_LAYER-1:0]                           column_exp_q;
  wide_float_t [NUM_LAYER-1:0]                           energy_float_q;
  wide_float_t [NUM_LAYER-1:0]                           power_float_q;
  logic        [NUM_LAYER-1:0][              31:0]       product_q;
  wide_exp_t   [NUM_LAYER-1:0]                           product_exp_q;
  logic        [NUM_LAYER-1:0][              15:0]       term_mant_q;
  wide_exp_t   [NUM_LAYER-1:0]                           term_exp_q;
  logic        [NUM_LAYER-1:0]                           term_valid_q;
  wide_exp_t                                             norm_exp_q;
  logic        [ TreeLevels:0][     NUM_LAYER-1:0][31:0] sum_q;
  ufloat_t                                               norm_q;
  ufloat_t     [NUM_LAYER-1:0]                           root_power_q;
  logic        [NUM_LAYER-1:0][              31:0]       gain_product_q;
  wide_exp_t   [NUM_LAYER-1:0]                           gain_product_exp_q;
  logic        [NUM_LAYER-1:0][              15:0]       gain_mant_q;
  wide_exp_t   [NUM_LAYER-1:0]                           gain_exp_q;
  logic        [NUM_LAYER-1:0][              31:0]       bound_q;
  logic        [          3:0]                           weight_exp_q;
  logic        [NUM_LAYER-1:0][GainShiftWidth-1:0]       out_shift_q;
  wide_exp_t   [NUM_LAYER-1:0]                           position_q;
  wide_exp_t   [NUM_LAYER-1:0]                           term_exp_masked;
  wide_exp_t                                             term_exp_max;
  wide_exp_t                                             position_max;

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
    assign active[l] = LayerCntWidth'(l) < meta_q.num_layers;
  end

  always_ff @(posedge clk) begin
    // Start: exponents, energy and powers as floats
    if (start) begin
      meta_q       <= start_meta;
      column_max_q <= start_max;
      for (int l = 0; l < NUM_LAYER; l++) begin
        column_exp_q[l] <= wide_exp_t'(signed'(start_exp[l])) -
            wide_exp_t'(signed'(start_exp_max)) + wide_exp_t'(start_shift[l]);
        energy_float_q[l] <= to_wide_float(32'(start_energy[l]), '0);
        power_float_q[l] <= '{
            exp: wide_exp_t'(job_power[start_meta.job][l].exp),
            mant: job_power[start_meta.job][l].mant
        };
        root_power_q[l] <= job_root_power[start_meta.job][l];
      end
    end

    if (running_q) begin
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

      // Weight exponent and output shifts
      if (step_q == StepWidth'(WaitStep + 4)) begin
        if (position_max == ExpFloor || position_max >= wide_exp_t'(14)) begin
          weight_exp_q <= '0;
        end else if (position_max <= -wide_exp_t'(1)) begin
          weight_exp_q <= 4'd15;
        end else begin
          weight_exp_q <= 4'(wide_exp_t'(14) - position_max);
        end
      end
      if (step_q == StepWidth'(LastStep)) begin
        for (int l = 0; l < NUM_LAYER; l++) begin
          wide_exp_t amount;
          amount = -(gain_exp_q[l] + wide_exp_t'(weight_exp_q));
          // A non-zero product is at least 2^15, so it saturates at every
          // shift up to zero and the shift is clamped there
          if (amount < wide_exp_t'(0)) begin
            out_shift_q[l] <= '0;
          end else if (amount > wide_exp_t'(47)) begin
            out_shift_q[l] <= GainShiftWidth'(47);
          end else begin
            out_shift_q[l] <= GainShiftWidth'(amount);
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

  assign result_valid = result_valid_q;
  assign result_meta  = meta_q;
  assign result_gain  = gain_mant_q;
  assign result_shift = out_shift_q;
  assign result_exp   = weight_exp_q;

endmodule
