// ============================================================================
// zm_dfe_checker.sv : equalizer queue, order and slot assertions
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
    input logic dft_weight,
    input logic fp_issue,
    input logic fb_issue,
    input logic second_valid,
    input logic second_slot,
    input logic second_ready,
    input logic fb_mf_return,
    input logic fb_mf_room,
    input logic fb_soft_return,
    input logic fb_soft_room,
    input logic fb_result_take,
    input logic fb_result_match,
    input logic fb_stats_push,
    input logic fb_stats_room,
    input logic fb_info_push,
    input logic fb_info_room,
    input logic fb_block_push,
    input logic fb_block_room,
    input logic fb_claim,
    input logic fb_claim_room,
    input logic fb_rows_bounded,
    input logic fb_dft_return,
    input logic fb_dft_weight,
    input logic first_op,
    input logic front_room,
    input logic soft_room,
    input logic sum_valid,
    input logic front_valid,
    input logic fb_out,
    input logic soft_valid,
    input logic feed_read,
    input logic load_read,
    input logic gap_read,
    input logic gap_hold,
    input logic gap_drain,
    input logic fb_job_valid,
    input logic fb_job_pass_ok,
    input logic fb_cmd_valid,
    input logic fb_cmd_pass_ok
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

  // One array operation per cycle, and every second operation in its slot
  assert property (@(posedge clk) disable iff (!rst_n) !(fp_issue && fb_issue))
  else $error("zm_dfe: both contexts issued into the array in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) second_valid == second_slot)
  else $error("zm_dfe: feedback second operation outside its reserved slot");

  assert property (@(posedge clk) disable iff (!rst_n) second_valid |-> second_ready)
  else $error("zm_dfe: feedback second operation before its X words are loaded");

  // Feedback queues, results and turn buffer
  assert property (@(posedge clk) disable iff (!rst_n) fb_mf_return |-> fb_mf_room)
  else $error("zm_dfe: feedback mf data returned into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) fb_soft_return |-> fb_soft_room)
  else $error("zm_dfe: soft-symbol data returned into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) fb_result_take |-> fb_result_match)
  else $error("zm_dfe: feedback result does not belong to the oldest job");

  assert property (@(posedge clk) disable iff (!rst_n) fb_stats_push |-> fb_stats_room)
  else $error("zm_dfe: feedback stats record pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) fb_info_push |-> fb_info_room)
  else $error("zm_dfe: feedback job information pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) fb_block_push |-> fb_block_room)
  else $error("zm_dfe: feedback block beat pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) fb_claim |-> fb_claim_room)
  else $error("zm_dfe: feedback turn buffer rows claimed beyond the free rows");

  assert property (@(posedge clk) disable iff (!rst_n) fb_rows_bounded)
  else $error("zm_dfe: more feedback turn buffer rows free than the buffer holds");

  assert property (@(posedge clk) disable iff (!rst_n) fb_dft_return |-> fb_dft_weight)
  else $error("zm_dfe: feedback transform block returned without a weight");

  // Operands held between the two operations of an RE
  assert property (@(posedge clk) disable iff (!rst_n) first_op |-> front_room && soft_room)
  else $error("zm_dfe: feedback operands pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) sum_valid |-> front_valid)
  else $error("zm_dfe: feedback residual without its mf word");

  assert property (@(posedge clk) disable iff (!rst_n) fb_out |-> soft_valid)
  else $error("zm_dfe: feedback sample without its soft-symbol mean");

  // G bank read port
  assert property (@(posedge clk) disable iff (!rst_n) !(feed_read && load_read))
  else $error("zm_dfe: feed and equalizer read the G bank in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !(gap_read && (load_read || feed_read)))
  else $error("zm_dfe: gap reads the G bank beside another reader");

  // A granule's gap sums are held only once the drain of the one before is done
  assert property (@(posedge clk) disable iff (!rst_n) !(gap_hold && gap_drain))
  else $error("zm_dfe: gap sums held while the previous granule drains");

  // Feedback records name passes 1 to 3
  assert property (@(posedge clk) disable iff (!rst_n) fb_job_valid |-> fb_job_pass_ok)
  else $error("zm_dfe: feedback job record of pass 0");

  assert property (@(posedge clk) disable iff (!rst_n) fb_cmd_valid |-> fb_cmd_pass_ok)
  else $error("zm_dfe: feedback command of pass 0");

endmodule

bind zm_dfe zm_dfe_checker u_zm_dfe_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mf_return(mf_rd.rvalid),
    .mf_room(u_fetch.unused_mf_ready),
    .result_take(u_weights.take),
    .result_match    (u_weights.resp.tag.job == u_weights.job.tag &&
                      u_weights.resp.tag.slot_buf == u_weights.job.buffer),
    .stats_push(u_weights.stats_push),
    .stats_room(u_weights.unused_stats_ready),
    .info_push(u_weights.job_pop),
    .info_room(u_weights.unused_info_ready),
    .block_push(u_turn.fetch_q),
    .block_room(u_turn.unused_out_ready),
    .claim(u_fetch.claim),
    .claim_room(u_fetch.claim_rows <= u_turn.free_rows),
    .rows_bounded(32'(u_turn.free_rows) <= 2 * zm_dfe_pkg::TurnRows),
    .dft_return(dft_out.valid && dft_out.ready),
    .dft_weight(u_turn.weight_valid),
    .fp_issue(u_fetch.issue),
    .fb_issue(u_fb.fb_issue),
    .second_valid(u_fb.second_valid),
    .second_slot(u_fb.second_slot),
    .second_ready(u_fb.u_fetch.unused_second_ready),
    .fb_mf_return(fb_mf_rd.rvalid),
    .fb_mf_room(u_fb.u_fetch.unused_queue_ready[0]),
    .fb_soft_return(soft_rd.rvalid),
    .fb_soft_room(u_fb.u_fetch.unused_queue_ready[1]),
    .fb_result_take(u_fb.u_weights.take),
    .fb_result_match (u_fb.u_weights.resp.tag.job == u_fb.u_weights.job.tag &&
                      u_fb.u_weights.resp.tag.slot_buf == u_fb.u_weights.job.buffer),
    .fb_stats_push(u_fb.u_weights.stats_push),
    .fb_stats_room(u_fb.u_weights.unused_stats_ready),
    .fb_info_push(u_fb.u_weights.job_pop),
    .fb_info_room(u_fb.u_weights.unused_info_ready),
    .fb_block_push(u_fb.u_turn.fetch_q),
    .fb_block_room(u_fb.u_turn.unused_out_ready),
    .fb_claim(u_fb.claim),
    .fb_claim_room(u_fb.claim_rows <= u_fb.u_turn.free_rows),
    .fb_rows_bounded(32'(u_fb.u_turn.free_rows) <= 2 * zm_dfe_pkg::TurnRows),
    .fb_dft_return(fb_dft_out.valid && fb_dft_out.ready),
    .fb_dft_weight(u_fb.u_turn.weight_valid),
    .first_op(u_fb.first_op),
    .front_room(u_fb.u_resid.unused_front_ready),
    .soft_room(u_fb.u_resid.unused_soft_ready),
    .sum_valid(u_fb.sum_valid),
    .front_valid(u_fb.u_resid.unused_front_valid),
    .fb_out(u_fb.out_valid),
    .soft_valid(u_fb.u_resid.unused_soft_valid),
    .feed_read(u_fb.feed_rd_en),
    .load_read(u_fb.load_rd_en),
    .gap_read(u_fb.gap_rd_en),
    .gap_hold(u_fb.u_weights.g_gap.u_gap.hold_q),
    .gap_drain(u_fb.u_weights.g_gap.u_gap.drain_q),
    .fb_job_valid(fb_weight_job.valid),
    .fb_job_pass_ok(fb_weight_job.data.pass != 2'd0),
    .fb_cmd_valid(fb_cmd.valid),
    .fb_cmd_pass_ok(fb_cmd.data.pass != 2'd0)
);
