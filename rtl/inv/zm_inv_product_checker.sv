// ============================================================================
// zm_inv_product_checker.sv : operand hold of the product engine
// ============================================================================

module zm_inv_product_checker (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic start,
    input logic a_write,
    input logic b_write
);

  // A write in a busy cycle would reach a row that is still to be read
  a_no_restart :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  a_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) a_write |-> !busy);
  a_hold_b :
  assert property (@(posedge clk) disable iff (!rst_n) b_write |-> !busy);

endmodule

bind zm_inv_product zm_inv_product_checker u_zm_inv_product_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .busy   (busy),
    .start  (start),
    .a_write(a_write),
    .b_write(b_write)
);
