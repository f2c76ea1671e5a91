// ============================================================================
// zm_inv_ldl_lane.sv : one lane of the LDL^H row update
// ============================================================================

module zm_inv_ldl_lane
  import zm_pkg::*;
  import zm_inv_pkg::*;
(
    input  logic    clk,
    input  cplx16_t multiplier,
    input  cplx16_t pivot,
    input  shift_t  exponent,
    output slot_t   delta
);

  // Step 6: partial products
  logic signed [31:0] product6_q[4];

  always_ff @(posedge clk) begin
    product6_q[0] <= multiplier.re * pivot.re;
    product6_q[1] <= multiplier.im * pivot.im;
    product6_q[2] <= multiplier.re * pivot.im;
    product6_q[3] <= multiplier.im * pivot.re;
  end

  // Step 7: complex sums
  wide_t sum7_q[2];

  always_ff @(posedge clk) begin
    sum7_q[0] <= wide_t'(product6_q[0]) - wide_t'(product6_q[1]);
    sum7_q[1] <= wide_t'(product6_q[2]) + wide_t'(product6_q[3]);
  end

  // Step 8: alignment to the slot format
  logic signed [WideWidth:0] half8_q[2];

  always_ff @(posedge clk) begin
    half8_q[0] <= scale_step(sum7_q[0], exponent);
    half8_q[1] <= scale_step(sum7_q[1], exponent);
  end

  // Step 9: rounding
  always_ff @(posedge clk) begin
    delta.re <= round_sat32(half8_q[0]);
    delta.im <= round_sat32(half8_q[1]);
  end

endmodule
