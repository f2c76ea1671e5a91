// ============================================================================
// zm_dft_store_checker.sv : block ring assertions
// ============================================================================

module zm_dft_store_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        reserve,
    input logic        room_ok,
    input logic        pop,
    input logic        head_valid,
    input logic [11:0] used,
    input logic [ 9:0] blocks,
    input logic [ 9:0] committed,
    input logic        queue_ready
);

  property reserve_with_room;
    @(posedge clk) disable iff (!rst_n) reserve |-> room_ok;
  endproperty

  property pop_with_block;
    @(posedge clk) disable iff (!rst_n) pop |-> head_valid;
  endproperty

  property ring_bounded;
    @(posedge clk) disable iff (!rst_n)
      used <= 12'd2560 && blocks <= 10'd512 && committed <= blocks;
  endproperty

  property queue_never_full;
    @(posedge clk) disable iff (!rst_n) queue_ready;
  endproperty

  assert property (reserve_with_room);
  assert property (pop_with_block);
  assert property (ring_bounded);
  assert property (queue_never_full);

endmodule

bind zm_dft_store zm_dft_store_checker u_store_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .reserve    (reserve),
    .room_ok    (room_ok),
    .pop        (pop),
    .head_valid (head_valid),
    .used       (12'(used_q)),
    .blocks     (10'(blocks_q)),
    .committed  (10'(queue_count)),
    .queue_ready(queue_ready)
);
