// ============================================================================
// zm_dft_slot_checker.sv : slot stage butterfly assertions
// ============================================================================

module zm_dft_slot_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       group_valid,
    input logic [2:0] group_q,
    input logic [2:0] group_radix,
    input logic       read_valid,
    input logic       release_block
);

  // The history taps need the words of a group on consecutive cycles
  property group_words_consecutive;
    @(posedge clk) disable iff (!rst_n)
      group_valid && group_q != 3'd0 |-> $past(group_valid) && $past(group_q) == group_q - 3'd1;
  endproperty

  property group_word_in_radix;
    @(posedge clk) disable iff (!rst_n) group_valid |-> group_q < group_radix;
  endproperty

  property release_after_read;
    @(posedge clk) disable iff (!rst_n) release_block |-> read_valid;
  endproperty

  assert property (group_words_consecutive);
  assert property (group_word_in_radix);
  assert property (release_after_read);

endmodule

bind zm_dft_slot zm_dft_slot_checker u_slot_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .group_valid  (group_side.valid),
    .group_q      (group_side.q),
    .group_radix  (group_side.radix),
    .read_valid   (side_read_q.valid),
    .release_block(release_block)
);
