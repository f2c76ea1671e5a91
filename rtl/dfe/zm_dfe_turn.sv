// ============================================================================
// zm_dfe_turn.sv : corner turn from RE rows to layer blocks
// ============================================================================

module zm_dfe_turn
  import zm_pkg::*;
  import zm_dfe_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                    row_valid,
    input cplx16_t [NUM_LAYER-1:0] row_sample,
    input ufloat_t [NUM_LAYER-1:0] row_weight,
    input logic                    row_last,

    input  logic                      claim,
    input  logic [TurnCountWidth-1:0] claim_rows,
    output logic [TurnCountWidth-1:0] free_rows,

    input  logic    cmd_valid,
    input  eq_cmd_t cmd,
    output logic    cmd_pop,

    zm_stream_if.source dft_in,
    zm_stream_if.sink   dft_out,
    zm_stream_if.source demap_out
);

  localparam int unsigned SampleWidth = CplxWidth * NUM_LAYER;
  localparam int unsigned WeightWidth = $bits(ufloat_t) * NUM_LAYER;
  localparam int unsigned RowWidth = $clog2(TurnRows);
  localparam int unsigned LayerBits = $clog2(NUM_LAYER);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned WeightDepth = 32;
  localparam int unsigned WeightCountWidth = $clog2(WeightDepth + 1);

  function automatic logic [TurnAddrWidth-1:0] next_row(logic [TurnAddrWidth-1:0] row);
    next_row = (row == TurnAddrWidth'(2 * TurnRows - 1)) ? '0 : row + TurnAddrWidth'(1);
  endfunction

  typedef struct packed {
    cplx16_t [DftLanes-1:0] sample;
    ufloat_t                        weight;
    block_tag_t                     block;
    logic                           route;
    logic                           first;
    logic                           last;
  } out_beat_t;

  // --------------------------------------------------------------------------
  // Row writes
  // --------------------------------------------------------------------------
  // The buffer is one ring of 2 x 819 rows. A command writes the rows after
  // the previous command's and frees them after its last layer is read, so a
  // symbol's short job does not hold a whole symbol's rows.
  logic [               1:0] write_bank_q;
  logic [ TurnAddrWidth-1:0] write_addr_q;
  logic [ TurnAddrWidth-1:0] read_addr_q;
  logic                      read_en;
  logic [   SampleWidth-1:0] bank_data       [TurnBanks];
  logic [   WeightWidth-1:0] weight_data;
  logic                      release_rows;
  logic [TurnCountWidth-1:0] release_count;
  logic [               2:0] written_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_bank_q <= '0;
      write_addr_q <= '0;
    end else if (row_valid) begin
      write_bank_q <= row_last ? '0 : write_bank_q + 2'd1;
      if (row_last || write_bank_q == 2'd3) begin
        write_addr_q <= next_row(write_addr_q);
      end
    end
  end

  for (genvar bank = 0; bank < TurnBanks; bank++) begin : g_bank
    zm_ram_1r1w #(
        .DEPTH(2 * TurnRows),
        .WIDTH(SampleWidth)
    ) u_samples (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (row_valid && write_bank_q == 2'(bank)),
        .wr_addr(write_addr_q),
        .wr_data(row_sample),
        .rd_en  (read_en),
        .rd_addr(read_addr_q),
        .rd_data(bank_data[bank])
    );
  end

  zm_ram_1r1w #(
      .DEPTH(2 * TurnRows),
      .WIDTH(WeightWidth)
  ) u_weights (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (row_valid && write_bank_q == 2'd0),
      .wr_addr(write_addr_q),
      .wr_data(row_weight),
      .rd_en  (read_en),
      .rd_addr(read_addr_q),
      .rd_data(weight_data)
  );

  // --------------------------------------------------------------------------
  // Block reads
  // --------------------------------------------------------------------------
  logic                                running_q;
  logic       [     TurnAddrWidth-1:0] read_base_q;
  logic                                zero_q;
  logic                                route_q;
  eq_cmd_t                             cmd_q;
  logic       [         LayerBits-1:0] layer_q;
  logic       [         LayerBits-1:0] layer_end_q;
  logic       [          RowWidth-1:0] beat_q;
  logic       [          RowWidth-1:0] beat_end_q;
  logic                                start;
  logic                                step;
  logic                                block_end;
  logic                                command_end;
  logic       [$clog2(OutDepth+1)-1:0] out_count;
  logic       [                   1:0] in_flight_q;
  logic                                fetch_q;
  logic                                fetch_zero_q;
  logic                                fetch_route_q;
  logic                                fetch_first_q;
  logic                                fetch_last_q;
  logic       [         LayerBits-1:0] fetch_layer_q;
  block_tag_t                          fetch_block_q;
  out_beat_t                           beat_in;
  out_beat_t                           head;
  logic                                head_valid;
  logic                                head_pop;
  logic                                unused_out_ready;
  logic       [     LayerCntWidth-1:0] layers;

  // Fields that the block reader takes from the command itself
  logic                                unused_fields;
  assign unused_fields = ^{cmd_q.buffer, cmd_q.waveform, cmd_q.num_layers, cmd_q.granule,
                           cmd_q.prb_start};

  assign layers = (cmd.num_layers == '0) ? LayerCntWidth'(1) :
      ((32'(cmd.num_layers) > NUM_LAYER) ? LayerCntWidth'(NUM_LAYER) : cmd.num_layers);

  assign start = rst_n && !running_q && cmd_valid && (cmd.erasure || written_count_q != '0);
  assign cmd_pop = start;
  assign step = running_q && (32'(out_count) + 32'(in_flight_q) < OutDepth);
  assign block_end = step && (beat_q == beat_end_q);
  assign command_end = block_end && (layer_q == layer_end_q);
  assign release_rows = command_end && !zero_q;
  assign release_count = TurnCountWidth'(beat_end_q) + TurnCountWidth'(1);
  assign read_en = step && !zero_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      read_base_q <= '0;
      read_addr_q <= '0;
      in_flight_q <= '0;
      fetch_q     <= 1'b0;
    end else begin
      if (start) begin
        running_q <= 1'b1;
      end else if (command_end) begin
        running_q <= 1'b0;
      end

      // Every layer of a command reads the same rows again
      if (release_rows) begin
        read_base_q <= next_row(read_addr_q);
        read_addr_q <= next_row(read_addr_q);
      end else if (block_end) begin
        read_addr_q <= read_base_q;
      end else if (read_en) begin
        read_addr_q <= next_row(read_addr_q);
      end
      in_flight_q <= in_flight_q + 2'(step) - 2'(fetch_q);
      fetch_q     <= step;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cmd_q       <= cmd;
      zero_q      <= cmd.erasure;
      route_q     <= !cmd.erasure && (cmd.waveform == WAVE_DFTS);
      layer_q     <= '0;
      layer_end_q <= LayerBits'(layers - LayerCntWidth'(1));
      beat_q      <= '0;
      beat_end_q  <= RowWidth'(3 * cmd.prb_count - 1);
    end else if (step) begin
      beat_q <= block_end ? '0 : beat_q + RowWidth'(1);
      if (block_end) begin
        layer_q <= layer_q + LayerBits'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      fetch_zero_q             <= zero_q;
      fetch_route_q            <= route_q;
      fetch_first_q            <= (beat_q == '0);
      fetch_last_q             <= block_end;
      fetch_layer_q            <= layer_q;
      fetch_block_q.tag        <= cmd_q.tag;
      fetch_block_q.symbol     <= cmd_q.symbol;
      fetch_block_q.layer      <= LayerWidth'(layer_q);
      fetch_block_q.pass       <= cmd_q.pass;
      fetch_block_q.final_pass <= cmd_q.final_pass;
      fetch_block_q.erasure    <= cmd_q.erasure;
      fetch_block_q.modulation <= modulation_e'(cmd_q.modulation[4*layer_q+:4]);
      fetch_block_q.prb_count  <= cmd_q.prb_count;
    end
  end

  always_comb begin
    beat_in       = '0;
    beat_in.block = fetch_block_q;
    beat_in.route = fetch_route_q;
    beat_in.first = fetch_first_q;
    beat_in.last  = fetch_last_q;
    if (!fetch_zero_q) begin
      for (int lane = 0; lane < DftLanes; lane++) begin
        beat_in.sample[lane] = bank_data[lane][CplxWidth*fetch_layer_q+:CplxWidth];
      end
      beat_in.weight = weight_data[$bits(ufloat_t)*fetch_layer_q+:$bits(ufloat_t)];
    end
  end

  // --------------------------------------------------------------------------
  // Row credits and written commands
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_rows <= TurnCountWidth'(2 * TurnRows);
      written_count_q <= '0;
    end else begin
      free_rows <= free_rows - (claim ? claim_rows : '0) + (release_rows ? release_count : '0);
      written_count_q <= written_count_q + 3'(row_valid && row_last) - 3'(start && !cmd.erasure);
    end
  end

  zm_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_q),
      .in_ready (unused_out_ready),
      .in_data  (beat_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (out_count)
  );

  // --------------------------------------------------------------------------
  // Routing to zm_dft and the demapper, in block order
  // --------------------------------------------------------------------------
  logic                           weight_ready;
  logic                           weight_valid;
  ufloat_t                        weight_head;
  logic                           weight_pop;
  logic    [WeightCountWidth-1:0] unused_weight_count;
  logic    [WeightCountWidth-1:0] outstanding_q;
  logic                           dft_take;
  logic                           dft_first;
  logic                           direct_take;
  logic                           returned_last;

  assign dft_in.valid = rst_n && head_valid && head.route && (!head.first || weight_ready);
  assign dft_in.last  = head.last;
  assign dft_in.data  = '{sample : head.sample, inverse: 1'b1, block: head.block};
  assign dft_take     = dft_in.valid && dft_in.ready;
  assign dft_first    = dft_take && head.first;

  assign direct_take  = head_valid && !head.route && (outstanding_q == '0) && demap_out.ready;
  assign head_pop     = dft_take || direct_take;

  // Size the weight queue for every block inside zm_dft at full rate. A block
  // of 3,240 samples stays there about 7,400 cycles, so about nine large
  // blocks and the short blocks queued behind them are in flight at once.
  zm_fifo #(
      .WIDTH($bits(ufloat_t)),
      .DEPTH(WeightDepth)
  ) u_weight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dft_first),
      .in_ready (weight_ready),
      .in_data  (head.weight),
      .out_valid(weight_valid),
      .out_ready(weight_pop),
      .out_data (weight_head),
      .count    (unused_weight_count)
  );

  always_comb begin
    demap_out.data = '0;
    if (outstanding_q != '0) begin
      demap_out.valid       = rst_n && dft_out.valid && weight_valid;
      demap_out.last        = dft_out.last;
      demap_out.data.sample = dft_out.data.sample;
      demap_out.data.block  = dft_out.data.block;
      for (int lane = 0; lane < DftLanes; lane++) begin
        demap_out.data.weight[lane] = weight_head;
      end
    end else begin
      demap_out.valid       = rst_n && head_valid && !head.route;
      demap_out.last        = head.last;
      demap_out.data.sample = head.sample;
      demap_out.data.block  = head.block;
      for (int lane = 0; lane < DftLanes; lane++) begin
        demap_out.data.weight[lane] = head.weight;
      end
    end
  end

  assign dft_out.ready = rst_n && (outstanding_q != '0) && weight_valid && demap_out.ready;
  assign returned_last = dft_out.valid && dft_out.ready && dft_out.last;
  assign weight_pop    = returned_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + WeightCountWidth'(dft_first) -
          WeightCountWidth'(returned_last);
    end
  end

endmodule
