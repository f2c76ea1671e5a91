// ============================================================================
// zm_dma_rd_share_checker.sv : reorder slot share assertions
// ============================================================================

module zm_dma_rd_share_checker
  import zm_pkg::*;
  import zm_dma_pkg::*;
#(
    parameter int unsigned COUNT_WIDTH      = 6,
    parameter int unsigned RELOAD_SLOTS     = 8,
    parameter int unsigned DOWNLINK_RESERVE = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [    RobSlots-1:0] free_q,
    input logic [ COUNT_WIDTH-1:0] free_count,
    input logic [ COUNT_WIDTH-1:0] held      [NumRdClients],
    input logic [NumRdClients-1:0] offer,
    input logic [NumRdClients-1:0] may_take,
    input logic [NumRdClients-1:0] ar_grant
);

  localparam int unsigned Reload = int'(RD_SPILL);
  localparam int unsigned Downlink = int'(RD_DL_CHAN);

  int unsigned held_sum;
  int unsigned reserve;
  int unsigned others_since_downlink;

  always_comb begin
    held_sum = 0;
    for (int c = 0; c < NumRdClients; c++) held_sum += int'(held[c]);
  end

  assign reserve = (int'(held[Downlink]) >= DOWNLINK_RESERVE)
                 ? 0 : DOWNLINK_RESERVE - int'(held[Downlink]);

  // --------------------------------------------------------------------------
  // Slot counts
  // --------------------------------------------------------------------------
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) == $countones(free_q))
  else $error("zm_dma_rd_mgr: free count %0d, free slots %0d", free_count, $countones(free_q));

  a_held_sum :
  assert property (@(posedge clk) disable iff (!rst_n) held_sum + int'(free_count) == RobSlots)
  else $error("zm_dma_rd_mgr: %0d slots held and %0d free", held_sum, free_count);

  // --------------------------------------------------------------------------
  // Shares
  // --------------------------------------------------------------------------
  a_reload_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(held[Reload]) <= RELOAD_SLOTS)
  else $error("zm_dma_rd_mgr: Gram reloads hold %0d slots", held[Reload]);

  a_downlink_reserve :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count) >= reserve)
  else $error("zm_dma_rd_mgr: %0d slots free below the downlink reserve %0d", free_count, reserve);

  a_grant_may_take :
  assert property (@(posedge clk) disable iff (!rst_n) (ar_grant & ~(offer & may_take)) == '0)
  else
    $error(
        "zm_dma_rd_mgr: grant %b outside the offers %b that may take a slot",
        ar_grant,
        offer & may_take
    );

  a_downlink_may_take :
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(held[Downlink]) < DOWNLINK_RESERVE |-> may_take[Downlink])
  else $error("zm_dma_rd_mgr: downlink channel reads below their reserve find no slot");

  // At most one burst of each other client between two of the downlink's
  always_ff @(posedge clk) begin
    if (!rst_n || !offer[Downlink] || !may_take[Downlink] || ar_grant[Downlink]) begin
      others_since_downlink <= 0;
    end else if (ar_grant != '0) begin
      others_since_downlink <= others_since_downlink + 1;
    end
  end

  a_downlink_turn :
  assert property (@(posedge clk) disable iff (!rst_n) others_since_downlink <= NumRdClients - 1)
  else
    $error(
        "zm_dma_rd_mgr: %0d bursts of other clients while the downlink offered",
        others_since_downlink
    );

endmodule

bind zm_dma_rd_mgr zm_dma_rd_share_checker #(
    .COUNT_WIDTH     (CountWidth),
    .RELOAD_SLOTS    (ReloadSlots),
    .DOWNLINK_RESERVE(DownlinkReserve)
) u_rd_share_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .free_q    (free_q),
    .free_count(free_count_q),
    .held      (held_q),
    .offer     (offer),
    .may_take  (may_take),
    .ar_grant  (ar_grant)
);
