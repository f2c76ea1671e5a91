// ============================================================================
// zm_fifo_checker.sv : FIFO occupancy and handshake assertions
// ============================================================================

module zm_fifo_checker #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("zm_fifo: in_ready asserted during reset");

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("zm_fifo: count %0d above depth", count);

  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < CountWidth'(DEPTH))
  else $error("zm_fifo: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("zm_fifo: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != CountWidth'(DEPTH)))
  else $error("zm_fifo: in_ready does not match count");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0))
  else $error("zm_fifo: out_valid does not match count");

  assert property (@(posedge clk) disable iff (!rst_n) ##1 count == $past(
      count
  ) + CountWidth'($past(
      push
  )) - CountWidth'($past(
      pop
  )))
  else $error("zm_fifo: count does not follow push and pop");

  // --------------------------------------------------------------------------
  // Output handshake
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("zm_fifo: head changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data))
  else $error("zm_fifo: unknown head data");

endmodule

bind zm_fifo zm_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_zm_fifo_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
