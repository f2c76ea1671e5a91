// ============================================================================
// tb_zm_fifo.sv : FIFO testbench with scoreboard and mid-traffic reset
// ============================================================================

module tb_fifo_case #(
    parameter int unsigned WIDTH = 16,
    parameter int unsigned DEPTH = 8
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic                  rst_n;
  logic                  in_valid;
  logic                  in_ready;
  logic [     WIDTH-1:0] in_data;
  logic                  out_valid;
  logic                  out_ready;
  logic [     WIDTH-1:0] out_data;
  logic [CountWidth-1:0] count;

  logic [     WIDTH-1:0] model                [$];
  int                    push_percent;
  int                    pop_percent;
  int                    pops;
  int                    pushes;
  bit                    saw_full;
  bit                    saw_empty_after_full;

  zm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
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

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  task automatic report(string text);
    errors++;
    if (errors < 10) begin
      $display("ERROR fifo %0dx%0d at %0t: %s", WIDTH, DEPTH, $time, text);
    end
  endtask

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      model.delete();
      if (in_ready) report("in_ready during reset");
    end else begin
      if (count != CountWidth'(model.size())) begin
        report($sformatf("count %0d, model holds %0d", count, model.size()));
      end
      if (in_ready != (model.size() < DEPTH)) begin
        report($sformatf("in_ready %0d with %0d entries", in_ready, model.size()));
      end
      if (out_valid && model.size() == 0) begin
        report("out_valid while empty");
      end
      if (!out_valid && model.size() != 0) begin
        report("out_valid low while not empty");
      end
      if (count == CountWidth'(DEPTH)) saw_full = 1'b1;
      if (saw_full && count == 0) saw_empty_after_full = 1'b1;
      if (out_valid && out_ready) begin
        pops++;
        if (model.size() != 0) begin
          if (out_data !== model[0]) begin
            report($sformatf("popped %h expected %h", out_data, model[0]));
          end
          void'(model.pop_front());
        end
      end
      if (in_valid && in_ready) begin
        pushes++;
        model.push_back(in_data);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  task automatic traffic(int cycles, int push_rate, int pop_rate);
    push_percent = push_rate;
    pop_percent  = pop_rate;
    repeat (cycles) @(negedge clk);
  endtask

  always @(negedge clk) begin
    if (!(in_valid && !in_ready) || ($urandom_range(99) < 5)) begin
      in_valid = ($urandom_range(99) < push_percent);
      in_data  = random_word();
    end
    out_ready = ($urandom_range(99) < pop_percent);
  end

  initial begin
    int full_rate_pops;
    done                 = 1'b0;
    errors               = 0;
    pops                 = 0;
    pushes               = 0;
    saw_full             = 1'b0;
    saw_empty_after_full = 1'b0;
    push_percent         = 0;
    pop_percent          = 0;
    in_valid             = 1'b0;
    out_ready            = 1'b0;
    in_data              = '0;
    rst_n                = 1'b0;
    repeat (3) @(negedge clk);

    // Push in the first cycle after reset
    rst_n        = 1'b1;
    push_percent = 100;
    @(negedge clk);
    if (pushes != 1) report("push in the first cycle after reset not taken");

    // Fill, drain, mixed
    traffic(4 * DEPTH + 50, 90, 20);
    traffic(4 * DEPTH + 50, 10, 90);
    traffic(2000, 50, 50);
    traffic(500, 70, 60);
    traffic(500, 60, 70);

    // Full rate
    traffic(DEPTH + 20, 100, 0);
    full_rate_pops = pops;
    traffic(400, 100, 100);

    // in_ready follows !full, so a one-entry FIFO alternates push and pop
    if ((DEPTH > 1) ? (pops - full_rate_pops < 398) : (pops - full_rate_pops != 200)) begin
      report($sformatf("%0d pops in 400 full-rate cycles", pops - full_rate_pops));
    end

    // Reset in mid-traffic, then push in the first cycle after it
    traffic(DEPTH / 2 + 3, 80, 30);
    rst_n = 1'b0;
    traffic(3, 80, 80);
    rst_n = 1'b1;
    push_percent = 100;
    pushes = 0;
    @(negedge clk);
    if (pushes != 1) report("push in the first cycle after the second reset not taken");
    traffic(1000, 50, 50);
    traffic(4 * DEPTH + 50, 0, 100);
    if (count != 0 || out_valid) report("not empty after drain");

    if (!saw_full) report("never full");
    if (!saw_empty_after_full) report("never empty after full");
    done = 1'b1;
    $display("fifo %0dx%0d: %0d pops, %0d errors", WIDTH, DEPTH, pops, errors);
  end

endmodule

module tb_zm_fifo;

  localparam int NumCases = 5;
  localparam int Watchdog = 100000;

  logic                clk;
  logic [NumCases-1:0] done;
  int                  errors[NumCases];
  int                  total;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

  // Flop storage at several depths, then RAM storage
  tb_fifo_case #(
      .WIDTH(16),
      .DEPTH(8)
  ) u_flop8 (
      .clk,
      .done  (done[0]),
      .errors(errors[0])
  );
  tb_fifo_case #(
      .WIDTH(8),
      .DEPTH(1)
  ) u_flop1 (
      .clk,
      .done  (done[1]),
      .errors(errors[1])
  );
  tb_fifo_case #(
      .WIDTH(33),
      .DEPTH(5)
  ) u_flop5 (
      .clk,
      .done  (done[2]),
      .errors(errors[2])
  );
  tb_fifo_case #(
      .WIDTH(72),
      .DEPTH(100)
  ) u_ram100 (
      .clk,
      .done  (done[3]),
      .errors(errors[3])
  );
  tb_fifo_case #(
      .WIDTH(64),
      .DEPTH(128)
  ) u_ram128 (
      .clk,
      .done  (done[4]),
      .errors(errors[4])
  );

  initial begin
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
    $finish;
  end

endmodule
