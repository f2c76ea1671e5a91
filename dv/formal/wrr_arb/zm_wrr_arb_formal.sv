// ============================================================================
// zm_wrr_arb_formal.sv : arbiter share and wait proof harness
// ============================================================================

module zm_wrr_arb_formal #(
    parameter int unsigned NUM_REQ     = 3,
    parameter int unsigned SHARE_WIDTH = 4,
    parameter bit          FIXED_SHARE = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [    NUM_REQ-1:0] request,
    input logic                   advance,
    input logic [SHARE_WIDTH-1:0] share,
    input logic                   suspend
);

  localparam int unsigned Last = NUM_REQ - 1;
  // A granted request is taken within this many cycles
  localparam int unsigned MaxStall = 2;
  localparam int unsigned MaxShare = (1 << SHARE_WIDTH) - 1;
  localparam int unsigned WaitLimit = MaxShare * (MaxStall + 1);
  localparam int unsigned WaitWidth = $clog2(WaitLimit + 2);

  logic [NUM_REQ-1:0] grant;

  zm_wrr_arb #(
      .NUM_REQ    (NUM_REQ),
      .SHARE_WIDTH(SHARE_WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .advance(advance),
      .share  (share),
      .suspend(suspend),
      .grant  (grant)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  logic       started_q = 1'b0;
  logic       waiting;
  logic       waiting_q;
  logic [1:0] stall_q;

  assign waiting = request[Last] && !suspend;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    waiting_q <= rst_n && waiting && !(advance && grant[Last]);
    if (!rst_n || (grant == '0) || advance) begin
      stall_q <= '0;
    end else begin
      stall_q <= stall_q + 2'd1;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    // Only a granted request is taken
    assume (!advance || (grant != '0));
    assume (32'(stall_q) < MaxStall || advance);
  end

  // The share changes only while the last requester does not wait
  if (FIXED_SHARE) begin : g_fixed_share
    logic [SHARE_WIDTH-1:0] share_q;

    always_ff @(posedge clk) share_q <= share;

    always_comb begin
      if (started_q && waiting_q) begin
        assume (share == share_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Grants to others and cycles waited
  // --------------------------------------------------------------------------
  logic [SHARE_WIDTH:0] others_q;
  logic [WaitWidth-1:0] waited_q;
  logic [SHARE_WIDTH:0] limit;

  assign limit = (share == '0) ? (SHARE_WIDTH + 1)'(1) : (SHARE_WIDTH + 1)'(share);

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting || (advance && grant[Last])) begin
      others_q <= '0;
      waited_q <= '0;
    end else begin
      if (advance && (others_q != '1)) begin
        others_q <= others_q + 1'b1;
      end
      if (waited_q != '1) begin
        waited_q <= waited_q + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      grant_onehot : assert ((grant & (grant - 1'b1)) == '0);
      grant_requested : assert ((grant & ~request) == '0);
      grant_busy : assert ((request == '0) || (grant != '0));
      share_forced : assert (!waiting || (others_q < limit - 1'b1) || grant[Last]);
      if (FIXED_SHARE) begin
        share_bound : assert (!waiting || (others_q < limit));
        wait_bound : assert (!waiting || (32'(waited_q) < 32'(limit) * (MaxStall + 1)));
      end
    end
  end

endmodule
