// ============================================================================
// zm_inv_form.sv : scaled and loaded Gram rows in the slot format
// ============================================================================

module zm_inv_form
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  in_valid,
    input  logic        [   LayerWidth-1:0]       in_row,
    input  logic                                  in_parity,
    input  logic        [LayerCntWidth-1:0]       in_layers,
    input  logic signed [              7:0]       in_gram_exp,
    input  ufloat_t                               in_load,
    input  logic        [     MaxLayer-1:0][15:0] in_scale,
    input  cplx16_t     [    NUM_LAYER-1:0]       in_gram,
    output logic                                  param_valid,
    output logic signed [    NUM_LAYER-1:0][ 7:0] param_shift,
    output logic                                  out_valid,
    output logic        [   LayerWidth-1:0]       out_row,
    output logic                                  out_parity,
    output logic        [LayerCntWidth-1:0]       out_layers,
    output slot_t       [    NUM_LAYER-1:0]       out_slot
);

  localparam int unsigned Offset = 12;
  localparam int unsigned IndexWidth = $clog2(NUM_LAYER);

  typedef logic signed [11:0] exp_t;

  function automatic shift_t clamp_shift(exp_t value);
    if (value > exp_t'(40)) begin
      clamp_shift = shift_t'(40);
    end else if (value < exp_t'(-60)) begin
      clamp_shift = shift_t'(-60);
    end else begin
      clamp_shift = shift_t'(value);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Per-layer parameters, computed on row 0
  // --------------------------------------------------------------------------
  logic is_first;

  assign is_first = in_valid && (in_row == '0);

  logic        [              5:0] param_valid_q;
  logic                            param_parity_q[        6];
  logic        [             15:0] scale1_q      [NUM_LAYER];
  logic        [LayerCntWidth-1:0] layers1_q;
  logic signed [              7:0] gram_exp1_q;
  ufloat_t                         load1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      param_valid_q <= '0;
    end else begin
      param_valid_q <= {param_valid_q[4:0], is_first};
    end
  end

  always_ff @(posedge clk) begin
    param_parity_q[0] <= in_parity;
    for (int s = 1; s < 6; s++) begin
      param_parity_q[s] <= param_parity_q[s-1];
    end
  end

  // Step 1: active layers and scale clamp
  always_ff @(posedge clk) begin
    if (is_first) begin
      for (int q = 0; q < NUM_LAYER; q++) begin
        if (LayerCntWidth'(q) >= in_layers) begin
          scale1_q[q] <= '0;
        end else if (in_scale[q] > 16'h8000) begin
          scale1_q[q] <= 16'h8000;
        end else begin
          scale1_q[q] <= in_scale[q];
        end
      end
      layers1_q   <= in_layers;
      gram_exp1_q <= in_gram_exp;
      load1_q     <= in_load;
    end
  end

  // Step 2: leading ones
  logic        [ 3:0] scale_lead2_q[NUM_LAYER];
  logic        [15:0] scale2_q     [NUM_LAYER];
  logic        [ 3:0] load_msb2_q;
  logic               load_zero2_q;
  logic signed [ 7:0] gram_exp2_q;
  ufloat_t            load2_q;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      scale2_q[q]      <= scale1_q[q];
      scale_lead2_q[q] <= 4'(15 - msb_index(WideWidth'(scale1_q[q])));
    end
    load_msb2_q  <= 4'(msb_index(WideWidth'(load1_q.mant)));
    load_zero2_q <= (load1_q.mant == '0);
    gram_exp2_q  <= gram_exp1_q;
    load2_q      <= load1_q;
  end

  // Step 3: normalized scales and bound exponents
  logic    [15:0] scale_mant3_q [NUM_LAYER];
  logic    [ 3:0] scale_lead3_q [NUM_LAYER];
  logic           scale_zero3_q [NUM_LAYER];
  exp_t           bound_base3_q [NUM_LAYER];
  exp_t           load_bound3_q;
  logic           load_zero3_q;
  ufloat_t        load3_q;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      scale_mant3_q[q] <= scale2_q[q] << scale_lead2_q[q];
      scale_lead3_q[q] <= scale_lead2_q[q];
      scale_zero3_q[q] <= (scale2_q[q] == '0);
      bound_base3_q[q] <= exp_t'(gram_exp2_q) - exp_t'({scale_lead2_q[q], 1'b0});
    end
    load_bound3_q <= exp_t'(load_msb2_q) + exp_t'(load2_q.exp) - exp_t'(14);
    load_zero3_q  <= load_zero2_q;
    load3_q       <= load2_q;
  end

  // Step 4: bound of s_q^2 G_qq
  exp_t           bound4_q      [NUM_LAYER];
  logic    [15:0] scale_mant4_q [NUM_LAYER];
  logic    [ 3:0] scale_lead4_q [NUM_LAYER];
  logic           scale_zero4_q [NUM_LAYER];
  exp_t           load_bound4_q;
  logic           load_zero4_q;
  ufloat_t        load4_q;

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      if (scale_mant3_q[q] == 16'h8000) begin
        bound4_q[q] <= bound_base3_q[q];
      end else if (scale_mant3_q[q] < 16'd46341) begin
        bound4_q[q] <= bound_base3_q[q] + exp_t'(1);
      end else begin
        bound4_q[q] <= bound_base3_q[q] + exp_t'(2);
      end
      scale_mant4_q[q] <= scale_mant3_q[q];
      scale_lead4_q[q] <= scale_lead3_q[q];
      scale_zero4_q[q] <= scale_zero3_q[q];
    end
    load_bound4_q <= load_bound3_q;
    load_zero4_q  <= load_zero3_q;
    load4_q       <= load3_q;
  end

  // Step 5: layer shift f_q = ceil(max(bound) / 2)
  exp_t layer_shift5[NUM_LAYER];

  always_comb begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      exp_t top;
      top = load_bound4_q;
      if (!scale_zero4_q[q] && (load_zero4_q || (bound4_q[q] > load_bound4_q))) begin
        top = bound4_q[q];
      end
      if (scale_zero4_q[q] && load_zero4_q) begin
        layer_shift5[q] = '0;
      end else begin
        layer_shift5[q] = (top + exp_t'(1)) >>> 1;
      end
    end
  end

  // Parameter banks, one per matrix parity
  logic        [             15:0] bank_scale_q [        2] [NUM_LAYER];
  exp_t                            bank_total_q [        2] [NUM_LAYER];
  logic signed [             31:0] bank_load_q  [        2] [NUM_LAYER];
  logic        [LayerCntWidth-1:0] bank_layers_q[        2];
  logic signed [              7:0] bank_exp_q   [        2];
  shift_t                          load_shift5_q[NUM_LAYER];
  logic        [             15:0] load_mant5_q;

  always_ff @(posedge clk) begin
    if (param_valid_q[3]) begin
      for (int q = 0; q < NUM_LAYER; q++) begin
        bank_scale_q[param_parity_q[3]][q] <= scale_mant4_q[q];
        bank_total_q[param_parity_q[3]][q] <= exp_t'(scale_lead4_q[q]) + layer_shift5[q];
        load_shift5_q[q] <= clamp_shift(exp_t'(load4_q.exp) + exp_t'(1) - (layer_shift5[q] <<< 1));
        param_shift[q] <= 8'(layer_shift5[q]);
      end
      load_mant5_q <= load4_q.mant;
      bank_layers_q[param_parity_q[3]] <= layers1_q;
      bank_exp_q[param_parity_q[3]]    <= gram_exp2_q;
    end
  end

  assign param_valid = param_valid_q[4];

  // Step 6 and 7: load term on the diagonal
  logic signed [WideWidth:0] load_half6_q[NUM_LAYER];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      load_half6_q[q] <= scale_step(wide_t'({1'b0, load_mant5_q}), load_shift5_q[q]);
    end
  end

  always_ff @(posedge clk) begin
    if (param_valid_q[5]) begin
      for (int q = 0; q < NUM_LAYER; q++) begin
        bank_load_q[param_parity_q[5]][q] <= round_sat32(load_half6_q[q]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row path
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [LayerWidth-1:0] row;
    logic                  parity;
  } row_info_t;

  logic      [Offset-1:1]                valid_q;
  row_info_t                             info_q  [1:Offset-1];
  cplx16_t   [       8:1][NUM_LAYER-1:0] gram_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Offset-2:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    info_q[1] <= '{row: in_row, parity: in_parity};
    gram_q[1] <= in_gram;
    for (int s = 2; s < Offset; s++) begin
      info_q[s] <= info_q[s-1];
    end
    for (int s = 2; s <= 8; s++) begin
      gram_q[s] <= gram_q[s-1];
    end
  end

  // Offset 7 and 8: n_pq = m_p m_q 2^-16
  row_info_t row6;
  logic [31:0] pair7_q[NUM_LAYER];
  logic [15:0] pair8_q[NUM_LAYER];

  assign row6 = info_q[6];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      pair7_q[q] <= bank_scale_q[row6.parity][row6.row[IndexWidth-1:0]] * bank_scale_q[row6.parity][q];
      pair8_q[q] <= 16'((33'(pair7_q[q]) + 33'h8000) >> 16);
    end
  end

  // Offset 9: g_pq n_pq and the alignment shift of each entry
  row_info_t          row8;
  logic signed [32:0] product9_q[NUM_LAYER] [2];
  shift_t             align9_q  [NUM_LAYER];

  assign row8 = info_q[8];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      product9_q[q][0] <= gram_q[8][q].re * $signed({1'b0, pair8_q[q]});
      if (LayerWidth'(q) == row8.row) begin
        product9_q[q][1] <= '0;
      end else begin
        product9_q[q][1] <= gram_q[8][q].im * $signed({1'b0, pair8_q[q]});
      end
      align9_q[q] <= clamp_shift(
          exp_t'(bank_exp_q[row8.parity]) - exp_t'(13)
                                 - bank_total_q[row8.parity][row8.row[IndexWidth-1:0]]
                                 - bank_total_q[row8.parity][q]
      );
    end
  end

  // Offset 10 and 11: scale to Q16.16
  logic signed [WideWidth:0] half10_q [NUM_LAYER][2];
  logic signed [       31:0] value11_q[NUM_LAYER][2];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      half10_q[q][0] <= scale_step(wide_t'(product9_q[q][0]), align9_q[q]);
      half10_q[q][1] <= scale_step(wide_t'(product9_q[q][1]), align9_q[q]);
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      value11_q[q][0] <= round_sat32(half10_q[q][0]);
      value11_q[q][1] <= round_sat32(half10_q[q][1]);
    end
  end

  // Offset 12: diagonal load, inactive layers become 0.5 on the diagonal
  row_info_t row11;
  logic      active11;

  assign row11    = info_q[Offset-1];
  assign active11 = (LayerCntWidth'(row11.row) < bank_layers_q[row11.parity]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_q[Offset-1];
    end
  end

  always_ff @(posedge clk) begin
    out_row    <= row11.row;
    out_parity <= row11.parity;
    out_layers <= bank_layers_q[row11.parity];
    for (int q = 0; q < NUM_LAYER; q++) begin
      out_slot[q] <= '0;
      if (!active11) begin
        if (LayerWidth'(q) == row11.row) begin
          out_slot[q].re <= SlotWidth'(32'sd1 <<< (SlotFrac - 1));
        end
      end else if (LayerWidth'(q) == row11.row) begin
        out_slot[q].re <= sat32(wide_t'(value11_q[q][0]) + wide_t'(bank_load_q[row11.parity][q]));
      end else if (LayerWidth'(q) > row11.row) begin
        out_slot[q].re <= value11_q[q][0];
        out_slot[q].im <= value11_q[q][1];
      end
    end
  end

endmodule
