// ============================================================================
// zm_dfe_soft_checker.sv : soft return order, ring and record assertions
// ============================================================================

module zm_dfe_soft_checker (
    input logic clk,
    input logic rst_n,
    input logic beat_take,
    input logic beat_match,
    input logic beat_last_match,
    input logic claim,
    input logic claim_room,
    input logic rings_bounded,
    input logic entries_bounded,
    input logic dft_return,
    input logic dft_owned,
    input logic dft_last_match,
    input logic writer_grants,
    input logic head_writer_ready,
    input logic head_writer_load,
    input logic row_request,
    input logic row_write,
    input logic record_valid,
    input logic record_row
);

  // Blocks arrive in each lane's command order
  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> beat_match)
  else $error("zm_dfe_soft: soft block does not belong to its lane's next command");

  assert property (@(posedge clk) disable iff (!rst_n) beat_take |-> beat_last_match)
  else $error("zm_dfe_soft: soft block last flag does not match its length");

  // Ring words and command entries
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> claim_room)
  else $error("zm_dfe_soft: ring words claimed beyond the free words");

  assert property (@(posedge clk) disable iff (!rst_n) rings_bounded)
  else $error("zm_dfe_soft: more ring words free than a ring holds");

  assert property (@(posedge clk) disable iff (!rst_n) entries_bounded)
  else $error("zm_dfe_soft: more commands in flight than entries");

  // Blocks back from zm_dft were sent by this lane
  assert property (@(posedge clk) disable iff (!rst_n) dft_return |-> dft_owned)
  else $error("zm_dfe_soft: transform block returned to a lane with none outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) dft_return |-> dft_last_match)
  else $error("zm_dfe_soft: transform block last flag does not match its length");

  // One writer loads per cycle, the head lane's whenever it can
  assert property (@(posedge clk) disable iff (!rst_n) !writer_grants)
  else $error("zm_dfe_soft: both row writers granted in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) head_writer_ready |-> head_writer_load)
  else $error("zm_dfe_soft: head lane's row writer passed over");

  // Rows are writes, and a record leaves only with a last row or an erasure
  assert property (@(posedge clk) disable iff (!rst_n) row_request |-> row_write)
  else $error("zm_dfe_soft: soft row request is not a write");

  assert property (@(posedge clk) disable iff (!rst_n) record_valid |-> record_row)
  else $error("zm_dfe_soft: completion record without its last row or erasure");

endmodule

bind zm_dfe_soft zm_dfe_soft_checker u_zm_dfe_soft_checker (
    .clk(clk),
    .rst_n(rst_n),
    .beat_take(head_pop),
    .beat_match     (head.block.tag == cmd[head_lane].tag &&
                     head.block.symbol == cmd[head_lane].symbol &&
                     head.block.pass == cmd[head_lane].pass &&
                     head.block.prb_count == cmd[head_lane].prb_count &&
                     32'(head.block.layer) == 32'(in_layer_q[head_lane])),
    .beat_last_match(head.last == (in_beat_q[head_lane] == cmd_entry[head_lane].beat_end)),
    .claim(claim[0] || claim[1]),
    .claim_room     ((!claim[0] || 32'(cmd_words[0]) <= 32'(free_q[0])) &&
                     (!claim[1] || 32'(cmd_words[1]) <= 32'(free_q[1]))),
    .rings_bounded  (32'(free_q[0]) <= zm_pkg::NumSubcarrier / 2 &&
                     32'(free_q[1]) <= zm_pkg::NumSubcarrier / 2),
    .entries_bounded(32'(inflight_q[0]) <= 8 && 32'(inflight_q[1]) <= 8 &&
                     written_q[0] <= inflight_q[0] && written_q[1] <= inflight_q[1]),
    .dft_return(return_take),
    .dft_owned(outstanding_q[return_lane] != '0),
    .dft_last_match(soft_dft_out.last == ring_block_end[return_lane]),
    .writer_grants(grant[0] && grant[1]),
    .head_writer_ready(head_valid && active_q[head_lane] && row_room),
    .head_writer_load(load[head_lane]),
    .row_request(soft_wr.req),
    .row_write(soft_wr.write),
    .record_valid(soft_done.valid),
    .record_row(done_hold_q || record_pop || (soft_wr.req && soft_wr.gnt && row_head.last))
);
