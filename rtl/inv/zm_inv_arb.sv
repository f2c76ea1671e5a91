// ============================================================================
// zm_inv_arb.sv : inverter request arbiter over startable requests
// ============================================================================

module zm_inv_arb #(
    parameter int unsigned NUM_REQ     = 3,
    parameter int unsigned SHARE_WIDTH = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [    NUM_REQ-1:0] request,
    input  logic [    NUM_REQ-1:0] offer,
    input  logic                   advance,
    input  logic [SHARE_WIDTH-1:0] share,
    input  logic                   suspend,
    output logic [    NUM_REQ-1:0] grant
);

  localparam int unsigned Last = NUM_REQ - 1;

  logic [    NUM_REQ-1:0] priority_grant;
  logic [SHARE_WIDTH-1:0] share_limit;
  logic [SHARE_WIDTH-1:0] passed_q;
  logic                   waiting;
  logic                   forced;

  // --------------------------------------------------------------------------
  // Fixed priority over the offered requests, index 0 first
  // --------------------------------------------------------------------------
  always_comb begin
    priority_grant = '0;
    for (int i = NUM_REQ - 1; i >= 0; i--) begin
      if (offer[i]) begin
        priority_grant = '0;
        priority_grant[i] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Guarantee for the last requester
  // --------------------------------------------------------------------------
  // passed_q counts grants to the others while the last request is valid,
  // offered or not, and forces it only once it is offered again
  assign share_limit = (share == '0) ? '0 : share - 1'b1;
  assign waiting     = request[Last] && !suspend;
  assign forced      = waiting && offer[Last] && (passed_q >= share_limit);

  always_comb begin
    grant = priority_grant;
    if (forced) begin
      grant       = '0;
      grant[Last] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (!waiting || (advance && grant[Last])) begin
      passed_q <= '0;
    end else if (advance && (grant != '0) && (passed_q != '1)) begin
      passed_q <= passed_q + 1'b1;
    end
  end

endmodule
