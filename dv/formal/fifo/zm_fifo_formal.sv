// ============================================================================
// zm_fifo_formal.sv : FIFO order and flag proof harness
// ============================================================================

module zm_fifo_formal #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             watch
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  // Serial numbers wrap, and stay unambiguous while fewer than half are held
  localparam int unsigned SerialWidth = CountWidth + 1;

  logic                   in_ready;
  logic                   out_valid;
  logic [      WIDTH-1:0] out_data;
  logic [ CountWidth-1:0] count;

  zm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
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

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // --------------------------------------------------------------------------
  // Serial numbers of pushes and pops
  // --------------------------------------------------------------------------
  logic                   push;
  logic                   pop;
  logic [SerialWidth-1:0] pushed_q;
  logic [SerialWidth-1:0] popped_q;
  logic [SerialWidth-1:0] held;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;
  assign held = pushed_q - popped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      pushed_q <= pushed_q + SerialWidth'(push);
      popped_q <= popped_q + SerialWidth'(pop);
    end
  end

  // --------------------------------------------------------------------------
  // One watched entry
  // --------------------------------------------------------------------------
  // The solver picks any push to watch, so the checks below hold for every
  // entry: the n-th pop returns the n-th push.
  logic                   watching_q;
  logic [SerialWidth-1:0] watch_serial_q;
  logic [      WIDTH-1:0] watch_data_q;
  logic                   watch_head;

  assign watch_head = watching_q && (watch_serial_q == popped_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching_q <= 1'b0;
    end else if (!watching_q && push && watch) begin
      watching_q     <= 1'b1;
      watch_serial_q <= pushed_q;
      watch_data_q   <= in_data;
    end else if (watch_head && pop) begin
      watching_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      count_matches : assert (SerialWidth'(count) == held);
      count_bound : assert (32'(count) <= DEPTH);
      empty_flag : assert (out_valid == (count != '0));
      full_flag : assert (in_ready == (count != CountWidth'(DEPTH)));
      watch_held : assert (!watching_q || ((watch_serial_q - popped_q) < held));
      watch_order : assert (!watch_head || (out_valid && (out_data == watch_data_q)));
    end else begin
      reset_closed : assert (!in_ready);
    end
  end

endmodule
