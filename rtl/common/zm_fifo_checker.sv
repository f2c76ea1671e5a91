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
    input logic [          WIDTH-1:0] in_data,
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
  // Order, loss and duplication
  // --------------------------------------------------------------------------
  // Pushes and pops are numbered, and the first push after the last watched
  // pop is watched until its own pop, which must return its data. These are
  // the properties of the FIFO proof. The pick takes no random number, so the
  // checker leaves the testbench's random sequence as it is.
  localparam int unsigned SerialWidth = CountWidth + 1;

  logic [SerialWidth-1:0] pushed_q;
  logic [SerialWidth-1:0] popped_q;
  logic                   watching_q;
  logic [SerialWidth-1:0] watch_serial_q;
  logic [      WIDTH-1:0] watch_data_q;
  logic                   watch_head;

  assign watch_head = watching_q && (watch_serial_q == popped_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_q   <= '0;
      popped_q   <= '0;
      watching_q <= 1'b0;
    end else begin
      pushed_q <= pushed_q + SerialWidth'(push);
      popped_q <= popped_q + SerialWidth'(pop);
      if (!watching_q && push) begin
        watching_q     <= 1'b1;
        watch_serial_q <= pushed_q;
        watch_data_q   <= in_data;
      end else if (watch_head && pop) begin
        watching_q <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) SerialWidth'(count) == pushed_q - popped_q)
  else $error("zm_fifo: count %0d against %0d pushes and %0d pops", count, pushed_q, popped_q);

  assert property (@(posedge clk) disable iff (!rst_n)
    watching_q |-> (watch_serial_q - popped_q) < (pushed_q - popped_q))
  else $error("zm_fifo: watched entry lost");

  assert property (@(posedge clk) disable iff (!rst_n)
    watch_head |-> out_valid && (out_data == watch_data_q))
  else $error("zm_fifo: head is not entry %0d", watch_serial_q);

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
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
