// ============================================================================
// zm_dft_store.sv : block ring between two stages
// ============================================================================

module zm_dft_store (
    input logic clk,
    input logic rst_n,

    // Room for the writer
    input  logic                                reserve,
    input  logic [zm_dft_pkg::QuarterWidth-1:0] reserve_words,
    output logic                                room_ok,

    // Writer
    input logic                                                  wr_en,
    input logic                  [zm_dft_pkg::WordAddrWidth-1:0] wr_addr,
    input zm_dft_pkg::lanes_t                                    wr_data,
    input logic                                                  commit,
    input zm_dft_pkg::dft_info_t                                 commit_info,
    input logic                  [zm_dft_pkg::WordAddrWidth-1:0] commit_base,

    // Reader
    output logic                                                  head_valid,
    output zm_dft_pkg::dft_info_t                                 head_info,
    output logic                  [zm_dft_pkg::WordAddrWidth-1:0] head_base,
    output logic                  [                          3:0] head_headroom,
    input  logic                                                  pop,
    input  logic                                                  rd_en,
    input  logic                  [zm_dft_pkg::WordAddrWidth-1:0] rd_addr,
    output zm_dft_pkg::lanes_t                                    rd_data,
    input  logic                                                  release_block,
    input  logic                  [ zm_dft_pkg::QuarterWidth-1:0] release_words
);

  import zm_pkg::*;
  import zm_dft_pkg::*;

  localparam int unsigned CountWidth = $clog2(WordDepth + 1);
  localparam int unsigned QueueWidth = $clog2(QueueDepth + 1);
  localparam int unsigned MaxQuarter = 810;

  typedef struct packed {
    dft_info_t                info;
    logic [WordAddrWidth-1:0] base;
    logic [3:0]               headroom;
  } entry_t;

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  logic [CountWidth-1:0] used_q;
  logic [QueueWidth-1:0] blocks_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q   <= '0;
      blocks_q <= '0;
    end else begin
      used_q <= used_q + (reserve ? CountWidth'(reserve_words) : '0)
                       - (release_block ? CountWidth'(release_words) : '0);
      blocks_q <= blocks_q + QueueWidth'(reserve) - QueueWidth'(release_block);
    end
  end

  // Room is judged against the largest block so that it never depends on the
  // size of the block that asks
  assign room_ok = (used_q <= CountWidth'(WordDepth - MaxQuarter))
                && (blocks_q < QueueWidth'(QueueDepth));

  // --------------------------------------------------------------------------
  // Write staging and headroom
  // --------------------------------------------------------------------------
  logic                          write_q;
  logic                          commit_q;
  logic      [WordAddrWidth-1:0] write_addr_q;
  lanes_t                        write_data_q;
  dft_info_t                     commit_info_q;
  logic      [WordAddrWidth-1:0] commit_base_q;
  logic      [      IqWidth-2:0] magnitude_q;
  logic      [      IqWidth-2:0] word_magnitude;
  logic      [      IqWidth-2:0] block_magnitude;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q  <= 1'b0;
      commit_q <= 1'b0;
    end else begin
      write_q  <= wr_en;
      commit_q <= commit;
    end
  end

  always_ff @(posedge clk) begin
    write_addr_q  <= wr_addr;
    write_data_q  <= wr_data;
    commit_info_q <= commit_info;
    commit_base_q <= commit_base;
  end

  always_comb begin
    word_magnitude = '0;
    for (int lane = 0; lane < DftLanes; lane++) begin
      word_magnitude |= write_data_q[lane].re[IqWidth-2:0]
                      ^ {(IqWidth - 1){write_data_q[lane].re[IqWidth-1]}};
      word_magnitude |= write_data_q[lane].im[IqWidth-2:0]
                      ^ {(IqWidth - 1){write_data_q[lane].im[IqWidth-1]}};
    end
  end

  assign block_magnitude = magnitude_q | (write_q ? word_magnitude : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      magnitude_q <= '0;
    end else if (commit_q) begin
      magnitude_q <= '0;
    end else begin
      magnitude_q <= block_magnitude;
    end
  end

  function automatic logic [3:0] headroom_of(input logic [IqWidth-2:0] magnitude);
    for (int bit_index = IqWidth - 2; bit_index >= 0; bit_index--) begin
      if (magnitude[bit_index]) return 4'(IqWidth - 2 - bit_index);
    end
    return 4'(IqWidth - 1);
  endfunction

  // --------------------------------------------------------------------------
  // RAM
  // --------------------------------------------------------------------------
  zm_ram_1r1w #(
      .DEPTH(WordDepth),
      .WIDTH(LaneWidth)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (write_q),
      .wr_addr(write_addr_q),
      .wr_data(write_data_q),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // --------------------------------------------------------------------------
  // Block queue
  // --------------------------------------------------------------------------
  entry_t                  push_entry;
  entry_t                  head;
  logic                    queue_ready;
  logic   [QueueWidth-1:0] queue_count;

  always_comb begin
    push_entry.info     = commit_info_q;
    push_entry.base     = commit_base_q;
    push_entry.headroom = headroom_of(block_magnitude);
  end

  // Reservations never exceed the queue depth, so the queue is never full and
  // its ready and count are only watched by the checker
  logic unused_queue;
  assign unused_queue = queue_ready ^ (|queue_count);

  zm_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_q),
      .in_ready (queue_ready),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (queue_count)
  );

  assign head_info     = head.info;
  assign head_base     = head.base;
  assign head_headroom = head.headroom;

endmodule
