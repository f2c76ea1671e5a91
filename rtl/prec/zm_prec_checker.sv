// ============================================================================
// zm_prec_checker.sv : precoder buffer ownership and queue assertions
// ============================================================================

module zm_prec_checker
  import zm_prec_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] bank_read,
    input logic [1:0] bank_write,
    input logic [2:0] state_0,
    input logic [2:0] state_1,
    input logic       seq_busy,
    input logic       active,
    input logic       weight_take,
    input logic       weight_row,
    input logic       load_active,
    input logic       job_take,
    input logic [5:0] job_count,
    input logic       fifo_push,
    input logic       fifo_ready,
    input logic       dl_ready,
    input logic       weight_ready,
    input logic       dliq_valid,
    input logic       event_valid
);

  logic [2:0] state[2];

  assign state[0] = state_0;
  assign state[1] = state_1;

  // Nothing taken in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !dl_ready && !weight_ready)
  else $error("zm_prec: stream accepted during reset");

  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !dliq_valid && !event_valid)
  else $error("zm_prec: output valid during reset");

  // Store ownership
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_read_active :
    assert property (@(posedge clk) disable iff (!rst_n) bank_read[b] |-> state[b] == BUF_ACTIVE)
    else $error("zm_prec: bank %0d read while it is not active", b);

    a_write_loading :
    assert property (@(posedge clk) disable iff (!rst_n)
      bank_write[b] |-> state[b] == BUF_LOADING || state[b] == BUF_READY)
    else $error("zm_prec: bank %0d written while it is not loading", b);

    a_no_collision :
    assert property (@(posedge clk) disable iff (!rst_n) !(bank_read[b] && bank_write[b]))
    else $error("zm_prec: bank %0d read and written in one cycle", b);
  end

  a_one_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(state[0] == BUF_ACTIVE && state[1] == BUF_ACTIVE))
  else $error("zm_prec: both buffers active");

  a_active_owned :
  assert property (@(posedge clk) disable iff (!rst_n) seq_busy |-> state[active] == BUF_ACTIVE)
  else $error("zm_prec: sequencer runs on a buffer it does not own");

  a_one_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(state[0] == BUF_LOADING && state[1] == BUF_LOADING))
  else $error("zm_prec: both buffers loading");

  // Weight stream order
  a_row_after_job :
  assert property (@(posedge clk) disable iff (!rst_n) weight_take && weight_row |-> load_active)
  else $error("zm_prec: weight row with no job record before it");

  a_job_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_take && load_active |-> job_count < 6'(zm_pkg::MaxJobPerSlot))
  else $error("zm_prec: more job records than a slot holds");

  // Output queue credit
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_ready)
  else $error("zm_prec: output pushed into a full queue");

endmodule

bind zm_prec zm_prec_checker u_zm_prec_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .bank_read   (bank_read),
    .bank_write  (bank_write),
    .state_0     (buf_state[0]),
    .state_1     (buf_state[1]),
    .seq_busy    (seq_state != SEQ_IDLE),
    .active      (active),
    .weight_take (weight_take),
    .weight_row  (weight_beat.kind == zm_prec_pkg::WEIGHT_ROW),
    .load_active (load_active),
    .job_take    (job_take),
    .job_count   (buf_jobs[load_buffer]),
    .fifo_push   (array_valid),
    .fifo_ready  (fifo_ready),
    .dl_ready    (dl_in.ready),
    .weight_ready(weight_in.ready),
    .dliq_valid  (dliq_out.valid),
    .event_valid (event_out.valid)
);
