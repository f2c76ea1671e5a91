// ============================================================================
// zm_dfe_resid.sv : feedback residual, layer scale and soft sum
// ============================================================================

module zm_dfe_resid
  import zm_pkg::*;
  import zm_dfe_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                                  first_op,
    input mf_word_t                              first_mf,
    input soft_word_t                            first_soft,
    input logic        [    NUM_LAYER-1:0][15:0] first_scale,
    input logic signed [              7:0]       first_gram_exp,
    input logic        [LayerCntWidth-1:0]       first_layers,

    input logic               sum_valid,
    input logic signed [31:0] sum_re   [NUM_LAYER],
    input logic signed [31:0] sum_im   [NUM_LAYER],
    input logic        [ 4:0] sum_shift[NUM_LAYER],

    output logic                    second_valid,
    output cplx16_t [NUM_LAYER-1:0] second_vector,
    output exp_t                    second_exp,

    input logic                    out_valid,
    input cplx16_t [NUM_LAYER-1:0] out_sample,
    input ufloat_t [NUM_LAYER-1:0] out_weight,
    input logic                    out_last,

    output logic                    row_valid,
    output cplx16_t [NUM_LAYER-1:0] row_sample,
    output ufloat_t [NUM_LAYER-1:0] row_weight,
    output logic                    row_last
);

  localparam int unsigned FrontDepth = 16;
  localparam int unsigned SoftDepth = 32;
  localparam int unsigned Stages = 8;

  typedef struct packed {
    logic signed [7:0]          gram_exp;
    logic [LayerCntWidth-1:0]   layers;
    logic [NUM_LAYER-1:0][15:0] scale;
    mf_word_t                   mf;
  } front_t;

  function automatic logic signed [15:0] sat16(logic signed [39:0] value);
    if (value > 40'sd32767) sat16 = 16'sh7fff;
    else if (value < -40'sd32768) sat16 = -16'sh8000;
    else sat16 = 16'(value);
  endfunction

  // Shift to one bit below the result, then round
  function automatic logic signed [32:0] round_shift(logic signed [32:0] value, logic [4:0] shift);
    logic signed [32:0] part;
    if (shift == '0) begin
      round_shift = value;
    end else begin
      part        = value >>> (shift - 5'd1);
      round_shift = (part + 33'sd1) >>> 1;
    end
  endfunction

  function automatic logic [5:0] signed_bits(logic signed [32:0] value);
    logic [32:0] folded;
    folded      = value[32] ? ~value : value;
    signed_bits = 6'd1;
    for (int i = 0; i < 33; i++) begin
      if (folded[i]) begin
        signed_bits = 6'(i + 2);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Operands held from the first operation
  // --------------------------------------------------------------------------
  front_t                             front_in;
  front_t                             front;
  logic                               front_pop;
  logic                               soft_pop;
  logic    [$clog2(FrontDepth+1)-1:0] unused_front_count;
  logic    [ $clog2(SoftDepth+1)-1:0] unused_soft_count;
  cplx16_t [           NUM_LAYER-1:0] soft_head;
  cplx16_t [           NUM_LAYER-1:0] soft_in;
  logic                               unused_front_ready;
  logic                               unused_front_valid;
  logic                               unused_soft_ready;
  logic                               unused_soft_valid;

  always_comb begin
    front_in = '0;
    front_in.gram_exp = first_gram_exp;
    front_in.layers   = (first_layers == '0) ? LayerCntWidth'(1) :
        ((32'(first_layers) > NUM_LAYER) ? LayerCntWidth'(NUM_LAYER) : first_layers);
    front_in.scale = first_scale;
    front_in.mf = first_mf;
    for (int p = 0; p < NUM_LAYER; p++) begin
      soft_in[p] = first_soft.layer[p];
    end
  end

  zm_fifo #(
      .WIDTH($bits(front_t)),
      .DEPTH(FrontDepth)
  ) u_front (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (first_op),
      .in_ready (unused_front_ready),
      .in_data  (front_in),
      .out_valid(unused_front_valid),
      .out_ready(front_pop),
      .out_data (front),
      .count    (unused_front_count)
  );

  zm_fifo #(
      .WIDTH(CplxWidth * NUM_LAYER),
      .DEPTH(SoftDepth)
  ) u_soft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (first_op),
      .in_ready (unused_soft_ready),
      .in_data  (soft_in),
      .out_valid(unused_soft_valid),
      .out_ready(soft_pop),
      .out_data (soft_head),
      .count    (unused_soft_count)
  );

  assign front_pop = sum_valid;

  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], sum_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Common normalization of G S_bar
  // --------------------------------------------------------------------------
  logic [NUM_LAYER-1:0] active;
  logic [          4:0] zu;

  always_comb begin
    zu = '0;
    for (int p = 0; p < NUM_LAYER; p++) begin
      active[p] = (32'(p) < 32'(front.layers));
      if (active[p] && sum_shift[p] > zu) begin
        zu = sum_shift[p];
      end
    end
  end

  logic signed [         31:0]       u1_re_q     [NUM_LAYER];
  logic signed [         31:0]       u1_im_q     [NUM_LAYER];
  logic        [          4:0]       zu1_q;
  cplx16_t     [NUM_LAYER-1:0]       m1_q;
  logic signed [          7:0]       mf_exp1_q;
  logic signed [          7:0]       gram_exp1_q;
  logic        [NUM_LAYER-1:0][15:0] scale1_q;
  logic        [NUM_LAYER-1:0]       active1_q;

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      u1_re_q     <= sum_re;
      u1_im_q     <= sum_im;
      zu1_q       <= zu;
      mf_exp1_q   <= front.mf.exp;
      gram_exp1_q <= front.gram_exp;
      scale1_q    <= front.scale;
      active1_q   <= active;
      for (int p = 0; p < NUM_LAYER; p++) begin
        m1_q[p] <= active[p] ? front.mf.layer[p] : '0;
      end
    end
  end

  // v_p and the two exponents
  cplx16_t [NUM_LAYER-1:0] m2_q, v2_q;
  exp_t em2_q, ev2_q;
  logic [NUM_LAYER-1:0][15:0] scale2_q;
  logic [NUM_LAYER-1:0] active2_q;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      m2_q      <= m1_q;
      scale2_q  <= scale1_q;
      active2_q <= active1_q;
      em2_q     <= exp_t'(mf_exp1_q) - exp_t'(15);
      ev2_q     <= exp_t'(gram_exp1_q) - exp_t'(22) + exp_t'(zu1_q);
      for (int p = 0; p < NUM_LAYER; p++) begin
        v2_q[p].re <= sat16(40'(round_shift(33'(u1_re_q[p]), zu1_q)));
        v2_q[p].im <= sat16(40'(round_shift(33'(u1_im_q[p]), zu1_q)));
      end
    end
  end

  // Common exponent ec and the alignment shifts, at most 16
  cplx16_t [NUM_LAYER-1:0] m3_q, v3_q;
  exp_t ec3_q;
  logic [4:0] shift_m3_q, shift_v3_q;
  logic [NUM_LAYER-1:0][15:0] scale3_q;
  logic [NUM_LAYER-1:0]       active3_q;
  exp_t                       ec;

  assign ec = ((em2_q > ev2_q) ? em2_q : ev2_q) + exp_t'(1);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      m3_q       <= m2_q;
      v3_q       <= v2_q;
      scale3_q   <= scale2_q;
      active3_q  <= active2_q;
      ec3_q      <= ec;
      shift_m3_q <= (ec - em2_q > exp_t'(16)) ? 5'd16 : 5'(ec - em2_q);
      shift_v3_q <= (ec - ev2_q > exp_t'(16)) ? 5'd16 : 5'(ec - ev2_q);
    end
  end

  // Aligned terms
  logic signed [         16:0]       a4_re_q   [NUM_LAYER];
  logic signed [         16:0]       a4_im_q   [NUM_LAYER];
  logic signed [         16:0]       b4_re_q   [NUM_LAYER];
  logic signed [         16:0]       b4_im_q   [NUM_LAYER];
  exp_t                              ec4_q;
  logic        [NUM_LAYER-1:0][15:0] scale4_q;
  logic        [NUM_LAYER-1:0]       active4_q;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      ec4_q     <= ec3_q;
      scale4_q  <= scale3_q;
      active4_q <= active3_q;
      for (int p = 0; p < NUM_LAYER; p++) begin
        a4_re_q[p] <= 17'(round_shift(33'(m3_q[p].re), shift_m3_q));
        a4_im_q[p] <= 17'(round_shift(33'(m3_q[p].im), shift_m3_q));
        b4_re_q[p] <= 17'(round_shift(33'(v3_q[p].re), shift_v3_q));
        b4_im_q[p] <= 17'(round_shift(33'(v3_q[p].im), shift_v3_q));
      end
    end
  end

  // Residual r_p
  cplx16_t [NUM_LAYER-1:0]       r5_q;
  exp_t                          ec5_q;
  logic    [NUM_LAYER-1:0][15:0] scale5_q;
  logic    [NUM_LAYER-1:0]       active5_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      ec5_q     <= ec4_q;
      scale5_q  <= scale4_q;
      active5_q <= active4_q;
      for (int p = 0; p < NUM_LAYER; p++) begin
        r5_q[p].re <= sat16(40'(a4_re_q[p]) - 40'(b4_re_q[p]));
        r5_q[p].im <= sat16(40'(a4_im_q[p]) - 40'(b4_im_q[p]));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Layer scale Y_q = s_q r_q and its common normalization
  // --------------------------------------------------------------------------
  logic signed [         32:0] y6_re_q   [NUM_LAYER];
  logic signed [         32:0] y6_im_q   [NUM_LAYER];
  exp_t                        ec6_q;
  logic        [NUM_LAYER-1:0] active6_q;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      ec6_q     <= ec5_q;
      active6_q <= active5_q;
      for (int q = 0; q < NUM_LAYER; q++) begin
        y6_re_q[q] <= active5_q[q] ? $signed({17'b0, scale5_q[q]}) * 33'(r5_q[q].re) : '0;
        y6_im_q[q] <= active5_q[q] ? $signed({17'b0, scale5_q[q]}) * 33'(r5_q[q].im) : '0;
      end
    end
  end

  logic [4:0] zy;

  always_comb begin
    zy = '0;
    for (int q = 0; q < NUM_LAYER; q++) begin
      logic [5:0] width_re;
      logic [5:0] width_im;
      width_re = signed_bits(y6_re_q[q]);
      width_im = signed_bits(y6_im_q[q]);
      if (active6_q[q] && width_re > 6'(zy) + 6'd16) begin
        zy = 5'(width_re - 6'd16);
      end
      if (active6_q[q] && width_im > 6'(zy) + 6'd16) begin
        zy = 5'(width_im - 6'd16);
      end
    end
  end

  logic signed [32:0] y7_re_q[NUM_LAYER];
  logic signed [32:0] y7_im_q[NUM_LAYER];
  logic        [ 4:0] zy7_q;
  exp_t               ec7_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      y7_re_q <= y6_re_q;
      y7_im_q <= y6_im_q;
      zy7_q   <= zy;
      ec7_q   <= ec6_q;
    end
  end

  cplx16_t [NUM_LAYER-1:0] y8_q;
  exp_t                    exp8_q;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      exp8_q <= ec7_q + exp_t'(zy7_q);
      for (int q = 0; q < NUM_LAYER; q++) begin
        y8_q[q].re <= sat16(40'(round_shift(y7_re_q[q], zy7_q)));
        y8_q[q].im <= sat16(40'(round_shift(y7_im_q[q], zy7_q)));
      end
    end
  end

  assign second_valid  = valid_q[Stages-1];
  assign second_vector = y8_q;
  assign second_exp    = exp8_q;

  // --------------------------------------------------------------------------
  // Soft sum S~_p = b_p + c_p
  // --------------------------------------------------------------------------
  assign soft_pop = out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
    end else begin
      row_valid <= out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      row_weight <= out_weight;
      row_last   <= out_last;
      for (int p = 0; p < NUM_LAYER; p++) begin
        row_sample[p].re <= sat16(40'(soft_head[p].re) + 40'(out_sample[p].re));
        row_sample[p].im <= sat16(40'(soft_head[p].im) + 40'(out_sample[p].im));
      end
    end
  end

endmodule
