// ============================================================================
// zm_wrr_arb_checker.sv : arbiter grant and share assertions
// ============================================================================

module zm_wrr_arb_checker #(
    parameter int unsigned NUM_REQ     = 3,
    parameter int unsigned SHARE_WIDTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [    NUM_REQ-1:0] request,
    input logic                   advance,
    input logic [SHARE_WIDTH-1:0] share,
    input logic                   suspend,
    input logic [    NUM_REQ-1:0] grant
);

  localparam int unsigned Last = NUM_REQ - 1;

  int unsigned others;
  int unsigned limit;

  // --------------------------------------------------------------------------
  // Grants to others while the last requester waits
  // --------------------------------------------------------------------------
  assign limit = (share == '0) ? 1 : int'(share);

  always_ff @(posedge clk) begin
    if (!rst_n || !request[Last] || suspend) begin
      others <= 0;
    end else if (advance && grant[Last]) begin
      others <= 0;
    end else if (advance && (grant != '0)) begin
      others <= others + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Grant shape
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("zm_wrr_arb: grant %b not one-hot", grant);

  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("zm_wrr_arb: grant %b without request %b", grant, request);

  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) |-> (grant != '0))
  else $error("zm_wrr_arb: requests %b left idle", request);

  // --------------------------------------------------------------------------
  // Share guarantee
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) request[Last] && !suspend |-> others < limit)
  else $error("zm_wrr_arb: last requester passed over %0d times with share %0d", others, limit);

  assert property (@(posedge clk) disable iff (!rst_n)
    request[Last] && !suspend && (others >= limit - 1) |-> grant[Last])
  else $error("zm_wrr_arb: last requester not granted after %0d grants to others", others);

endmodule

bind zm_wrr_arb zm_wrr_arb_checker #(
    .NUM_REQ    (NUM_REQ),
    .SHARE_WIDTH(SHARE_WIDTH)
) u_zm_wrr_arb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .share  (share),
    .suspend(suspend),
    .grant  (grant)
);
