// ============================================================================
// zm_dft_slot_checker.sv : slot stage butterfly assertions
// ============================================================================

module zm_dft_slot_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       latch,
    input logic       active,
    input logic [2:0] phase,
    input logic [2:0] radix,
    input logic       read_valid,
    input logic       release_block
);

  // A new group may only replace the held one on its last output cycle
  property group_not_overwritten;
    @(posedge clk) disable iff (!rst_n) latch && active |-> phase == radix - 3'd1;
  endproperty

  property release_after_read;
    @(posedge clk) disable iff (!rst_n) release_block |-> read_valid;
  endproperty

  assert property (group_not_overwritten);
  assert property (release_after_read);

endmodule

bind zm_dft_slot zm_dft_slot_checker u_slot_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .latch        (latch),
    .active       (active_q),
    .phase        (p_q),
    .radix        (group_radix_q),
    .read_valid   (side_read_q.valid),
    .release_block(release_block)
);
