// ============================================================================
// zm_dlw_checker.sv : downlink weight reservation and stream assertions
// ============================================================================

module zm_dlw_checker
  import zm_dlw_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  sink_ready,
    input logic                  source_valid,
    input logic                  shared_ready,
    input logic                  gram_beat,
    input logic [           1:0] grams_due,
    input logic                  bank_full,
    input logic                  result_beat,
    input logic [PrbSlotWidth:0] results_due,
    input logic [PrbSlotWidth:0] slots_used,
    input logic                  row_take,
    input logic                  record_take,
    input logic                  job_end_take,
    input logic                  queue_push,
    input logic                  skip_start,
    input logic                  out_busy,
    input logic                  skip_prb,
    input logic [           3:0] queue_count,
    input logic                  gain_start,
    input logic                  gain_busy,
    input logic                  scaled_write,
    input logic                  scaled_write_half,
    input logic                  scaled_read,
    input logic                  scaled_read_half
);

  // Nothing taken or offered in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !sink_ready)
  else $error("zm_dlw: stream accepted during reset");

  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !source_valid)
  else $error("zm_dlw: output valid during reset");

  // Shared streams never wait
  a_gram_always_ready :
  assert property (@(posedge clk) rst_n |-> shared_ready)
  else $error("zm_dlw: shared Gram or result stream held");

  // Reservations
  a_gram_bank :
  assert property (@(posedge clk) disable iff (!rst_n) gram_beat |-> grams_due != '0 && !bank_full)
  else $error("zm_dlw: downlink Gram beat without a free bank");

  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= (PrbSlotWidth + 1)'(NumPrbSlot))
  else $error("zm_dlw: more PRB slots taken than exist");

  a_x_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) result_beat |-> results_due != '0)
  else $error("zm_dlw: downlink result without a reserved PRB slot");

  // Weight stream order
  logic record_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_open_q <= 1'b0;
    end else if (record_take) begin
      record_open_q <= 1'b1;
    end else if (job_end_take) begin
      record_open_q <= 1'b0;
    end
  end

  a_record_first :
  assert property (@(posedge clk) disable iff (!rst_n) row_take |-> record_open_q)
  else $error("zm_dlw: weight row before its job record");

  // An aborted job passes alone as its job record and takes no PRB
  a_skip_alone :
  assert property (@(posedge clk) disable iff (!rst_n) skip_start |-> !out_busy)
  else $error("zm_dlw: record of an aborted job pushed behind beats of another job");

  a_skip_no_prb :
  assert property (@(posedge clk) disable iff (!rst_n) !skip_prb)
  else $error("zm_dlw: PRB started for a job that came aborted");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push |-> queue_count < 4'(OutQueueDepth))
  else $error("zm_dlw: output pushed into a full queue");

  // Output stage hand-overs
  a_gain_free :
  assert property (@(posedge clk) disable iff (!rst_n) gain_start |-> !gain_busy)
  else $error("zm_dlw: norm figures handed to busy gain steps");

  a_scaled_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
    scaled_write && scaled_read |-> scaled_write_half != scaled_read_half)
  else $error("zm_dlw: scaled W half written while the row pass reads it");

endmodule

bind zm_dlw zm_dlw_checker u_zm_dlw_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sink_ready(job_in.ready || chan_data.ready || gram_in.ready || inv_in.ready),
    .source_valid(chan_req.valid || gram_req.valid || gram_rows.valid || inv_req.valid ||
                  weight_out.valid || done_out.valid),
    .shared_ready(gram_in.ready && inv_in.ready),
    .gram_beat(gram_in.valid && gram_in.data.tag.client == zm_pkg::CLIENT_DOWNLINK),
    .grams_due(u_feed.grams_due_q),
    .bank_full(u_feed.bank_full_q[u_feed.fill_bank_q]),
    .result_beat(inv_in.valid && inv_in.data.tag.client == zm_pkg::CLIENT_DOWNLINK),
    .results_due(u_feed.results_due_q),
    .slots_used(u_issue.slots_used_q),
    .row_take    (weight_out.valid && weight_out.ready &&
                  weight_out.data.kind == zm_prec_pkg::WEIGHT_ROW),
    .record_take (weight_out.valid && weight_out.ready &&
                  weight_out.data.kind == zm_prec_pkg::WEIGHT_JOB),
    .job_end_take(weight_out.valid && weight_out.ready && u_out.out_q.job_end),
    .queue_push(u_out.queue_push),
    .skip_start(u_issue.skip_start),
    .out_busy(u_out.issue_record || u_out.weight_valid_q || u_out.inflight_q != '0 ||
              u_out.queue_count != '0 || u_out.row_state_q != 2'd0),
    .skip_prb(u_issue.start && u_issue.job.aborted),
    .queue_count(u_out.queue_count),
    .gain_start(u_out.norm_handoff),
    .gain_busy(u_out.gain_busy),
    .scaled_write(u_out.scaled_wr_en),
    .scaled_write_half(u_out.store_half_q),
    .scaled_read(u_out.scaled_rd_en),
    .scaled_read_half(u_out.row_half_q)
);
