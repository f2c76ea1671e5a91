// ============================================================================
// zm_inv_yscale.sv : rows of Y = D^-1/2 W with a row exponent
// ============================================================================

module zm_inv_yscale
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic        [   LayerWidth-1:0] in_row,
    input  logic                            in_singular,
    input  logic        [LayerCntWidth-1:0] in_layers,
    input  slot_t       [    NUM_LAYER-1:0] in_slot,
    output logic                            out_valid,
    output logic        [   LayerWidth-1:0] out_row,
    output logic                            out_singular,
    output logic        [LayerCntWidth-1:0] out_layers,
    output logic signed [              7:0] out_exp,
    output cplx16_t     [    NUM_LAYER-1:0] out_y
);

  typedef struct packed {
    logic [LayerWidth-1:0]    row;
    logic                     singular;
    logic [LayerCntWidth-1:0] layers;
    logic [5:0]               shift;
    cplx16_t [NUM_LAYER-1:0]  mant;
  } row_tag_t;

  // --------------------------------------------------------------------------
  // W row with the unit diagonal, and its row exponent
  // --------------------------------------------------------------------------
  slot_t [NUM_LAYER-1:0] vector;
  logic  [          5:0] lane_bits[NUM_LAYER];

  always_comb begin
    for (int j = 0; j < NUM_LAYER; j++) begin
      vector[j] = '0;
      if (LayerWidth'(j) < in_row) begin
        vector[j] = in_slot[j];
      end else if (LayerWidth'(j) == in_row) begin
        vector[j].re = SlotWidth'(32'sd1 <<< SlotFrac);
      end
      lane_bits[j] = signed_bits(wide_t'(vector[j].re));
      if (signed_bits(wide_t'(vector[j].im)) > lane_bits[j]) begin
        lane_bits[j] = signed_bits(wide_t'(vector[j].im));
      end
    end
  end

  logic                      valid1_q;
  logic  [   LayerWidth-1:0] row1_q;
  logic                      singular1_q;
  logic  [LayerCntWidth-1:0] layers1_q;
  slot_t [    NUM_LAYER-1:0] vector1_q;
  logic  [              5:0] lane_bits1_q[NUM_LAYER];
  logic  [              5:0] widest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    row1_q       <= in_row;
    singular1_q  <= in_singular;
    layers1_q    <= in_layers;
    vector1_q    <= vector;
    lane_bits1_q <= lane_bits;
  end

  always_comb begin
    widest = '0;
    for (int j = 0; j < NUM_LAYER; j++) begin
      if (lane_bits1_q[j] > widest) begin
        widest = lane_bits1_q[j];
      end
    end
  end

  logic                      valid2_q;
  row_tag_t                  info2_q;
  logic signed [WideWidth:0] half2_q  [NUM_LAYER][2];
  logic        [        5:0] shift;

  assign shift = (widest > 6'd16) ? widest - 6'd16 : 6'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk) begin
    info2_q.row      <= row1_q;
    info2_q.singular <= singular1_q;
    info2_q.layers   <= layers1_q;
    info2_q.shift    <= shift;
    info2_q.mant     <= '0;
    for (int j = 0; j < NUM_LAYER; j++) begin
      half2_q[j][0] <= scale_step(wide_t'(vector1_q[j].re), -shift_t'(shift));
      half2_q[j][1] <= scale_step(wide_t'(vector1_q[j].im), -shift_t'(shift));
    end
  end

  logic     valid3_q;
  row_tag_t info3_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk) begin
    info3_q <= info2_q;
    for (int j = 0; j < NUM_LAYER; j++) begin
      info3_q.mant[j].re <= round_sat16(half2_q[j][0]);
      info3_q.mant[j].im <= round_sat16(half2_q[j][1]);
    end
  end

  // --------------------------------------------------------------------------
  // 1/sqrt(d_k), the row rides in the tag
  // --------------------------------------------------------------------------
  logic     pivot_float_valid;
  ufloat_t  pivot_float;
  logic     rsqrt_in_valid;
  logic     rsqrt_valid;
  row_tag_t rsqrt_tag;
  ufloat_t  rsqrt_value;
  logic     rsqrt_zero;

  zm_inv_ufloat #(
      .FRAC     (SlotFrac),
      .TAG_WIDTH(1)
  ) u_pivot_float (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_tag   (1'b0),
      .in_value (in_slot[in_row].re),
      .out_valid(pivot_float_valid),
      .out_tag  (),
      .out_value(pivot_float)
  );

  assign rsqrt_in_valid = pivot_float_valid && valid3_q;

  zm_rsqrt #(
      .TAG_WIDTH($bits(row_tag_t))
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsqrt_in_valid),
      .in_tag   (info3_q),
      .in_value (pivot_float),
      .out_valid(rsqrt_valid),
      .out_tag  (rsqrt_tag),
      .out_value(rsqrt_value),
      .out_zero (rsqrt_zero)
  );

  // --------------------------------------------------------------------------
  // y_kj = w_kj rs_k
  // --------------------------------------------------------------------------
  logic                            valid4_q;
  logic        [   LayerWidth-1:0] row4_q;
  logic                            singular4_q;
  logic        [LayerCntWidth-1:0] layers4_q;
  logic signed [              7:0] exp4_q;
  logic signed [             32:0] product4_q  [NUM_LAYER][2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= rsqrt_valid;
    end
  end

  always_ff @(posedge clk) begin
    row4_q      <= rsqrt_tag.row;
    singular4_q <= rsqrt_tag.singular;
    layers4_q   <= rsqrt_tag.layers;
    exp4_q      <= 8'(rsqrt_tag.shift) + rsqrt_value.exp;
    for (int j = 0; j < NUM_LAYER; j++) begin
      product4_q[j][0] <= rsqrt_tag.mant[j].re * $signed({1'b0, rsqrt_value.mant});
      product4_q[j][1] <= rsqrt_tag.mant[j].im * $signed({1'b0, rsqrt_value.mant});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid4_q;
    end
  end

  always_ff @(posedge clk) begin
    out_row      <= row4_q;
    out_singular <= singular4_q;
    out_layers   <= layers4_q;
    out_exp      <= exp4_q;
    for (int j = 0; j < NUM_LAYER; j++) begin
      out_y[j].re <= round_sat16(scale_step(wide_t'(product4_q[j][0]), -shift_t'(16)));
      out_y[j].im <= round_sat16(scale_step(wide_t'(product4_q[j][1]), -shift_t'(16)));
    end
  end

endmodule
