// ============================================================================
// zm_demap_checker.sv : output stream and record-loss assertions
// ============================================================================

module zm_demap_checker
  import zm_pkg::*;
  import zm_demap_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       llr_valid,
    input logic       llr_ready,
    input logic       llr_last,
    input llr_beat_t  llr_data,
    input logic       soft_valid,
    input logic       soft_ready,
    input logic       soft_last,
    input soft_beat_t soft_data,
    input logic       delta_valid,
    input logic       delta_push [Lanes],
    input logic       delta_room [Lanes]
);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) !rst_n |-> !llr_valid && !soft_valid && !delta_valid)
  else $error("zm_demap: output offered during reset");

  // --------------------------------------------------------------------------
  // Stream stability
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
    llr_valid && !llr_ready |=> llr_valid && $stable(
      llr_data
  ) && $stable(
      llr_last
  ))
  else $error("zm_demap: llr_out changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    soft_valid && !soft_ready |=> soft_valid && $stable(
      soft_data
  ) && $stable(
      soft_last
  ))
  else $error("zm_demap: soft_out changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    llr_valid && !llr_last |-> llr_data.keep == '1)
  else $error("zm_demap: partial keep before the last beat");

  // --------------------------------------------------------------------------
  // Delta_p records
  // --------------------------------------------------------------------------
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) delta_push[lane] |-> delta_room[lane])
    else $error("zm_demap: Delta_p record of lane %0d lost", lane);
  end

endmodule

bind zm_demap zm_demap_checker u_zm_demap_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .llr_valid  (llr_out.valid),
    .llr_ready  (llr_out.ready),
    .llr_last   (llr_out.last),
    .llr_data   (llr_out.data),
    .soft_valid (soft_out.valid),
    .soft_ready (soft_out.ready),
    .soft_last  (soft_out.last),
    .soft_data  (soft_out.data),
    .delta_valid(delta_out.valid),
    .delta_push (delta_valid),
    .delta_room (unused_delta_room)
);
