// ============================================================================
// zm_mf_checker.sv : matched filter queue and bank assertions
// ============================================================================

module zm_mf_checker (
    input logic clk,
    input logic rst_n,
    input logic result_valid,
    input logic result_bank_full,
    input logic write_push,
    input logic write_room,
    input logic chan_return,
    input logic chan_room,
    input logic sample_return,
    input logic sample_room,
    input logic exp_return,
    input logic exp_room,
    input logic accept,
    input logic empty_job
);

  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !result_bank_full)
  else $error("zm_mf: result written over a bank that is still draining");

  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_room)
  else $error("zm_mf: write pushed into a full queue");

  // Read data is never returned into a full queue, because reads are issued against credits
  assert property (@(posedge clk) disable iff (!rst_n) chan_return |-> chan_room)
  else $error("zm_mf: channel store data returned into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) exp_return |-> exp_room)
  else $error("zm_mf: exponent data returned into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) sample_return |-> sample_room)
  else $error("zm_mf: sample data returned into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !empty_job)
  else $error("zm_mf: request with no PRBs accepted");

endmodule

bind zm_mf zm_mf_checker u_zm_mf_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .result_valid    (result_valid),
    .result_bank_full(u_out.bank_full[u_out.write_bank]),
    .write_push      (u_out.stage2_valid),
    .write_room      (u_out.fifo_in_ready),
    .chan_return     (chan_rd.rvalid),
    .chan_room       (u_fetch.chan_data_room),
    .sample_return   (slot_rd.rvalid),
    .sample_room     (u_fetch.sample_data_room[u_fetch.return_element]),
    .exp_return      (exp_rd.rvalid),
    .exp_room        (u_fetch.exp_data_room),
    .accept          (u_fetch.accept),
    .empty_job       (u_fetch.request.prb_count == '0)
);
