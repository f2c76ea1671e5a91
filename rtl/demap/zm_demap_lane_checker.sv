// ============================================================================
// zm_demap_lane_checker.sv : lane framing, credit and block store assertions
// ============================================================================

module zm_demap_lane_checker
  import zm_pkg::*;
  import zm_demap_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             fire,
    input logic             first,
    input logic             last,
    input block_tag_t       block,
    input logic             soft_push,
    input logic             soft_room,
    input logic       [5:0] credit,
    input logic       [9:0] free_words,
    input logic             reserve,
    input logic       [8:0] reserve_words,
    input logic       [9:0] reserve_start,
    input logic             wr_en,
    input logic       [9:0] wr_addr,
    input logic             pack_done,
    input logic             release_block,
    input logic             block_ready,
    input logic             desc_valid,
    input logic       [5:0] complete,
    input logic             delta_event
);

  // --------------------------------------------------------------------------
  // Block framing
  // --------------------------------------------------------------------------
  block_tag_t block_q;
  int         beats_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_q <= 0;
    end else if (fire) begin
      beats_q <= last ? 0 : beats_q + 1;
      if (first) begin
        block_q <= block;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) fire && !first |-> block == block_q)
  else $error("zm_demap: block tag changed inside a block");

  assert property (@(posedge clk) disable iff (!rst_n)
    fire |-> last == (beats_q + 1 == 3 * int'(block.prb_count)))
  else $error("zm_demap: last does not match 12 * prb_count samples");

  assert property (@(posedge clk) disable iff (!rst_n) fire && first |-> block.prb_count != '0)
  else $error("zm_demap: block with prb_count 0");

  // --------------------------------------------------------------------------
  // Credits and buffers
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) soft_push |-> soft_room)
  else $error("zm_demap: soft FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) credit <= 6'(SoftFifoDepth))
  else $error("zm_demap: soft credits above the FIFO depth");

  assert property (@(posedge clk) disable iff (!rst_n) free_words <= 10'(BufDepth))
  else $error("zm_demap: block store free count above its size");

  assert property (@(posedge clk) disable iff (!rst_n) reserve |-> 10'(reserve_words) <= free_words)
  else $error("zm_demap: block store overbooked");

  assert property (@(posedge clk) disable iff (!rst_n) release_block |-> block_ready)
  else $error("zm_demap: block released before it was complete");

  assert property (@(posedge clk) disable iff (!rst_n) block_ready |-> desc_valid)
  else $error("zm_demap: complete block without a descriptor");

  assert property (@(posedge clk) disable iff (!rst_n) complete <= 6'(DescDepth))
  else $error("zm_demap: more complete blocks than descriptors");

  // Every block is written from its reserved start and with its reserved size
  int unsigned reserved_words[$];
  int unsigned reserved_start[$];
  logic        block_open_q;
  int unsigned write_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_words.delete();
      reserved_start.delete();
      block_open_q  <= 1'b0;
      write_count_q <= 0;
    end else begin
      if (reserve) begin
        reserved_words.push_back(int'(reserve_words));
        reserved_start.push_back(int'(reserve_start));
      end
      if (wr_en && !block_open_q) begin
        assert (reserved_start.size() != 0 && int'(wr_addr) == reserved_start[0])
        else $error("zm_demap: block written outside its reserved start");
      end
      if (wr_en) begin
        write_count_q <= pack_done ? 0 : write_count_q + 1;
        block_open_q  <= !pack_done;
      end
      if (pack_done) begin
        assert (reserved_words.size() != 0 && write_count_q + 1 == reserved_words[0])
        else $error("zm_demap: block size differs from its reservation");
        if (reserved_words.size() != 0) begin
          void'(reserved_words.pop_front());
          void'(reserved_start.pop_front());
        end
      end
    end
  end

  // Delta_p table read-modify-write takes three cycles
  assert property (@(posedge clk) disable iff (!rst_n) delta_event |=> !delta_event ##1 !delta_event)
  else $error("zm_demap: Delta_p events closer than three cycles");

endmodule

bind zm_demap_lane zm_demap_lane_checker u_zm_demap_lane_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .fire         (fire),
    .first        (first),
    .last         (head_last),
    .block        (beat.block),
    .soft_push    (soft_out_valid),
    .soft_room    (unused_soft_room),
    .credit       (credit_q),
    .free_words   (free_words_q),
    .reserve      (reserve_q),
    .reserve_words(reserve_words_q),
    .reserve_start(base_q),
    .wr_en        (wr_en),
    .wr_addr      (wr_addr),
    .pack_done    (pack_done),
    .release_block(release_block),
    .block_ready  (block_ready),
    .desc_valid   (unused_desc_valid),
    .complete     (complete_q),
    .delta_event  (u_delta.event_q)
);
