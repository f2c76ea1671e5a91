// ============================================================================
// zm_inv_product_checker.sv : operand and run order of the product engine
// ============================================================================

module zm_inv_product_checker #(
    parameter int unsigned NUM_LAYER = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           busy,
    input logic [$clog2(NUM_LAYER+1)-1:0] remaining,
    input logic                           run_series,
    input logic                           start,
    input logic                           a_write,
    input logic                           b_write,
    input logic                           series_write
);

  // A run starts on an idle engine or in the cycle of the last row before it
  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (remaining <= ($clog2(
      NUM_LAYER + 1
  ))'(1)));

  // A write in a busy cycle of its own arrays would reach a row still to be read
  a_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) a_write |-> !(busy && !run_series));
  a_hold_b :
  assert property (@(posedge clk) disable iff (!rst_n) b_write |-> !(busy && !run_series));
  a_hold_series :
  assert property (@(posedge clk) disable iff (!rst_n) series_write |-> !(busy && run_series));

endmodule

bind zm_inv_product zm_inv_product_checker #(
    .NUM_LAYER(NUM_LAYER)
) u_zm_inv_product_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .busy        (busy),
    .remaining   (remaining_q),
    .run_series  (run_series_q),
    .start       (start),
    .a_write     (a_write),
    .b_write     (b_write),
    .series_write(series_write)
);
