// ============================================================================
// zm_inv_arb_checker.sv : inverter arbiter grant and share assertions
// ============================================================================

module zm_inv_arb_checker #(
    parameter int unsigned NUM_REQ     = 3,
    parameter int unsigned SHARE_WIDTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [    NUM_REQ-1:0] request,
    input logic [    NUM_REQ-1:0] offer,
    input logic                   advance,
    input logic [SHARE_WIDTH-1:0] share,
    input logic                   suspend,
    input logic [    NUM_REQ-1:0] grant
);

  localparam int unsigned Last = NUM_REQ - 1;

  int unsigned others;
  int unsigned limit;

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
  assert property (@(posedge clk) disable iff (!rst_n) (offer & ~request) == '0)
  else $error("zm_inv_arb: offer %b without request %b", offer, request);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("zm_inv_arb: grant %b not one-hot", grant);

  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~offer) == '0)
  else $error("zm_inv_arb: grant %b to a request that cannot start, offer %b", grant, offer);

  assert property (@(posedge clk) disable iff (!rst_n) (offer != '0) |-> (grant != '0))
  else $error("zm_inv_arb: offered requests %b left idle", offer);

  // --------------------------------------------------------------------------
  // Share guarantee
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
                   offer[Last] && !suspend && (others >= limit - 1) |-> grant[Last])
  else $error("zm_inv_arb: offered last request not granted after %0d grants to others", others);

  assert property (@(posedge clk) disable iff (!rst_n)
                   grant[Last] && ((offer & ~grant) != '0) && !suspend |-> others >= limit - 1)
  else $error("zm_inv_arb: last request granted ahead of others after %0d grants", others);

endmodule

bind zm_inv_arb zm_inv_arb_checker #(
    .NUM_REQ    (NUM_REQ),
    .SHARE_WIDTH(SHARE_WIDTH)
) u_zm_inv_arb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .offer  (offer),
    .advance(advance),
    .share  (share),
    .suspend(suspend),
    .grant  (grant)
);
