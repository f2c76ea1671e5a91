// ============================================================================
// zm_demap.sv : two-lane soft demapper with LLR block output
// ============================================================================

module zm_demap
  import zm_pkg::*;
  import zm_demap_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          zm_stream_if.sink   first_in,
          zm_stream_if.sink   feedback_in,
          zm_stream_if.source llr_out,
          zm_stream_if.source soft_out,
          zm_stream_if.source delta_out
);

  localparam int unsigned DeltaFifoDepth = 4;

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  logic                           soft_valid   [Lanes];
  logic                           soft_ready   [Lanes];
  logic                           soft_last    [Lanes];
  soft_beat_t                     soft_data    [Lanes];
  logic                           delta_valid  [Lanes];
  delta_rec_t                     delta_record [Lanes];
  logic                           block_ready  [Lanes];
  block_desc_t                    block_head   [Lanes];
  logic                           release_block[Lanes];
  logic                           rd_en        [Lanes];
  logic        [BufAddrWidth-1:0] rd_addr      [Lanes];
  logic        [   AxisWidth-1:0] rd_data      [Lanes];

  zm_demap_lane u_lane0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .sym_in       (first_in),
      .soft_valid   (soft_valid[0]),
      .soft_ready   (soft_ready[0]),
      .soft_last    (soft_last[0]),
      .soft_data    (soft_data[0]),
      .delta_valid  (delta_valid[0]),
      .delta_record (delta_record[0]),
      .block_ready  (block_ready[0]),
      .block_head   (block_head[0]),
      .release_block(release_block[0]),
      .rd_en        (rd_en[0]),
      .rd_addr      (rd_addr[0]),
      .rd_data      (rd_data[0])
  );

  zm_demap_lane u_lane1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .sym_in       (feedback_in),
      .soft_valid   (soft_valid[1]),
      .soft_ready   (soft_ready[1]),
      .soft_last    (soft_last[1]),
      .soft_data    (soft_data[1]),
      .delta_valid  (delta_valid[1]),
      .delta_record (delta_record[1]),
      .block_ready  (block_ready[1]),
      .block_head   (block_head[1]),
      .release_block(release_block[1]),
      .rd_en        (rd_en[1]),
      .rd_addr      (rd_addr[1]),
      .rd_data      (rd_data[1])
  );

  // --------------------------------------------------------------------------
  // LLR output
  // --------------------------------------------------------------------------
  zm_demap_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .block_ready  (block_ready),
      .block_head   (block_head),
      .release_block(release_block),
      .rd_en        (rd_en),
      .rd_addr      (rd_addr),
      .rd_data      (rd_data),
      .llr_out      (llr_out)
  );

  // --------------------------------------------------------------------------
  // Soft symbol merge at block boundaries
  // --------------------------------------------------------------------------
  logic soft_locked_q;
  logic soft_sel_q;
  logic soft_prev_q;
  logic soft_grant;
  logic soft_fire;

  always_comb begin
    if (soft_locked_q) begin
      soft_grant = soft_sel_q;
    end else if (soft_valid[0] && soft_valid[1]) begin
      soft_grant = !soft_prev_q;
    end else begin
      soft_grant = soft_valid[1];
    end
  end

  assign soft_out.valid = soft_valid[soft_grant] && rst_n;
  assign soft_out.last  = soft_last[soft_grant];
  assign soft_out.data  = soft_data[soft_grant];
  assign soft_fire      = soft_out.valid && soft_out.ready;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      soft_ready[lane] = soft_out.ready && rst_n && (soft_grant == lane[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_locked_q <= 1'b0;
      soft_sel_q    <= 1'b0;
      soft_prev_q   <= 1'b1;
    end else if (soft_fire) begin
      soft_locked_q <= !soft_out.last;
      soft_sel_q    <= soft_grant;
      if (soft_out.last) begin
        soft_prev_q <= soft_grant;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Delta_p records, lane 1 first
  // --------------------------------------------------------------------------
  logic                                      delta_fifo_valid  [Lanes];
  logic                                      delta_fifo_ready  [Lanes];
  logic                                      unused_delta_room [Lanes];
  logic       [$clog2(DeltaFifoDepth+1)-1:0] unused_delta_count[Lanes];
  delta_rec_t                                delta_fifo_data   [Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_delta
    zm_fifo #(
        .WIDTH($bits(delta_rec_t)),
        .DEPTH(DeltaFifoDepth)
    ) u_delta_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (delta_valid[lane]),
        .in_ready (unused_delta_room[lane]),
        .in_data  (delta_record[lane]),
        .out_valid(delta_fifo_valid[lane]),
        .out_ready(delta_fifo_ready[lane]),
        .out_data (delta_fifo_data[lane]),
        .count    (unused_delta_count[lane])
    );
  end

  assign delta_out.valid     = (delta_fifo_valid[0] || delta_fifo_valid[1]) && rst_n;
  assign delta_out.last      = 1'b1;
  assign delta_out.data      = delta_fifo_valid[1] ? delta_fifo_data[1] : delta_fifo_data[0];
  assign delta_fifo_ready[1] = delta_out.ready && rst_n;
  assign delta_fifo_ready[0] = delta_out.ready && rst_n && !delta_fifo_valid[1];

endmodule
