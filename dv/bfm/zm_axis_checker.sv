// ============================================================================
// zm_axis_checker.sv : AXI4-Stream handshake assertions
// ============================================================================

module zm_axis_checker #(
    parameter int unsigned DATA_WIDTH = 512,
    parameter int unsigned KEEP_WIDTH = DATA_WIDTH / 8,
    parameter int unsigned USER_WIDTH = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  tvalid,
    input logic                  tready,
    input logic [DATA_WIDTH-1:0] tdata,
    input logic [KEEP_WIDTH-1:0] tkeep,
    input logic                  tlast,
    input logic [USER_WIDTH-1:0] tuser
);

  logic [DATA_WIDTH+KEEP_WIDTH+USER_WIDTH:0] payload;
  assign payload = {tdata, tkeep, tlast, tuser};

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("%m: tvalid unknown");

  ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tready))
  else $error("%m: tready unknown");

  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("%m: tvalid dropped before tready");

  payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(payload))
  else $error("%m: payload changed while stalled");

  payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(
      {tkeep, tlast, tuser}
  ))
  else $error("%m: sideband unknown while tvalid");

endmodule
