// ============================================================================
// zm_inv_xformat.sv : X rows with per-layer exponents
// ============================================================================

module zm_inv_xformat
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  logic        [   LayerWidth-1:0]      in_row,
    input  slot_t       [    NUM_LAYER-1:0]      in_data,
    input  logic signed [              7:0]      matrix_exp,
    input  logic        [LayerCntWidth-1:0]      matrix_layers,
    input  logic signed [    NUM_LAYER-1:0][7:0] matrix_shift,
    output logic                                 first,
    output logic                                 out_valid,
    output logic        [   LayerWidth-1:0]      out_row,
    output cplx16_t     [    NUM_LAYER-1:0]      out_x,
    output logic signed [              7:0]      out_exp,
    output ufloat_t                              out_diag,
    output logic signed [              5:0]      out_norm,
    output logic signed [    NUM_LAYER-1:0][5:0] out_norm_all
);

  typedef logic signed [5:0] norm_t;

  localparam int unsigned IndexWidth = $clog2(NUM_LAYER);

  assign first = in_valid && (in_row == LayerWidth'(NUM_LAYER - 1));

  // --------------------------------------------------------------------------
  // Per-matrix values, held from the first row
  // --------------------------------------------------------------------------
  logic signed [              7:0]      exp_q;
  logic        [LayerCntWidth-1:0]      layers_q;
  logic signed [    NUM_LAYER-1:0][7:0] shift_q;

  always_ff @(posedge clk) begin
    if (first) begin
      exp_q    <= matrix_exp;
      layers_q <= matrix_layers;
      shift_q  <= matrix_shift;
    end
  end

  // --------------------------------------------------------------------------
  // Step 1: diagonal exponent v_p = floor((msb(C_pp) - 24) / 2)
  // --------------------------------------------------------------------------
  logic signed [          31:0] diag_value;
  logic                         diag_zero;
  norm_t                        norm;
  logic                         valid1_q;
  logic        [LayerWidth-1:0] row1_q;
  slot_t       [ NUM_LAYER-1:0] data1_q;
  norm_t                        norm1_q;
  logic                         zero1_q;
  norm_t                        norm_q     [NUM_LAYER];

  assign diag_value = in_data[in_row].re;
  assign diag_zero = (diag_value <= 0);
  assign norm = diag_zero ? norm_t'(0) : norm_t'((signed'({1'b0, msb_index(
      WideWidth'(diag_value)
  )}) - 7'sd24) >>> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    row1_q  <= in_row;
    data1_q <= in_data;
    norm1_q <= norm;
    zero1_q <= diag_zero;
    if (in_valid) begin
      norm_q[in_row[IndexWidth-1:0]] <= norm;
    end
  end

  // --------------------------------------------------------------------------
  // Step 2: x_pq = C_pq 2^-(11 + v_p + v_q)
  // --------------------------------------------------------------------------
  logic                         valid2_q;
  logic        [LayerWidth-1:0] row2_q;
  norm_t                        norm2_q;
  logic                         zero2_q;
  logic signed [   WideWidth:0] half2_q  [NUM_LAYER][2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk) begin
    row2_q  <= row1_q;
    norm2_q <= norm1_q;
    zero2_q <= zero1_q;
    for (int q = 0; q < NUM_LAYER; q++) begin
      shift_t align;
      align = -(shift_t'(11) + shift_t'(norm1_q) + shift_t'(norm_q[q]));
      half2_q[q][0] <= scale_step(wide_t'(data1_q[q].re), align);
      half2_q[q][1] <= scale_step(wide_t'(data1_q[q].im), align);
    end
  end

  // --------------------------------------------------------------------------
  // Step 3: round, mask and the layer exponent e_p = v_p - f_p + ey_max
  // --------------------------------------------------------------------------
  cplx16_t     [NUM_LAYER-1:0] x_row;
  logic                        active;
  logic signed [          7:0] row_exp;

  assign active  = (LayerCntWidth'(row2_q) < layers_q);
  assign row_exp = 8'(norm2_q) - $signed(shift_q[row2_q]) + exp_q;

  always_comb begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      x_row[q] = '0;
      if (active && (LayerWidth'(q) >= row2_q) && (LayerCntWidth'(q) < layers_q)) begin
        x_row[q].re = round_sat16(half2_q[q][0]);
        x_row[q].im = (LayerWidth'(q) == row2_q) ? '0 : round_sat16(half2_q[q][1]);
      end
    end
    if (zero2_q) begin
      x_row[row2_q] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid2_q;
    end
  end

  always_ff @(posedge clk) begin
    out_row  <= row2_q;
    out_x    <= x_row;
    out_norm <= norm2_q;
    out_exp  <= active ? row_exp : '0;
    out_diag <= '0;
    if (x_row[row2_q].re[14]) begin
      out_diag.mant <= {x_row[row2_q].re[14:0], 1'b0};
      out_diag.exp  <= (row_exp <<< 1) - 8'sd1;
    end else if (x_row[row2_q].re != '0) begin
      out_diag.mant <= {x_row[row2_q].re[13:0], 2'b0};
      out_diag.exp  <= (row_exp <<< 1) - 8'sd2;
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      out_norm_all[q] = norm_q[q];
    end
  end

endmodule
