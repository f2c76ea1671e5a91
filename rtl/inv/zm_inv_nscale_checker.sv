// ============================================================================
// zm_inv_nscale_checker.sv : queue assertions of the Neumann results
// ============================================================================

module zm_inv_nscale_checker (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic scale_valid,
    input logic scale_ready,
    input logic issue,
    input logic waiting,
    input logic row_pop,
    input logic head_valid
);

  // Queues never overflow and are never read empty
  a_row_push :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);
  a_scale_push :
  assert property (@(posedge clk) disable iff (!rst_n) scale_valid |-> scale_ready);
  a_issue_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> waiting);
  a_row_pop :
  assert property (@(posedge clk) disable iff (!rst_n) row_pop |-> head_valid);

endmodule

bind zm_inv_nscale zm_inv_nscale_checker u_zm_inv_nscale_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .scale_valid(scale_valid),
    .scale_ready(scale_ready),
    .issue      (issue),
    .waiting    (waiting),
    .row_pop    (row_pop),
    .head_valid (head_valid)
);
