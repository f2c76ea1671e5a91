// ============================================================================
// zm_dfe_checker.sv : equalizer queue, order and ownership assertions
// ============================================================================

module zm_dfe_checker (
    input logic clk,
    input logic rst_n,
    input logic mf_return,
    input logic mf_room,
    input logic result_take,
    input logic result_match,
    input logic stats_push,
    input logic stats_room,
    input logic info_push,
    input logic info_room,
    input logic block_push,
    input logic block_room,
    input logic claim,
    input logic claim_room,
    input logic rows_bounded,
    input logic dft_return,
    input logic dft_weight
);

  // Reads and results are issued against credits, so no queue is ever full
  assert property (@(posedge clk) disable iff (!rst_n) mf_return |-> mf_room)
  else $error("zm_dfe: mf data returned into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) stats_push |-> stats_room)
  else $error("zm_dfe: stats record pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) info_push |-> info_room)
  else $error("zm_dfe: job information pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) block_push |-> block_room)
  else $error("zm_dfe: block beat pushed into a full queue");

  // Results arrive in job order
  assert property (@(posedge clk) disable iff (!rst_n) result_take |-> result_match)
  else $error("zm_dfe: inverter result does not belong to the oldest job");

  // Turn buffer rows
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> claim_room)
  else $error("zm_dfe: turn buffer rows claimed beyond the free rows");

  assert property (@(posedge clk) disable iff (!rst_n) rows_bounded)
  else $error("zm_dfe: more turn buffer rows free than the buffer holds");

  // Blocks back from zm_dft find their weight
  assert property (@(posedge clk) disable iff (!rst_n) dft_return |-> dft_weight)
  else $error("zm_dfe: transform block returned without a weight");

endmodule

bind zm_dfe zm_dfe_checker u_zm_dfe_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .mf_return       (mf_rd.rvalid),
    .mf_room         (u_fetch.unused_mf_ready),
    .result_take     (u_weights.take),
    .result_match    (u_weights.resp.tag.job == u_weights.job.tag &&
                      u_weights.resp.tag.slot_buf == u_weights.job.buffer),
    .stats_push      (u_weights.stats_push),
    .stats_room      (u_weights.unused_stats_ready),
    .info_push       (u_weights.job_pop),
    .info_room       (u_weights.unused_info_ready),
    .block_push      (u_turn.fetch_q),
    .block_room      (u_turn.unused_out_ready),
    .claim           (u_fetch.claim),
    .claim_room      (u_fetch.claim_rows <= u_turn.free_rows),
    .rows_bounded    (32'(u_turn.free_rows) <= 2 * zm_dfe_pkg::TurnRows),
    .dft_return      (dft_out.valid && dft_out.ready),
    .dft_weight      (u_turn.weight_valid)
);
