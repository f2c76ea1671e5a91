// ============================================================================
// zm_inv_stage_checker.sv : reciprocal timing of the LDL^H and Y stages
// ============================================================================

module zm_inv_stage_checker #(
    parameter int unsigned LATENCY = 13
) (
    input logic clk,
    input logic rst_n,
    input logic is_pivot,
    input logic recip_valid,
    input logic recip_zero
);

  // The row delay of the LDL^H stage assumes this latency of zm_recip
  a_recip_latency :
  assert property (@(posedge clk) disable iff (!rst_n) is_pivot |-> ##LATENCY recip_valid);
  a_recip_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) recip_valid |-> !recip_zero);

endmodule

bind zm_inv_ldl_stage zm_inv_stage_checker #(
    .LATENCY(zm_inv_pkg::RecipLatency + 3)
) u_zm_inv_stage_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .is_pivot   (is_pivot),
    .recip_valid(recip_valid),
    .recip_zero (recip_zero)
);

bind zm_inv_yscale zm_inv_stage_checker #(
    .LATENCY(zm_inv_pkg::RsqrtLatency)
) u_zm_inv_rsqrt_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .is_pivot   (rsqrt_in_valid),
    .recip_valid(rsqrt_valid),
    .recip_zero (rsqrt_zero)
);
