// ============================================================================
// zm_dma_split.sv : request to AXI burst splitter
// ============================================================================

module zm_dma_split
  import zm_pkg::*;
  import zm_dma_pkg::*;
#(
    parameter int unsigned TAG_WIDTH = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                    req_valid,
    output logic                    req_ready,
    input  logic [AxiAddrWidth-1:0] req_addr,
    input  logic [             7:0] req_beats,
    input  logic [   TAG_WIDTH-1:0] req_tag,
    input  logic                    cut,

    output logic                     burst_valid,
    input  logic                     burst_grant,
    output logic [BeatAddrWidth-1:0] burst_addr,
    output logic [              4:0] burst_beats,
    output logic                     burst_last,
    output logic [    TAG_WIDTH-1:0] burst_tag,

    output logic       done_valid,
    output logic [4:0] done_bursts,
    output logic       done_cut
);

  logic                     busy_q;
  logic                     offer_q;
  logic [BeatAddrWidth-1:0] addr_q;
  logic                     carry_q;
  logic [             32:0] low_sum;
  logic [              8:0] remain_q;
  logic [              4:0] beats_q;
  logic [              4:0] bursts_q;
  logic [    TAG_WIDTH-1:0] tag_q;
  logic [              6:0] to_page;
  logic [              8:0] limit;
  logic                     accept;
  logic                     take;
  logic                     final_burst;
  logic                     cut_busy;
  logic                     cut_new;

  assign req_ready   = rst_n && !busy_q;
  assign accept      = req_valid && req_ready;
  assign take        = burst_valid && burst_grant;
  assign final_burst = (remain_q == 9'(beats_q));
  assign cut_busy    = cut && busy_q;
  assign cut_new     = cut && accept;

  // --------------------------------------------------------------------------
  // Next burst length
  // --------------------------------------------------------------------------
  // Beats left in the 4 KB page of the current address
  assign to_page     = 7'd64 - 7'(addr_q[5:0]);
  assign limit       = (to_page < 7'(MaxBurstBeats)) ? 9'(to_page) : 9'(MaxBurstBeats);

  // --------------------------------------------------------------------------
  // Request state
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      offer_q  <= 1'b0;
      bursts_q <= '0;
    end else begin
      if (cut_busy) begin
        busy_q  <= 1'b0;
        offer_q <= 1'b0;
      end else if (accept && !cut) begin
        busy_q   <= 1'b1;
        offer_q  <= 1'b0;
        bursts_q <= '0;
      end else if (busy_q && !offer_q) begin
        offer_q <= 1'b1;
      end else if (take) begin
        offer_q  <= 1'b0;
        bursts_q <= bursts_q + 1'b1;
        if (final_burst) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // The address advances in two halves, the low 32 bits when a burst is taken
  // and the carry into the upper bits in the following length cycle, which
  // keeps each stage to one 32-bit add
  assign low_sum = {1'b0, addr_q[31:0]} + 33'(beats_q);

  always_ff @(posedge clk) begin
    if (accept) begin
      addr_q   <= req_addr[AxiAddrWidth-1:6];
      carry_q  <= 1'b0;
      remain_q <= (req_beats == 8'd0) ? 9'd256 : 9'(req_beats);
      tag_q    <= req_tag;
    end else if (busy_q && !offer_q) begin
      beats_q <= (remain_q < limit) ? 5'(remain_q) : 5'(limit);
      carry_q <= 1'b0;
      addr_q[BeatAddrWidth-1:32] <= addr_q[BeatAddrWidth-1:32] + (BeatAddrWidth - 32)'(carry_q);
    end else if (take) begin
      addr_q[31:0] <= low_sum[31:0];
      carry_q      <= low_sum[32];
      remain_q     <= remain_q - 9'(beats_q);
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign burst_valid = offer_q && !cut;
  assign burst_addr  = addr_q;
  assign burst_beats = beats_q;
  assign burst_last  = final_burst;
  assign burst_tag   = tag_q;

  assign done_valid  = (take && final_burst) || cut_busy || cut_new;
  assign done_bursts = cut_new ? 5'd0 : bursts_q + 5'(take);
  assign done_cut    = cut_busy || cut_new;

  logic unused_split;
  assign unused_split = ^req_addr[5:0];

endmodule
