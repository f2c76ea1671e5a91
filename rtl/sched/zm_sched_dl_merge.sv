// ============================================================================
// zm_sched_dl_merge.sv : uplink and downlink completion record merge
// ============================================================================

module zm_sched_dl_merge
  import zm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink   ul_cpl,
    zm_stream_if.sink   dl_cpl,
    zm_stream_if.source cpl
);

  // An offered record keeps the port until it is taken, and the other
  // source goes first after it when both wait
  logic owner_locked;
  logic owner_dl;
  logic prefer_dl;
  logic pick_dl;

  assign pick_dl = owner_locked ? owner_dl : dl_cpl.valid && (!ul_cpl.valid || prefer_dl);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_locked <= 1'b0;
      owner_dl     <= 1'b0;
      prefer_dl    <= 1'b0;
    end else begin
      owner_locked <= cpl.valid && !cpl.ready;
      owner_dl     <= pick_dl;
      if (cpl.valid && cpl.ready) prefer_dl <= !pick_dl;
    end
  end

  assign cpl.valid    = pick_dl ? dl_cpl.valid : ul_cpl.valid;
  assign cpl.data     = pick_dl ? dl_cpl.data : ul_cpl.data;
  assign cpl.last     = pick_dl ? dl_cpl.last : ul_cpl.last;
  assign ul_cpl.ready = !pick_dl && cpl.ready;
  assign dl_cpl.ready = pick_dl && cpl.ready;

endmodule
