// ============================================================================
// zm_dft.sv : streaming mixed-radix DFT and IDFT
// ============================================================================

module zm_dft (
    input logic               clk,
    input logic               rst_n,
          zm_stream_if.sink   in_stream,
          zm_stream_if.source out_stream
);

  import zm_pkg::*;
  import zm_dft_pkg::*;

  localparam int unsigned NumStores = NumSlots + 1;

  // ==========================================================================
  // Store ports, index s is written by stage s and read by stage s + 1
  // ==========================================================================
  logic                          reserve      [NumStores];
  logic      [ QuarterWidth-1:0] reserve_words[NumStores];
  logic                          room_ok      [NumStores];
  logic                          wr_en        [NumStores];
  logic      [WordAddrWidth-1:0] wr_addr      [NumStores];
  lanes_t                        wr_data      [NumStores];
  logic                          commit       [NumStores];
  dft_info_t                     commit_info  [NumStores];
  logic      [WordAddrWidth-1:0] commit_base  [NumStores];
  logic                          head_valid   [NumStores];
  dft_info_t                     head_info    [NumStores];
  logic      [WordAddrWidth-1:0] head_base    [NumStores];
  logic      [              3:0] head_headroom[NumStores];
  logic                          pop          [NumStores];
  logic                          rd_en        [NumStores];
  logic      [WordAddrWidth-1:0] rd_addr      [NumStores];
  lanes_t                        rd_data      [NumStores];
  logic                          release_block[NumStores];
  logic      [ QuarterWidth-1:0] release_words[NumStores];

  for (genvar store = 0; store < NumStores; store++) begin : g_store
    zm_dft_store u_store (
        .clk          (clk),
        .rst_n        (rst_n),
        .reserve      (reserve[store]),
        .reserve_words(reserve_words[store]),
        .room_ok      (room_ok[store]),
        .wr_en        (wr_en[store]),
        .wr_addr      (wr_addr[store]),
        .wr_data      (wr_data[store]),
        .commit       (commit[store]),
        .commit_info  (commit_info[store]),
        .commit_base  (commit_base[store]),
        .head_valid   (head_valid[store]),
        .head_info    (head_info[store]),
        .head_base    (head_base[store]),
        .head_headroom(head_headroom[store]),
        .pop          (pop[store]),
        .rd_en        (rd_en[store]),
        .rd_addr      (rd_addr[store]),
        .rd_data      (rd_data[store]),
        .release_block(release_block[store]),
        .release_words(release_words[store])
    );
  end

  // ==========================================================================
  // First stage
  // ==========================================================================
  zm_dft_input u_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_stream.valid),
      .in_ready     (in_stream.ready),
      .in_data      (in_stream.data),
      .room_ok      (room_ok[0]),
      .reserve      (reserve[0]),
      .reserve_words(reserve_words[0]),
      .wr_en        (wr_en[0]),
      .wr_addr      (wr_addr[0]),
      .wr_data      (wr_data[0]),
      .commit       (commit[0]),
      .commit_info  (commit_info[0]),
      .commit_base  (commit_base[0])
  );

  // ==========================================================================
  // Slot stages
  // ==========================================================================
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    zm_dft_slot #(
        .SLOT(slot)
    ) u_slot (
        .clk          (clk),
        .rst_n        (rst_n),
        .head_valid   (head_valid[slot]),
        .head_info    (head_info[slot]),
        .head_base    (head_base[slot]),
        .head_headroom(head_headroom[slot]),
        .pop          (pop[slot]),
        .rd_en        (rd_en[slot]),
        .rd_addr      (rd_addr[slot]),
        .rd_data      (rd_data[slot]),
        .release_block(release_block[slot]),
        .release_words(release_words[slot]),
        .room_ok      (room_ok[slot+1]),
        .reserve      (reserve[slot+1]),
        .reserve_words(reserve_words[slot+1]),
        .wr_en        (wr_en[slot+1]),
        .wr_addr      (wr_addr[slot+1]),
        .wr_data      (wr_data[slot+1]),
        .commit       (commit[slot+1]),
        .commit_info  (commit_info[slot+1]),
        .commit_base  (commit_base[slot+1])
    );
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  logic [3:0] unused_headroom;

  assign unused_headroom = head_headroom[NumSlots];

  zm_dft_output u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_valid   (head_valid[NumSlots]),
      .head_info    (head_info[NumSlots]),
      .head_base    (head_base[NumSlots]),
      .pop          (pop[NumSlots]),
      .rd_en        (rd_en[NumSlots]),
      .rd_addr      (rd_addr[NumSlots]),
      .rd_data      (rd_data[NumSlots]),
      .release_block(release_block[NumSlots]),
      .release_words(release_words[NumSlots]),
      .out_valid    (out_stream.valid),
      .out_ready    (out_stream.ready),
      .out_last     (out_stream.last),
      .out_data     (out_stream.data)
  );

  // The block length comes from prb_count, so last is only checked
  logic unused_last;

  assign unused_last = in_stream.last;

endmodule
