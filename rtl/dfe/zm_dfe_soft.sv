// ============================================================================
// zm_dfe_soft.sv : soft-symbol return to the slot store
// ============================================================================

module zm_dfe_soft
  import zm_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink soft_in,
    zm_stream_if.sink cmd_lane0,
    zm_stream_if.sink cmd_lane1,

    zm_stream_if.source soft_dft_in,
    zm_stream_if.sink   soft_dft_out,

    zm_mem_if.requester soft_wr,
    zm_stream_if.source soft_done
);

  localparam int unsigned Lanes = 2;
  localparam int unsigned RingWords = NumSubcarrier / 2;
  localparam int unsigned RingAddrWidth = $clog2(RingWords);
  localparam int unsigned RingCountWidth = $clog2(RingWords + 1);
  localparam int unsigned BeatWidth = $clog2(3 * NumPrb);
  localparam int unsigned LayerBits = $clog2(NUM_LAYER);
  localparam int unsigned WordWidth = CplxWidth * DftLanes;
  localparam int unsigned InDepth = 2;
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned EntryDepth = 8;
  localparam int unsigned EntryPtrWidth = $clog2(EntryDepth);
  localparam int unsigned EntryCountWidth = $clog2(EntryDepth + 1);
  localparam int unsigned BlockCountWidth = $clog2(EntryDepth * NUM_LAYER + 1);

  typedef struct packed {
    eq_done_t                 done;
    logic                     erasure;
    logic [LayerBits-1:0]     layer_end;
    logic [PrbWidth-1:0]      prb_start;
    logic [BeatWidth-1:0]     beat_end;
    logic [RingAddrWidth-1:0] base;
  } entry_t;

  typedef struct packed {
    logic           last;
    logic           erasure;
    eq_done_t       done;
    slot_row_addr_t addr;
    soft_word_t     data;
  } row_t;

  typedef struct packed {
    logic                   last;
    block_tag_t             block;
    cplx16_t [DftLanes-1:0] mean;
  } in_beat_t;

  function automatic logic [RingAddrWidth-1:0] next_word(logic [RingAddrWidth-1:0] word);
    next_word = (word == RingAddrWidth'(RingWords - 1)) ? '0 : word + RingAddrWidth'(1);
  endfunction

  function automatic logic [LayerBits-1:0] last_layer(logic [LayerCntWidth-1:0] num_layers);
    if (num_layers == '0) begin
      last_layer = '0;
    end else if (32'(num_layers) > NUM_LAYER) begin
      last_layer = LayerBits'(NUM_LAYER - 1);
    end else begin
      last_layer = LayerBits'(num_layers - LayerCntWidth'(1));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Soft beat intake
  // --------------------------------------------------------------------------
  in_beat_t                         head;
  logic                             head_valid;
  logic                             head_pop;
  logic     [$clog2(InDepth+1)-1:0] unused_in_count;
  logic                             head_lane;

  zm_fifo #(
      .WIDTH($bits(in_beat_t)),
      .DEPTH(InDepth)
  ) u_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (soft_in.valid),
      .in_ready (soft_in.ready),
      .in_data  ({soft_in.last, soft_in.data.block, soft_in.data.mean}),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (unused_in_count)
  );

  assign head_lane = (head.block.pass != 2'd0);

  // --------------------------------------------------------------------------
  // Command queues
  // --------------------------------------------------------------------------
  logic                             cmd_valid       [Lanes];
  eq_cmd_t                          cmd             [Lanes];
  logic                             cmd_pop         [Lanes];
  logic    [$clog2(CmdDepth+1)-1:0] unused_cmd_count[Lanes];
  logic                             unused_cmd_last;

  assign unused_cmd_last = cmd_lane0.last ^ cmd_lane1.last;

  zm_fifo #(
      .WIDTH($bits(eq_cmd_t)),
      .DEPTH(CmdDepth)
  ) u_cmd_lane0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_lane0.valid),
      .in_ready (cmd_lane0.ready),
      .in_data  (cmd_lane0.data),
      .out_valid(cmd_valid[0]),
      .out_ready(cmd_pop[0]),
      .out_data (cmd[0]),
      .count    (unused_cmd_count[0])
  );

  zm_fifo #(
      .WIDTH($bits(eq_cmd_t)),
      .DEPTH(CmdDepth)
  ) u_cmd_lane1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_lane1.valid),
      .in_ready (cmd_lane1.ready),
      .in_data  (cmd_lane1.data),
      .out_valid(cmd_valid[1]),
      .out_ready(cmd_pop[1]),
      .out_data (cmd[1]),
      .count    (unused_cmd_count[1])
  );

  // --------------------------------------------------------------------------
  // Ring claims and block routing
  // --------------------------------------------------------------------------
  // A command claims its ring words with its first beat, so a block that
  // leaves zm_dft always finds room and soft_dft_out never waits. The other
  // lane's blocks share zm_dft and would otherwise wait behind it.
  logic   [ RingCountWidth-1:0] free_q        [Lanes];
  logic   [  RingAddrWidth-1:0] claim_base_q  [Lanes];
  logic   [  EntryPtrWidth-1:0] claim_ptr_q   [Lanes];
  logic   [EntryCountWidth-1:0] inflight_q    [Lanes];
  logic   [BlockCountWidth-1:0] outstanding_q [Lanes];
  logic                         started_q     [Lanes];
  logic   [      BeatWidth-1:0] in_beat_q     [Lanes];
  logic   [      LayerBits-1:0] in_layer_q    [Lanes];
  entry_t                       entry_q       [Lanes] [EntryDepth];
  entry_t                       cmd_entry     [Lanes];
  logic   [      BeatWidth-1:0] cmd_words     [Lanes];
  logic                         cmd_dft       [Lanes];
  logic                         claim_ok      [Lanes];
  logic                         take          [Lanes];
  logic                         claim         [Lanes];
  logic                         dft_first     [Lanes];
  logic                         in_block_end  [Lanes];
  logic                         retire        [Lanes];
  logic                         release_word  [Lanes];
  logic                         ring_block_end[Lanes];
  logic                         ring_from_dft [Lanes];
  logic                         route_ok;
  logic                         to_dft;
  logic                         to_direct;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_claim
    logic [RingAddrWidth:0] wrap_sum;
    logic [RingAddrWidth:0] plain_sum;

    assign cmd_dft[lane] = !cmd[lane].erasure && (cmd[lane].waveform == WAVE_DFTS);
    assign cmd_words[lane] = cmd[lane].erasure ? '0 :
        BeatWidth'(cmd[lane].prb_count) + BeatWidth'({cmd[lane].prb_count, 1'b0});

    assign cmd_entry[lane] = '{
            done: '{
                tag: cmd[lane].tag,
                buffer: cmd[lane].buffer,
                symbol: cmd[lane].symbol,
                pass: cmd[lane].pass
            },
            erasure: cmd[lane].erasure,
            layer_end: last_layer(cmd[lane].num_layers),
            prb_start: cmd[lane].prb_start,
            beat_end:
            BeatWidth
            '(
            cmd[lane].prb_count
            ) +
            BeatWidth
            '(
            {cmd[lane].prb_count, 1'b0}
            ) -
            BeatWidth
            '(
            1
            ),
            base: claim_base_q[lane]
        };

    assign claim_ok[lane] = started_q[lane] ||
        ((free_q[lane] >= RingCountWidth'(cmd_words[lane])) &&
         (inflight_q[lane] != EntryCountWidth'(EntryDepth)));

    assign take[lane] = head_pop && (head_lane == 1'(lane));
    assign claim[lane] = take[lane] && !started_q[lane];
    assign dft_first[lane] = take[lane] && cmd_dft[lane] && (in_beat_q[lane] == '0);
    assign in_block_end[lane] = take[lane] && (in_beat_q[lane] == cmd_entry[lane].beat_end);
    assign cmd_pop[lane] = in_block_end[lane] && (in_layer_q[lane] == cmd_entry[lane].layer_end);

    // Next base, both sums formed side by side
    assign plain_sum = {1'b0, claim_base_q[lane]} + (RingAddrWidth + 1)'(cmd_words[lane]);
    assign wrap_sum = plain_sum - (RingAddrWidth + 1)'(RingWords);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        started_q[lane]    <= 1'b0;
        in_beat_q[lane]    <= '0;
        in_layer_q[lane]   <= '0;
        claim_base_q[lane] <= '0;
        claim_ptr_q[lane]  <= '0;
      end else if (take[lane]) begin
        started_q[lane] <= !cmd_pop[lane];
        in_beat_q[lane] <= in_block_end[lane] ? '0 : in_beat_q[lane] + BeatWidth'(1);
        if (cmd_pop[lane]) begin
          in_layer_q[lane] <= '0;
        end else if (in_block_end[lane]) begin
          in_layer_q[lane] <= in_layer_q[lane] + LayerBits'(1);
        end
        if (claim[lane]) begin
          claim_base_q[lane] <= wrap_sum[RingAddrWidth] ? plain_sum[RingAddrWidth-1:0] :
              wrap_sum[RingAddrWidth-1:0];
          claim_ptr_q[lane] <= claim_ptr_q[lane] + EntryPtrWidth'(1);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (claim[lane]) begin
        entry_q[lane][claim_ptr_q[lane]] <= cmd_entry[lane];
      end
    end

    // Ring words and commands in flight
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        free_q[lane]        <= RingCountWidth'(RingWords);
        inflight_q[lane]    <= '0;
        outstanding_q[lane] <= '0;
      end else begin
        free_q[lane] <= free_q[lane] -
            (claim[lane] ? RingCountWidth'(cmd_words[lane]) : '0) +
            RingCountWidth'(release_word[lane]);
        inflight_q[lane] <= inflight_q[lane] + EntryCountWidth'(claim[lane]) -
            EntryCountWidth'(retire[lane]);
        outstanding_q[lane] <= outstanding_q[lane] + BlockCountWidth'(dft_first[lane]) -
            BlockCountWidth'(ring_block_end[lane] && ring_from_dft[lane]);
      end
    end
  end

  // Blocks of one lane reach the ring in order, so the direct path waits
  // while a transformed block of its lane is inside zm_dft
  assign route_ok  = head_valid && cmd_valid[head_lane] && claim_ok[head_lane];
  assign to_dft    = route_ok && cmd_dft[head_lane];
  assign to_direct = route_ok && !cmd_dft[head_lane] && (outstanding_q[head_lane] == '0);
  assign head_pop  = (to_dft && soft_dft_in.ready) || to_direct;

  assign soft_dft_in.valid = rst_n && to_dft;
  assign soft_dft_in.last = head.last;
  assign soft_dft_in.data = '{sample: head.mean, inverse: 1'b0, block: head.block};

  // The variances go to Delta_p in the demapper only
  logic unused_variance;
  assign unused_variance = ^soft_in.data.variance;

  // --------------------------------------------------------------------------
  // Direct path register
  // --------------------------------------------------------------------------
  logic                   direct_valid_q;
  logic                   direct_lane_q;
  cplx16_t [DftLanes-1:0] direct_mean_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_valid_q <= 1'b0;
    end else begin
      direct_valid_q <= to_direct;
    end
  end

  always_ff @(posedge clk) begin
    if (to_direct) begin
      direct_lane_q <= head_lane;
      direct_mean_q <= head.mean;
    end
  end

  // --------------------------------------------------------------------------
  // Soft turn rings
  // --------------------------------------------------------------------------
  logic                       return_lane;
  logic                       return_take;
  logic                       unused_return_fields;
  logic [  RingAddrWidth-1:0] read_addr            [Lanes];
  logic                       read_en              [Lanes];
  logic [      WordWidth-1:0] bank_data            [Lanes] [NUM_LAYER];
  logic [  EntryPtrWidth-1:0] ring_ptr_q           [Lanes];
  logic [EntryCountWidth-1:0] written_q            [Lanes];
  logic [  EntryPtrWidth-1:0] write_ptr_q          [Lanes];
  logic                       start                [Lanes];

  assign soft_dft_out.ready = rst_n;
  assign return_lane = (soft_dft_out.data.block.pass != 2'd0);
  assign return_take = soft_dft_out.valid && soft_dft_out.ready;
  assign unused_return_fields = ^{soft_dft_out.last, soft_dft_out.data.inverse,
                                  soft_dft_out.data.block};

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_ring
    logic                                      ring_valid;
    logic   [     DftLanes-1:0][CplxWidth-1:0] ring_word;
    entry_t                                    ring_entry;
    logic   [    BeatWidth-1:0]                ring_beat_q;
    logic   [    LayerBits-1:0]                ring_layer_q;
    logic   [RingAddrWidth-1:0]                ring_addr_q;
    logic   [RingAddrWidth-1:0]                ring_addr;
    logic                                      ring_cmd_end;
    logic                                      unused_ring_fields;

    assign unused_ring_fields = ^{ring_entry.done, ring_entry.prb_start};

    assign ring_from_dft[lane] = return_take && (return_lane == 1'(lane));
    assign ring_valid = ring_from_dft[lane] || (direct_valid_q && (direct_lane_q == 1'(lane)));
    assign ring_word = ring_from_dft[lane] ? soft_dft_out.data.sample : direct_mean_q;
    assign ring_entry = entry_q[lane][ring_ptr_q[lane]];
    assign ring_addr = (ring_beat_q == '0) ? ring_entry.base : ring_addr_q;
    assign ring_block_end[lane] = ring_valid && (ring_beat_q == ring_entry.beat_end);
    assign ring_cmd_end = ring_block_end[lane] && (ring_layer_q == ring_entry.layer_end);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ring_beat_q      <= '0;
        ring_layer_q     <= '0;
        ring_ptr_q[lane] <= '0;
      end else if (ring_valid) begin
        ring_beat_q <= ring_block_end[lane] ? '0 : ring_beat_q + BeatWidth'(1);
        if (ring_cmd_end) begin
          ring_layer_q     <= '0;
          ring_ptr_q[lane] <= ring_ptr_q[lane] + EntryPtrWidth'(1);
        end else if (ring_block_end[lane]) begin
          ring_layer_q <= ring_layer_q + LayerBits'(1);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (ring_valid) begin
        ring_addr_q <= next_word(ring_addr);
      end
    end

    // Commands with every block in the ring
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        written_q[lane] <= '0;
      end else begin
        written_q[lane] <= written_q[lane] + EntryCountWidth'(ring_cmd_end) -
            EntryCountWidth'(start[lane]);
      end
    end

    for (genvar layer = 0; layer < NUM_LAYER; layer++) begin : g_bank
      zm_ram_1r1w #(
          .DEPTH(RingWords),
          .WIDTH(WordWidth)
      ) u_bank (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (ring_valid && !ring_entry.erasure && (ring_layer_q == LayerBits'(layer))),
          .wr_addr(ring_addr),
          .wr_data(ring_word),
          .rd_en  (read_en[lane]),
          .rd_addr(read_addr[lane]),
          .rd_data(bank_data[lane][layer])
      );
    end
  end

  // --------------------------------------------------------------------------
  // Row writers
  // --------------------------------------------------------------------------
  // Each lane has its own writer, and the two share the row queue one row at
  // a time. The lane of the beat at the head of soft_in loads first, so a lane
  // whose intake waits for ring words gets one word back every four cycles.
  // A ring word is freed once its four rows are loaded. Rows leave through a
  // two-row queue, so the grant does not reach the ring read enables.
  logic                         active_q         [Lanes];
  logic                         erasure_q        [Lanes];
  logic     [    BeatWidth-1:0] word_q           [Lanes];
  logic     [    BeatWidth-1:0] word_end_q       [Lanes];
  logic     [              1:0] row_q            [Lanes];
  logic     [RingAddrWidth-1:0] next_addr_q      [Lanes];
  logic     [      ScWidth-1:0] subcarrier_q     [Lanes];
  logic     [    NUM_LAYER-1:0] layer_mask_q     [Lanes];
  eq_done_t                     writer_done_q    [Lanes];
  entry_t                       next_entry       [Lanes];
  logic                         grant            [Lanes];
  logic                         load             [Lanes];
  logic                         load_last        [Lanes];
  logic                         word_last        [Lanes];
  row_t                         lane_row         [Lanes];
  logic                         head_first;
  logic                         last_lane_q;
  row_t                         row_in;
  row_t                         row_head;
  logic                         row_push;
  logic                         row_valid;
  logic                         row_room;
  logic                         row_take;
  logic                         row_pop;
  logic                         record_pop;
  logic     [              1:0] unused_row_count;
  logic                         done_fire;
  logic                         done_hold_q;
  eq_done_t                     done_hold_rec_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_writer
    logic [NUM_LAYER-1:0] entry_mask;
    logic [  ScWidth-1:0] entry_subcarrier;

    assign next_entry[lane] = entry_q[lane][write_ptr_q[lane]];
    assign load[lane] = grant[lane] && row_room;
    assign word_last[lane] = (row_q[lane] == 2'd3) && (word_q[lane] == word_end_q[lane]);
    assign load_last[lane] = load[lane] && (erasure_q[lane] || word_last[lane]);
    assign release_word[lane] = load[lane] && !erasure_q[lane] && (row_q[lane] == 2'd3);
    assign retire[lane] = load_last[lane];

    // The next command starts in the cycle that loads the last row of the
    // current one, so a lane's commands follow each other without a gap
    assign start[lane] = (written_q[lane] != '0) && (!active_q[lane] || load_last[lane]);
    assign read_en[lane] = (start[lane] && !next_entry[lane].erasure) ||
        (release_word[lane] && !word_last[lane]);
    assign read_addr[lane] = start[lane] ? next_entry[lane].base : next_addr_q[lane];

    assign entry_subcarrier = ScWidth'({next_entry[lane].prb_start, 3'b000}) +
        ScWidth'({next_entry[lane].prb_start, 2'b00});

    always_comb begin
      for (int layer = 0; layer < NUM_LAYER; layer++) begin
        entry_mask[layer] = (LayerBits'(layer) <= next_entry[lane].layer_end);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active_q[lane]    <= 1'b0;
        write_ptr_q[lane] <= '0;
      end else if (start[lane]) begin
        active_q[lane]    <= 1'b1;
        write_ptr_q[lane] <= write_ptr_q[lane] + EntryPtrWidth'(1);
      end else if (load_last[lane]) begin
        active_q[lane] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (start[lane]) begin
        erasure_q[lane] <= next_entry[lane].erasure;
        writer_done_q[lane] <= next_entry[lane].done;
        word_q[lane] <= '0;
        word_end_q[lane] <= next_entry[lane].beat_end;
        row_q[lane] <= '0;
        next_addr_q[lane] <= next_word(next_entry[lane].base);
        subcarrier_q[lane] <= entry_subcarrier;
        layer_mask_q[lane] <= entry_mask;
      end else if (load[lane]) begin
        row_q[lane]        <= row_q[lane] + 2'd1;
        subcarrier_q[lane] <= subcarrier_q[lane] + ScWidth'(1);
        if (row_q[lane] == 2'd3) begin
          word_q[lane]      <= word_q[lane] + BeatWidth'(1);
          next_addr_q[lane] <= next_word(next_addr_q[lane]);
        end
      end
    end

    // Lanes at or above num_layers, and above NUM_LAYER, are written as zero.
    // An erasure command loads one entry that carries its record only.
    always_comb begin
      lane_row[lane] = '{
          last: erasure_q[lane] || word_last[lane],
          erasure: erasure_q[lane],
          done: writer_done_q[lane],
          addr: '{
              buffer: writer_done_q[lane].buffer,
              symbol: writer_done_q[lane].symbol,
              subcarrier: subcarrier_q[lane]
          },
          data: '0
      };
      for (int layer = 0; layer < NUM_LAYER; layer++) begin
        if (layer_mask_q[lane][layer]) begin
          lane_row[lane].data.layer[layer] =
              bank_data[lane][layer][CplxWidth*row_q[lane]+:CplxWidth];
        end
      end
    end
  end

  // Head lane first, otherwise the lanes take turns row by row
  assign head_first = head_valid ? head_lane : !last_lane_q;
  assign grant[0] = active_q[0] && (!active_q[1] || !head_first);
  assign grant[1] = active_q[1] && (!active_q[0] || head_first);
  assign row_push = load[0] || load[1];
  assign row_in = grant[1] ? lane_row[1] : lane_row[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_lane_q <= 1'b0;
    end else if (row_push) begin
      last_lane_q <= grant[1];
    end
  end

  zm_fifo #(
      .WIDTH($bits(row_t)),
      .DEPTH(2)
  ) u_rows (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_push),
      .in_ready (row_room),
      .in_data  (row_in),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data (row_head),
      .count    (unused_row_count)
  );

  // The last row of a command waits while an earlier record is still held
  assign soft_wr.req   = row_valid && !row_head.erasure && !(row_head.last && done_hold_q);
  assign soft_wr.write = 1'b1;
  assign soft_wr.addr  = row_head.addr;
  assign soft_wr.wdata = row_head.data;
  assign row_take      = soft_wr.req && soft_wr.gnt;
  assign row_pop       = row_take || record_pop;

  logic unused_read_return;
  assign unused_read_return = soft_wr.rvalid ^ (^soft_wr.rdata);

  // --------------------------------------------------------------------------
  // Completion records
  // --------------------------------------------------------------------------
  // A record leaves in the cycle of its last row write, or of its entry at the
  // head of the queue for an erasure, and is held here only when soft_done is
  // not ready in that cycle
  assign record_pop = row_valid && row_head.erasure && !done_hold_q;
  assign done_fire = (row_take && row_head.last) || record_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_hold_q <= 1'b0;
    end else begin
      done_hold_q <= soft_done.valid && !soft_done.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!done_hold_q) begin
      done_hold_rec_q <= row_head.done;
    end
  end

  assign soft_done.valid = rst_n && (done_hold_q || done_fire);
  assign soft_done.last  = 1'b1;
  assign soft_done.data  = done_hold_q ? done_hold_rec_q : row_head.done;

endmodule
