// ============================================================================
// zm_gram_weight.sv : noise weighting of channel rows
// ============================================================================

module zm_gram_weight #(
    parameter int unsigned NUM_LAYER  = 16,
    parameter int unsigned SIDE_WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic                             in_valid,
    input logic                             in_weighted,
    input zm_pkg::cplx16_t [ NUM_LAYER-1:0] in_row,
    input logic            [          15:0] in_mant,
    input logic            [           9:0] in_shift,
    input logic                             in_zero,
    input logic            [SIDE_WIDTH-1:0] in_side,

    output logic                             out_valid,
    output zm_pkg::cplx16_t [ NUM_LAYER-1:0] out_weighted,
    output zm_pkg::cplx16_t [ NUM_LAYER-1:0] out_row,
    output logic            [SIDE_WIDTH-1:0] out_side
);

  import zm_pkg::*;

  localparam int unsigned Stages = 5;

  typedef logic signed [IqWidth+IqWidth-2:0] product_t;

  logic     [    Stages-1:0] valid_q;
  logic     [    Stages-2:0] weighted_q;
  cplx16_t  [ NUM_LAYER-1:0] row_q       [   Stages];
  logic     [SIDE_WIDTH-1:0] side_q      [   Stages];

  logic     [          15:0] mant_q;
  logic     [           9:0] shift_q;
  logic                      zero_q;
  logic     [          15:0] halved_q;
  logic     [   IqWidth-2:0] unit_q;
  product_t                  product_re_q[NUM_LAYER];
  product_t                  product_im_q[NUM_LAYER];
  cplx16_t  [ NUM_LAYER-1:0] weighted_q4;

  // --------------------------------------------------------------------------
  // Valid and row delay line
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    weighted_q <= {weighted_q[Stages-3:0], in_weighted};
    row_q[0]   <= in_row;
    side_q[0]  <= in_side;
    for (int s = 1; s < Stages; s++) begin
      row_q[s]  <= row_q[s-1];
      side_q[s] <= side_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 0: capture weight operands
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    mant_q  <= in_mant;
    shift_q <= in_shift;
    zero_q  <= in_zero;
  end

  // --------------------------------------------------------------------------
  // Stage 1: align mantissa, keep one rounding bit
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (zero_q || shift_q >= 10'd17 || shift_q == 10'd0) begin
      halved_q <= '0;
    end else begin
      halved_q <= mant_q >> (shift_q - 10'd1);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: round and clamp to 15 bits
  // --------------------------------------------------------------------------
  logic [16:0] rounded;

  assign rounded = ({1'b0, halved_q} + 17'd1) >> 1;

  always_ff @(posedge clk) begin
    if (rounded > 17'd32767) begin
      unit_q <= 15'h7fff;
    end else begin
      unit_q <= rounded[14:0];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: weight times channel
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYER; l++) begin
      product_re_q[l] <= product_t'($signed({1'b0, unit_q}) * row_q[2][l].re);
      product_im_q[l] <= product_t'($signed({1'b0, unit_q}) * row_q[2][l].im);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: round to 16 bits
  // --------------------------------------------------------------------------
  function automatic logic signed [IqWidth-1:0] round15(input product_t value);
    product_t sum;
    sum = value + product_t'(32'sd16384);
    return IqWidth'(sum >>> 15);
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYER; l++) begin
      if (weighted_q[3]) begin
        weighted_q4[l].re <= round15(product_re_q[l]);
        weighted_q4[l].im <= round15(product_im_q[l]);
      end else begin
        weighted_q4[l] <= row_q[3][l];
      end
    end
  end

  assign out_valid    = valid_q[Stages-1];
  assign out_weighted = weighted_q4;
  assign out_row      = row_q[Stages-1];
  assign out_side     = side_q[Stages-1];

endmodule
