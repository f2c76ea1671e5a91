// ============================================================================
// zm_dft_cmul.sv : complex multiply with Q2.14 rounding
// ============================================================================

module zm_dft_cmul (
    input  logic            clk,
    input  zm_pkg::cplx16_t a,
    input  zm_pkg::cplx16_t b,
    output zm_pkg::cplx16_t product
);

  import zm_pkg::*;

  localparam int unsigned ProductWidth = 2 * IqWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam int unsigned RoundShift = 14;

  logic signed [ProductWidth-1:0] re_re_q;
  logic signed [ProductWidth-1:0] im_im_q;
  logic signed [ProductWidth-1:0] re_im_q;
  logic signed [ProductWidth-1:0] im_re_q;
  logic signed [    SumWidth-1:0] real_sum_q;
  logic signed [    SumWidth-1:0] imag_sum_q;

  function automatic logic signed [IqWidth-1:0] round_saturate(
      input logic signed [SumWidth-1:0] value);
    logic signed [SumWidth:0] rounded;
    rounded = (SumWidth + 1)'(value) + (SumWidth + 1)'(1 << (RoundShift - 1));
    rounded = rounded >>> RoundShift;
    if (rounded > (SumWidth + 1)'(32767)) return 16'sh7fff;
    if (rounded < -(SumWidth + 1)'(32768)) return -16'sh8000;
    return rounded[IqWidth-1:0];
  endfunction

  // Partial products
  always_ff @(posedge clk) begin
    re_re_q <= a.re * b.re;
    im_im_q <= a.im * b.im;
    re_im_q <= a.re * b.im;
    im_re_q <= a.im * b.re;
  end

  // Sums
  always_ff @(posedge clk) begin
    real_sum_q <= SumWidth'(re_re_q) - SumWidth'(im_im_q);
    imag_sum_q <= SumWidth'(re_im_q) + SumWidth'(im_re_q);
  end

  // Rounding
  always_ff @(posedge clk) begin
    product.re <= round_saturate(real_sum_q);
    product.im <= round_saturate(imag_sum_q);
  end

endmodule
