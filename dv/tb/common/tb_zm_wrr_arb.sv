// ============================================================================
// tb_zm_wrr_arb.sv : arbiter testbench for priority, share and suspension
// ============================================================================

module tb_arb_case #(
    parameter int unsigned NUM_REQ = 3
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned ShareWidth = 4;
  localparam int unsigned Last = NUM_REQ - 1;

  logic [   NUM_REQ-1:0] request;
  logic                  advance;
  logic [ShareWidth-1:0] share;
  logic                  suspend;
  logic [   NUM_REQ-1:0] grant;

  logic [   NUM_REQ-1:0] expected;
  int                    passed;
  int                    limit;
  int                    run_others;
  int                    last_grants;
  int                    other_grants;
  bit                    saturate;

  zm_wrr_arb #(
      .NUM_REQ    (NUM_REQ),
      .SHARE_WIDTH(ShareWidth)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .share  (share),
      .suspend(suspend),
      .grant  (grant)
  );

  task automatic report(string text);
    errors++;
    if (errors < 10) begin
      $display("ERROR arb %0d requesters at %0t: %s", NUM_REQ, $time, text);
    end
  endtask

  // --------------------------------------------------------------------------
  // Reference: priority unless the last requester has waited out its share
  // --------------------------------------------------------------------------
  always_comb begin
    limit    = (share == 0) ? 1 : int'(share);
    expected = '0;
    for (int i = 0; i < NUM_REQ; i++) begin
      if (request[i] && expected == '0) expected[i] = 1'b1;
    end
    if (request[Last] && !suspend && passed >= limit - 1) begin
      expected       = '0;
      expected[Last] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      passed <= 0;
    end else begin
      if (grant !== expected) begin
        report($sformatf(
               "request %b share %0d suspend %0d passed %0d: grant %b expected %b",
               request,
               share,
               suspend,
               passed,
               grant,
               expected
               ));
      end
      if (!request[Last] || suspend || (advance && grant[Last])) begin
        passed <= 0;
      end else if (advance && grant != '0) begin
        passed <= passed + 1;
      end
      if (saturate && advance) begin
        if (grant[Last]) begin
          if (run_others >= 0 && run_others != limit - 1) begin
            report($sformatf(
                   "share %0d: %0d grants to others before the last requester", limit, run_others));
          end
          run_others  <= 0;
          last_grants <= last_grants + 1;
        end else begin
          run_others   <= (run_others < 0) ? run_others : run_others + 1;
          other_grants <= other_grants + 1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  task automatic random_phase(int cycles, int suspend_percent);
    repeat (cycles) begin
      @(negedge clk);
      for (int i = 0; i < NUM_REQ; i++) begin
        if (advance && grant[i]) begin
          request[i] = ($urandom_range(99) < 40);
        end else if (!request[i]) begin
          request[i] = ($urandom_range(99) < 50);
        end else if ($urandom_range(99) < 3) begin
          request[i] = 1'b0;
        end
      end
      if ($urandom_range(99) < 10) begin
        suspend = ($urandom_range(99) < suspend_percent);
      end
      advance = ($urandom_range(99) < 75);
    end
  endtask

  // All requesters busy and every grant taken: the last one must see exactly
  // share - 1 grants to the others between its own. The run before its first
  // grant is partial and not counted.
  task automatic saturated_phase(int cycles);
    @(negedge clk);
    request = '1;
    suspend = 1'b0;
    advance = 1'b1;
    @(negedge clk);
    run_others   = -1;
    last_grants  = 0;
    other_grants = 0;
    saturate     = 1'b1;
    repeat (cycles) @(negedge clk);
    saturate = 1'b0;
    if (last_grants == 0) begin
      report($sformatf("share %0d: last requester never granted", limit));
    end
  endtask

  task automatic suspended_phase(int cycles);
    @(negedge clk);
    request = '1;
    suspend = 1'b1;
    repeat (cycles) begin
      @(negedge clk);
      advance = ($urandom_range(99) < 80);
      if (grant[Last]) report("last requester granted while suspended");
    end
    suspend = 1'b0;
  endtask

  initial begin
    done       = 1'b0;
    errors     = 0;
    request    = '0;
    advance    = 1'b0;
    suspend    = 1'b0;
    share      = '0;
    saturate   = 1'b0;
    run_others = 0;
    wait (rst_n);
    for (int n = 0; n < 16; n++) begin
      share = ShareWidth'(n);
      random_phase(300, 0);
      saturated_phase(20 * (n + 1));
      suspended_phase(40);
      random_phase(300, 20);
    end
    done = 1'b1;
    $display("arb %0d requesters: %0d errors", NUM_REQ, errors);
  end

endmodule

module tb_zm_wrr_arb;

  localparam int NumCases = 3;
  localparam int Watchdog = 100000;

  logic                clk;
  logic                rst_n;
  logic [NumCases-1:0] done;
  int                  errors[NumCases];
  int                  total;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

  tb_arb_case #(
      .NUM_REQ(2)
  ) u_two (
      .clk,
      .rst_n,
      .done  (done[0]),
      .errors(errors[0])
  );
  tb_arb_case #(
      .NUM_REQ(3)
  ) u_three (
      .clk,
      .rst_n,
      .done  (done[1]),
      .errors(errors[1])
  );
  tb_arb_case #(
      .NUM_REQ(5)
  ) u_five (
      .clk,
      .rst_n,
      .done  (done[2]),
      .errors(errors[2])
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
