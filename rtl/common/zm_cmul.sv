// ============================================================================
// zm_cmul.sv : pipelined exact complex multiplier
// ============================================================================

module zm_cmul
  import zm_pkg::*;
#(
    parameter bit          CONJ_A    = 1'b0,
    parameter int unsigned TAG_WIDTH = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic        [TAG_WIDTH-1:0] in_tag,
    input  cplx16_t                     a,
    input  cplx16_t                     b,
    output logic                        out_valid,
    output logic        [TAG_WIDTH-1:0] out_tag,
    output logic signed [         32:0] out_re,
    output logic signed [         32:0] out_im
);

  localparam int unsigned ProductWidth = 2 * IqWidth;

  logic                           product_valid_q;
  logic        [   TAG_WIDTH-1:0] product_tag_q;
  logic signed [ProductWidth-1:0] re_re_q;
  logic signed [ProductWidth-1:0] im_im_q;
  logic signed [ProductWidth-1:0] re_im_q;
  logic signed [ProductWidth-1:0] im_re_q;

  // --------------------------------------------------------------------------
  // Stage 1: four real products
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      product_tag_q <= in_tag;
      re_re_q       <= a.re * b.re;
      im_im_q       <= a.im * b.im;
      re_im_q       <= a.re * b.im;
      im_re_q       <= a.im * b.re;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: sums
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= product_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      out_tag <= product_tag_q;
      if (CONJ_A) begin
        out_re <= 33'(re_re_q) + 33'(im_im_q);
        out_im <= 33'(re_im_q) - 33'(im_re_q);
      end else begin
        out_re <= 33'(re_re_q) - 33'(im_im_q);
        out_im <= 33'(re_im_q) + 33'(im_re_q);
      end
    end
  end

endmodule
