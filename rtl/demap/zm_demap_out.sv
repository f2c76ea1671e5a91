// ============================================================================
// zm_demap_out.sv : LLR block reader and output stream
// ============================================================================

module zm_demap_out
  import zm_pkg::*;
  import zm_demap_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lane block stores
    input  logic                           block_ready  [Lanes],
    input  block_desc_t                    block_head   [Lanes],
    output logic                           release_block[Lanes],
    output logic                           rd_en        [Lanes],
    output logic        [BufAddrWidth-1:0] rd_addr      [Lanes],
    input  logic        [   AxisWidth-1:0] rd_data      [Lanes],

    zm_stream_if.source llr_out
);

  localparam int unsigned SpaceWidth = $clog2(OutFifoDepth + 1);
  localparam int unsigned OutWidth = $bits(llr_beat_t) + 1;

  // --------------------------------------------------------------------------
  // Block choice
  // --------------------------------------------------------------------------
  logic                           locked_q;
  logic                           sel_q;
  logic                           prev_q;
  logic        [WordCntWidth-1:0] beat_q;
  logic        [  SpaceWidth-1:0] space_q;
  logic        [       Lanes-1:0] avail;
  logic                           grant;
  logic                           grant_valid;
  logic                           issue;
  logic        [BufAddrWidth-1:0] addr_q;
  logic        [BufAddrWidth-1:0] issue_addr;
  block_desc_t                    head;
  logic        [WordCntWidth-1:0] beat;
  logic        [WordCntWidth-1:0] words;
  logic                           beat_last;
  logic                           pop;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      avail[lane] = block_ready[lane];
    end
  end

  // A lane that waits while the other sent the previous block goes first
  always_comb begin
    if (locked_q) begin
      grant = sel_q;
    end else if (avail[0] && avail[1]) begin
      grant = !prev_q;
    end else begin
      grant = avail[1];
    end
  end

  assign grant_valid = locked_q || (avail != '0);
  assign issue       = grant_valid && (space_q != '0);
  assign head        = block_head[grant];
  assign beat        = locked_q ? beat_q : '0;
  assign words       = head.words;
  assign beat_last   = (beat == words - 1'b1);
  assign issue_addr  = locked_q ? addr_q : head.start;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      release_block[lane] = issue && (grant == lane[0]) && beat_last;
    end
  end

  // --------------------------------------------------------------------------
  // Read request
  // --------------------------------------------------------------------------
  // The read address reaches every macro of a lane store, so each lane takes
  // it from a register of its own and a word is read in the cycle after its
  // issue.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_read
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_en[lane] <= 1'b0;
      end else begin
        rd_en[lane] <= issue && (grant == lane[0]);
      end
    end

    always_ff @(posedge clk) begin
      if (issue && (grant == lane[0])) begin
        rd_addr[lane] <= issue_addr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked_q <= 1'b0;
      sel_q    <= 1'b0;
      prev_q   <= 1'b1;
      beat_q   <= '0;
      addr_q   <= '0;
      space_q  <= SpaceWidth'(OutFifoDepth);
    end else begin
      if (issue) begin
        locked_q <= !beat_last;
        sel_q    <= grant;
        beat_q   <= beat + 1'b1;
        addr_q   <= (issue_addr == BufAddrWidth'(BufDepth - 1)) ? '0 : issue_addr + 1'b1;
        if (beat_last) begin
          prev_q <= grant;
        end
      end
      if (issue != pop) begin
        space_q <= pop ? space_q + 1'b1 : space_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read return
  // --------------------------------------------------------------------------
  logic                          read_valid_q;
  logic                          read_lane_q;
  logic                          read_last_q;
  logic      [AxisKeepWidth-1:0] read_keep_q;
  llr_user_t                     read_user_q;
  logic                          ret_valid_q;
  logic                          ret_lane_q;
  logic                          ret_last_q;
  llr_beat_t                     ret_beat;
  logic      [AxisKeepWidth-1:0] ret_keep_q;
  llr_user_t                     ret_user_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      ret_valid_q  <= 1'b0;
    end else begin
      read_valid_q <= issue;
      ret_valid_q  <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_lane_q <= grant;
      read_last_q <= beat_last;
      read_user_q <= head.user;
      if (beat_last && (head.keep != 7'd64)) begin
        read_keep_q <= (AxisKeepWidth'(1) << head.keep) - 1'b1;
      end else begin
        read_keep_q <= '1;
      end
    end
    if (read_valid_q) begin
      ret_lane_q <= read_lane_q;
      ret_last_q <= read_last_q;
      ret_user_q <= read_user_q;
      ret_keep_q <= read_keep_q;
    end
  end

  assign ret_beat.llr  = rd_data[ret_lane_q];
  assign ret_beat.keep = ret_keep_q;
  assign ret_beat.user = ret_user_q;

  // --------------------------------------------------------------------------
  // Output FIFO
  // --------------------------------------------------------------------------
  // Reads are issued only against free FIFO space, so in_ready is unused
  logic                              unused_out_room;
  logic [$clog2(OutFifoDepth+1)-1:0] unused_out_count;

  logic                              out_valid;

  zm_fifo #(
      .WIDTH(OutWidth),
      .DEPTH(OutFifoDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ret_valid_q),
      .in_ready (unused_out_room),
      .in_data  ({ret_last_q, ret_beat}),
      .out_valid(out_valid),
      .out_ready(llr_out.ready),
      .out_data ({llr_out.last, llr_out.data}),
      .count    (unused_out_count)
  );

  assign llr_out.valid = out_valid && rst_n;
  assign pop           = llr_out.valid && llr_out.ready;

endmodule
