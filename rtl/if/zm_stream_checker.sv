// ============================================================================
// zm_stream_checker.sv : handshake rules of every unit stream
// ============================================================================

interface zm_stream_checker #(
  parameter int unsigned WIDTH = 1
) (
  input logic             clk,
  input logic             rst_n,
  input logic             valid,
  input logic             ready,
  input logic             last,
  input logic [WIDTH-1:0] data
);

  // Control known out of reset
  a_valid_known: assert property (
    @(posedge clk) disable iff (!rst_n) !$isunknown(valid)
  );

  a_ready_known: assert property (
    @(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(ready)
  );

  // Offer held until taken
  a_valid_held: assert property (
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid
  );

  a_payload_stable: assert property (
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data) && $stable(last)
  );

  a_payload_known: assert property (
    @(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(last)
  );

endinterface

bind zm_stream_if zm_stream_checker #(
  .WIDTH($bits(data))
) u_stream_checker (
  .clk  (clk),
  .rst_n(rst_n),
  .valid(valid),
  .ready(ready),
  .last (last),
  .data (data)
);
