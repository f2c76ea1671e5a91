// ============================================================================
// zm_inv_ldl_stage.sv : one pivot step of the LDL^H row array
// ============================================================================

module zm_inv_ldl_stage
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16,
    parameter int unsigned STAGE     = 0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic  [             15:0] pivot_min,
    input  logic                      in_valid,
    input  logic  [   LayerWidth-1:0] in_row,
    input  logic                      in_parity,
    input  logic                      in_singular,
    input  logic  [LayerCntWidth-1:0] in_layers,
    input  slot_t [    NUM_LAYER-1:0] in_slot,
    output logic                      out_valid,
    output logic  [   LayerWidth-1:0] out_row,
    output logic                      out_parity,
    output logic                      out_singular,
    output logic  [LayerCntWidth-1:0] out_layers,
    output slot_t [    NUM_LAYER-1:0] out_slot
);

  localparam int unsigned Wait = RecipLatency + 2;
  localparam logic signed [15:0] UnitMant = 16'sh4000;
  localparam logic [NUM_LAYER-1:0] LeftLanes = NUM_LAYER'((64'd1 << (STAGE + 1)) - 64'd1);
  localparam logic [MaxLayer-1:0] LeftRows = MaxLayer'((64'd1 << (STAGE + 1)) - 64'd1);
  localparam int unsigned Steps = 9;

  typedef struct packed {
    logic [LayerWidth-1:0]    row;
    logic                     parity;
    logic                     singular;
    logic [LayerCntWidth-1:0] layers;
  } row_info_t;

  // --------------------------------------------------------------------------
  // Pivot clamp at the input
  // --------------------------------------------------------------------------
  logic                        is_pivot;
  logic signed [SlotWidth-1:0] floor_value;
  logic signed [SlotWidth-1:0] pivot_value;
  logic                        clamped;
  slot_t       [NUM_LAYER-1:0] entry_slot;
  row_info_t                   entry_info;

  assign is_pivot    = in_valid && (in_row == LayerWidth'(STAGE));
  assign floor_value = (pivot_min == '0) ? 32'sd1 : SlotWidth'({16'h0, pivot_min});
  assign clamped     = (in_slot[STAGE].re < floor_value);
  assign pivot_value = clamped ? floor_value : in_slot[STAGE].re;

  always_comb begin
    entry_slot = in_slot;
    entry_info = '{row: in_row, parity: in_parity, singular: in_singular, layers: in_layers};
    if (in_row == LayerWidth'(STAGE)) begin
      entry_slot[STAGE].re = pivot_value;
      entry_slot[STAGE].im = '0;
      entry_info.singular  = in_singular || clamped;
    end
  end

  // --------------------------------------------------------------------------
  // Pivot banks, one per matrix parity
  // --------------------------------------------------------------------------
  slot_t       [NUM_LAYER-1:0] pivot_vec_q     [        2];
  cplx16_t     [NUM_LAYER-1:0] pivot_mant_q    [        2];
  logic        [          5:0] pivot_shift_q   [        2];
  logic        [         15:0] recip_mant_q    [        2];
  logic signed [          7:0] recip_exp_q     [        2];

  // Lane STAGE carries 1.0 as 2^14 with its own shift, so that the same
  // product gives the new W entry without widening the pivot exponent
  slot_t       [NUM_LAYER-1:0] pivot1_q;
  logic        [          5:0] lane_bits1_q    [NUM_LAYER];
  logic                        pivot1_valid_q;
  logic                        pivot1_parity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pivot1_valid_q <= 1'b0;
    end else begin
      pivot1_valid_q <= is_pivot;
    end
  end

  logic [5:0] lane_bits[NUM_LAYER];

  always_comb begin
    for (int j = 0; j < NUM_LAYER; j++) begin
      lane_bits[j] = signed_bits(wide_t'(in_slot[j].re));
      if (signed_bits(wide_t'(in_slot[j].im)) > lane_bits[j]) begin
        lane_bits[j] = signed_bits(wide_t'(in_slot[j].im));
      end
      if (j == STAGE) begin
        lane_bits[j] = 6'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (is_pivot) begin
      pivot1_parity_q        <= in_parity;
      lane_bits1_q           <= lane_bits;
      pivot1_q               <= in_slot;
      pivot1_q[STAGE]        <= '0;
      pivot_vec_q[in_parity] <= in_slot;
    end
  end

  // Row exponent of the pivot vector
  logic                  pivot2_valid_q;
  logic                  pivot2_parity_q;
  slot_t [NUM_LAYER-1:0] pivot2_q;
  logic  [          5:0] pivot2_shift_q;
  logic  [          5:0] widest;

  always_comb begin
    widest = '0;
    for (int j = 0; j < NUM_LAYER; j++) begin
      if (lane_bits1_q[j] > widest) begin
        widest = lane_bits1_q[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pivot2_valid_q <= 1'b0;
    end else begin
      pivot2_valid_q <= pivot1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    pivot2_parity_q <= pivot1_parity_q;
    pivot2_q        <= pivot1_q;
    pivot2_shift_q  <= (widest > 6'd16) ? widest - 6'd16 : 6'd0;
  end

  // Pivot mantissas
  logic                      pivot3_valid_q;
  logic                      pivot3_parity_q;
  logic        [        5:0] pivot3_shift_q;
  logic signed [WideWidth:0] pivot3_half_q   [NUM_LAYER][2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pivot3_valid_q <= 1'b0;
    end else begin
      pivot3_valid_q <= pivot2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    pivot3_parity_q <= pivot2_parity_q;
    pivot3_shift_q  <= pivot2_shift_q;
    for (int j = 0; j < NUM_LAYER; j++) begin
      pivot3_half_q[j][0] <= scale_step(wide_t'(pivot2_q[j].re), -shift_t'(pivot2_shift_q));
      pivot3_half_q[j][1] <= scale_step(wide_t'(pivot2_q[j].im), -shift_t'(pivot2_shift_q));
    end
  end

  always_ff @(posedge clk) begin
    if (pivot3_valid_q) begin
      pivot_shift_q[pivot3_parity_q] <= pivot3_shift_q;
      for (int j = 0; j < NUM_LAYER; j++) begin
        if (j == STAGE) begin
          pivot_mant_q[pivot3_parity_q][j].re <= UnitMant;
          pivot_mant_q[pivot3_parity_q][j].im <= '0;
        end else begin
          pivot_mant_q[pivot3_parity_q][j].re <= round_sat16(pivot3_half_q[j][0]);
          pivot_mant_q[pivot3_parity_q][j].im <= round_sat16(pivot3_half_q[j][1]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reciprocal of the pivot
  // --------------------------------------------------------------------------
  logic    pivot_float_valid;
  logic    pivot_float_parity;
  ufloat_t pivot_float;
  logic    recip_valid;
  logic    recip_parity;
  ufloat_t recip_value;
  logic    recip_zero;

  zm_inv_ufloat #(
      .FRAC     (SlotFrac),
      .TAG_WIDTH(1)
  ) u_pivot_float (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (is_pivot),
      .in_tag   (in_parity),
      .in_value (pivot_value),
      .out_valid(pivot_float_valid),
      .out_tag  (pivot_float_parity),
      .out_value(pivot_float)
  );

  zm_recip #(
      .TAG_WIDTH(1)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pivot_float_valid),
      .in_tag   (pivot_float_parity),
      .in_value (pivot_float),
      .out_valid(recip_valid),
      .out_tag  (recip_parity),
      .out_value(recip_value),
      .out_zero (recip_zero)
  );

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      recip_mant_q[recip_parity] <= recip_value.mant;
      recip_exp_q[recip_parity]  <= recip_value.exp;
    end
  end

  // --------------------------------------------------------------------------
  // Row delay while the reciprocal is computed
  // --------------------------------------------------------------------------
  localparam int unsigned Depth = Wait + Steps;

  // The row delay is packed so that synthesis keeps it as flops. As an
  // unpacked array it is inferred as a memory above the flow's size limit.
  logic      [Depth-1:0]                valid_q;
  row_info_t                            info_q  [Depth];
  slot_t     [Depth-1:0][NUM_LAYER-1:0] slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    info_q[0] <= entry_info;
    slot_q[0] <= entry_slot;
    for (int s = 1; s < Depth; s++) begin
      info_q[s] <= info_q[s-1];
      slot_q[s] <= slot_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Multiplier m = conj(a_ki) / d_k of the row
  // --------------------------------------------------------------------------
  localparam int unsigned R0 = Wait - 1;

  logic                   parity0;
  logic  [LayerWidth-1:0] row_index0;
  slot_t                  coupling0;
  logic  [           5:0] coupling_bits0;
  logic  [           5:0] bits_re0;
  logic  [           5:0] bits_im0;

  assign parity0    = info_q[R0].parity;
  assign row_index0 = info_q[R0].row;
  assign coupling0  = pivot_vec_q[parity0][row_index0];
  assign bits_re0  = signed_bits(wide_t'(coupling0.re));
  assign bits_im0  = signed_bits(wide_t'(coupling0.im));
  assign coupling_bits0 = (bits_re0 > bits_im0) ? bits_re0 : bits_im0;

  // Step 1: coupling exponent
  slot_t  coupling1_q;
  shift_t coupling_exp1_q;

  always_ff @(posedge clk) begin
    coupling1_q     <= coupling0;
    coupling_exp1_q <= shift_t'(coupling_bits0) - shift_t'(16);
  end

  // Step 2: coupling mantissa shift
  logic signed [WideWidth:0] coupling_half2_q[2];
  shift_t                    coupling_exp2_q;

  always_ff @(posedge clk) begin
    coupling_half2_q[0] <= scale_step(wide_t'(coupling1_q.re), -coupling_exp1_q);
    coupling_half2_q[1] <= scale_step(wide_t'(coupling1_q.im), -coupling_exp1_q);
    coupling_exp2_q     <= coupling_exp1_q;
  end

  // Step 3: coupling mantissa
  logic signed [15:0] coupling_mant3_q[2];
  shift_t             coupling_exp3_q;

  always_ff @(posedge clk) begin
    coupling_mant3_q[0] <= round_sat16(coupling_half2_q[0]);
    coupling_mant3_q[1] <= round_sat16(coupling_half2_q[1]);
    coupling_exp3_q     <= coupling_exp2_q;
  end

  // Step 4: product with the reciprocal mantissa
  logic               parity4;
  logic signed [32:0] scaled4_q         [2];
  shift_t             multiplier_exp4_q;

  assign parity4 = info_q[R0+3].parity;

  always_ff @(posedge clk) begin
    scaled4_q[0]      <= coupling_mant3_q[0] * $signed({1'b0, recip_mant_q[parity4]});
    scaled4_q[1]      <= coupling_mant3_q[1] * $signed({1'b0, recip_mant_q[parity4]});
    multiplier_exp4_q <= coupling_exp3_q + shift_t'(recip_exp_q[parity4]);
  end

  // Step 5: multiplier mantissa, the conjugate is taken here
  cplx16_t multiplier5_q;
  shift_t  multiplier_exp5_q;

  always_ff @(posedge clk) begin
    multiplier5_q.re  <= round_sat16(scale_step(wide_t'(scaled4_q[0]), -shift_t'(16)));
    multiplier5_q.im  <= round_sat16(scale_step(-wide_t'(scaled4_q[1]), -shift_t'(16)));
    multiplier_exp5_q <= multiplier_exp4_q;
  end

  // --------------------------------------------------------------------------
  // Row update a_ij -= m p_kj
  // --------------------------------------------------------------------------
  logic parity5;

  assign parity5 = info_q[R0+5].parity;

  // Steps 6 and 7: exponents of the products
  shift_t product_exp6_q;
  shift_t unit_exp6_q;
  shift_t product_exp7_q;
  shift_t unit_exp7_q;

  always_ff @(posedge clk) begin
    product_exp6_q <= multiplier_exp5_q + shift_t'(pivot_shift_q[parity5]) - shift_t'(15);
    unit_exp6_q    <= multiplier_exp5_q - shift_t'(13);
    product_exp7_q <= product_exp6_q;
    unit_exp7_q    <= unit_exp6_q;
  end

  // Steps 6 to 9: products, sums, alignment and rounding in each lane. The
  // lanes are modules of their own so that synthesis maps one lane and
  // reuses it for every lane of every stage.
  slot_t [NUM_LAYER-1:0] delta9;

  for (genvar j = 0; j < NUM_LAYER; j++) begin : g_lane
    shift_t exponent7;

    assign exponent7 = (j == STAGE) ? unit_exp7_q : product_exp7_q;

    zm_inv_ldl_lane u_lane (
        .clk       (clk),
        .multiplier(multiplier5_q),
        .pivot     (pivot_mant_q[parity5][j]),
        .exponent  (exponent7),
        .delta     (delta9[j])
    );
  end

  // Step 10: subtract in lanes left of the pivot and from the diagonal on
  row_info_t                 row9;
  slot_t     [NUM_LAYER-1:0] slot9;
  logic                      update9;

  assign row9    = info_q[Depth-1];
  assign slot9   = slot_q[Depth-1];
  assign update9 = !LeftRows[row9.row];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_q[Depth-1];
    end
  end

  always_ff @(posedge clk) begin
    out_row      <= row9.row;
    out_parity   <= row9.parity;
    out_singular <= row9.singular;
    out_layers   <= row9.layers;
    for (int j = 0; j < NUM_LAYER; j++) begin
      if (update9 && (LeftLanes[j] || (LayerWidth'(j) >= row9.row))) begin
        out_slot[j].re <= sat32(wide_t'(slot9[j].re) - wide_t'(delta9[j].re));
        out_slot[j].im <= sat32(wide_t'(slot9[j].im) - wide_t'(delta9[j].im));
      end else begin
        out_slot[j] <= slot9[j];
      end
    end
  end

endmodule
