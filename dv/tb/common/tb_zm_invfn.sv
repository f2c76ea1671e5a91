// ============================================================================
// tb_zm_invfn.sv : reciprocal or inverse square root sweep testbench
// ============================================================================

module tb_zm_invfn
  import zm_pkg::*;
#(
    parameter bit RSQRT = 1'b0
);

  localparam int unsigned TagWidth = 20;
  localparam int Watchdog = 400000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [TagWidth-1:0] in_tag;
  ufloat_t in_value;
  logic out_valid;
  logic [TagWidth-1:0] out_tag;
  ufloat_t out_value;
  logic out_zero;

  ufloat_t inputs[$];
  int send_cycle[$];
  int cycle;
  int sent;
  int received;
  int errors;
  int file;
  int latency;
  bit reset_seen;
  logic signed [7:0] edges[8] = '{
      -8'sd128,
      -8'sd127,
      -8'sd113,
      -8'sd112,
      8'sd62,
      8'sd63,
      8'sd126,
      8'sd127
  };

  // Mutant runs end at the first failing check
  bit stop_on_fail;

  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(errors) begin
    if (stop_on_fail && errors != 0) begin
      $display("TEST FAILED stopped at the first failing check");
      $finish;
    end
  end

  if (RSQRT) begin : g_rsqrt
    zm_rsqrt #(
        .TAG_WIDTH(TagWidth)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_tag   (in_tag),
        .in_value (in_value),
        .out_valid(out_valid),
        .out_tag  (out_tag),
        .out_value(out_value),
        .out_zero (out_zero)
    );
    assign latency = u_dut.LATENCY;
  end else begin : g_recip
    zm_recip #(
        .TAG_WIDTH(TagWidth)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_tag   (in_tag),
        .in_value (in_value),
        .out_valid(out_valid),
        .out_tag  (out_tag),
        .out_value(out_value),
        .out_zero (out_zero)
    );
    assign latency = u_dut.LATENCY;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

  task automatic report(string text);
    errors++;
    if (errors < 10) begin
      $display("ERROR at %0t: %s", $time, text);
    end
  endtask

  // --------------------------------------------------------------------------
  // Capture: order, latency, and the result file for the checker
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    ufloat_t sample;
    if (!rst_n) begin
      cycle = 0;
      if (reset_seen && out_valid) report("out_valid during reset");
      reset_seen = 1'b1;
    end else begin
      cycle++;
      if (out_valid) begin
        if (inputs.size() == 0) begin
          report("unexpected output");
        end else begin
          sample = inputs.pop_front();
          if (cycle - send_cycle.pop_front() != latency) begin
            report("latency differs from LATENCY");
          end
          if (out_tag != TagWidth'(received)) begin
            report($sformatf("tag %0d expected %0d", out_tag, received));
          end
          $fwrite(file, "%0d %0d %0d %0d %0d\n", sample.mant, sample.exp, out_value.mant,
                  out_value.exp, out_zero);
          received++;
        end
      end
      if (in_valid) begin
        inputs.push_back(in_value);
        send_cycle.push_back(cycle);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  task automatic send(logic [15:0] mant, logic signed [7:0] exponent);
    @(negedge clk);
    while ($urandom_range(
        15
    ) == 0) begin
      in_valid = 1'b0;
      in_value = ufloat_t'($urandom());
      @(negedge clk);
    end
    in_valid      = 1'b1;
    in_tag        = TagWidth'(sent);
    in_value.mant = mant;
    in_value.exp  = exponent;
    sent++;
  endtask

  initial begin
    errors   = 0;
    sent     = 0;
    received = 0;
    in_valid = 1'b0;
    in_tag   = '0;
    in_value = '0;
    file     = $fopen(RSQRT ? "rsqrt_out.txt" : "recip_out.txt", "w");
    rst_n    = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Every mantissa with an even and an odd exponent
    for (int exponent = 0; exponent < 2; exponent++) begin
      for (int mant = 0; mant < 65536; mant++) begin
        send(16'(mant), 8'(exponent));
      end
    end

    // Exponent range ends with a spread of mantissas
    foreach (edges[i]) begin
      for (int mant = 0; mant < 65536; mant += 251) begin
        send(16'(mant), edges[i]);
      end
      send(16'h0001, edges[i]);
      send(16'h8000, edges[i]);
      send(16'hffff, edges[i]);
    end

    @(negedge clk);
    in_valid = 1'b0;
    repeat (latency + 4) @(negedge clk);
    if (received != sent) report($sformatf("sent %0d, received %0d", sent, received));
    $fclose(file);
    $display("%s: %0d results written, latency %0d", RSQRT ? "rsqrt" : "recip", received, latency);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
