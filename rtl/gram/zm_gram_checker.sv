// ============================================================================
// zm_gram_checker.sv : Gram unit handshake and credit assertions
// ============================================================================

module zm_gram_checker (
    input logic          clk,
    input logic          rst_n,
    input logic          ul_req_ready,
    input logic          dl_req_ready,
    input logic          ul_rows_ready,
    input logic          dl_rows_ready,
    input logic          gram_valid,
    input logic          gram_ready,
    input logic [1023:0] gram_data,
    input logic          spill_valid,
    input logic          spill_ready,
    input logic [1023:0] spill_data,
    input logic          store_req,
    input logic          store_gnt,
    input logic          row_issue,
    input logic          state,
    input logic          readout_push,
    input logic          readout_room,
    input logic          store_push,
    input logic          store_room,
    input logic          ul_accept,
    input logic          ul_empty_job,
    input logic          dl_accept,
    input logic          dl_empty_job,
    input logic          ul_row_issue,
    input logic          ul_weights_done,
    input logic          ul_entry_busy,
    input logic          noise_push,
    input logic          noise_room,
    input logic          queue_push,
    input logic          queue_room,
    input logic          cancel,
    input logic          cancel_noise,
    input logic          noise_end,
    input logic          granule_end,
    input logic          flight_start,
    input logic          flight_end,
    input logic [   2:0] flight_count
);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  assert property (@(posedge clk)
                   !rst_n |-> !ul_req_ready && !dl_req_ready && !ul_rows_ready && !dl_rows_ready)
  else $error("zm_gram: input ready during reset");

  assert property (@(posedge clk) !rst_n |-> !gram_valid && !spill_valid && !store_req)
  else $error("zm_gram: output valid during reset");

  // --------------------------------------------------------------------------
  // Output handshakes
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
                   gram_valid && !gram_ready |=> gram_valid && $stable(
      gram_data
  ))
  else $error("zm_gram: ul_out dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
                   spill_valid && !spill_ready |=> spill_valid && $stable(
      spill_data
  ))
  else $error("zm_gram: spill_out dropped or changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) store_req && !store_gnt |=> store_req)
  else $error("zm_gram: channel store request withdrawn");

  // --------------------------------------------------------------------------
  // Loader and queue credits
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) row_issue |-> state)
  else $error("zm_gram: row taken outside the row state");

  assert property (@(posedge clk) disable iff (!rst_n) ul_row_issue |-> ul_weights_done)
  else $error("zm_gram: uplink row issued before the weights of its job");

  assert property (@(posedge clk) disable iff (!rst_n) ul_accept |-> !ul_entry_busy)
  else $error("zm_gram: uplink job accepted into an entry in use");

  assert property (@(posedge clk) disable iff (!rst_n) noise_push |-> noise_room)
  else $error("zm_gram: noise beat pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_room)
  else $error("zm_gram: uplink row pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) readout_push |-> readout_room)
  else $error("zm_gram: Gram beat pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) store_push |-> store_room)
  else $error("zm_gram: store word pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n)
                   (ul_accept || dl_accept) |-> !(ul_accept && ul_empty_job)
                   && !(dl_accept && dl_empty_job))
  else $error("zm_gram: job with no granules accepted");

  // --------------------------------------------------------------------------
  // Ended requests
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) cancel |-> (cancel_noise ? noise_end : granule_end))
  else $error("zm_gram: request ended inside a granule or the noise beats");

  assert property (@(posedge clk) disable iff (!rst_n)
                   flight_end && !flight_start |-> flight_count != '0)
  else $error("zm_gram: uplink matrix read out that the array never took");

  assert property (@(posedge clk) disable iff (!rst_n)
                   flight_start && !flight_end |-> flight_count != '1)
  else $error("zm_gram: uplink matrix count in the array overflows");

endmodule

bind zm_gram zm_gram_checker u_zm_gram_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ul_req_ready   (ul_req.ready),
    .dl_req_ready   (dl_req.ready),
    .ul_rows_ready  (ul_rows.ready),
    .dl_rows_ready  (dl_rows.ready),
    .gram_valid     (ul_out.valid),
    .gram_ready     (ul_out.ready),
    .gram_data      (1024'(ul_out.data)),
    .spill_valid    (spill_out.valid),
    .spill_ready    (spill_out.ready),
    .spill_data     (1024'(spill_out.data)),
    .store_req      (chan_store.req),
    .store_gnt      (chan_store.gnt),
    .row_issue      (row_issue),
    .state          (state == LOAD_ROWS),
    .readout_push   (u_readout.stage2_valid),
    .readout_room   (u_readout.fifo_in_ready),
    .store_push     (u_store.push),
    .store_room     (u_store.fifo_in_ready),
    .ul_accept      (req_accept[0]),
    .ul_empty_job   (request[0].num_granules == '0),
    .dl_accept      (req_accept[1]),
    .dl_empty_job   (request[1].num_granules == '0),
    .ul_row_issue   (row_issue && client == 1'b0),
    .ul_weights_done(weights_done[issue_entry]),
    .ul_entry_busy  (ul_job_valid[alloc_entry]),
    .noise_push     (noise_take),
    .noise_room     (u_noise_queue.in_ready),
    .queue_push     (row_take),
    .queue_room     (u_row_queue.in_ready),
    .cancel         (take_cancel),
    .cancel_noise   (take_noise),
    .noise_end      (take_beat == NoiseBeatWidth'(NoiseBeats - 1)),
    .granule_end    (take_antenna == AntIdxWidth'(NUM_ANT - 1)),
    .flight_start   (flight_start),
    .flight_end     (flight_end),
    .flight_count   (ul_flight)
);
