// ============================================================================
// zm_dft_input.sv : input banks and radix-4 first stage
// ============================================================================

module zm_dft_input (
    input logic clk,
    input logic rst_n,

    // Input beats
    input  logic              in_valid,
    output logic              in_ready,
    input  zm_pkg::dft_beat_t in_data,

    // Destination store
    input  logic                                                  room_ok,
    output logic                                                  reserve,
    output logic                  [ zm_dft_pkg::QuarterWidth-1:0] reserve_words,
    output logic                                                  wr_en,
    output logic                  [zm_dft_pkg::WordAddrWidth-1:0] wr_addr,
    output zm_dft_pkg::lanes_t                                    wr_data,
    output logic                                                  commit,
    output zm_dft_pkg::dft_info_t                                 commit_info,
    output logic                  [zm_dft_pkg::WordAddrWidth-1:0] commit_base
);

  import zm_pkg::*;
  import zm_dft_pkg::*;
  import zm_dft_table_pkg::*;

  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankAddrWidth = 11;
  localparam int unsigned CountWidth = $clog2(SampleDepth + 1);
  localparam int unsigned QueueWidth = $clog2(QueueDepth + 1);
  localparam int unsigned MaxSize = 3240;
  localparam int unsigned TwiddleLatency = 8;
  localparam int unsigned CmulLatency = 3;
  localparam int unsigned ButterflyDone = 4;
  localparam int unsigned WriteLatency = TwiddleLatency + CmulLatency;

  typedef struct packed {
    dft_info_t              info;
    logic [SampleWidth-1:0] base;
    logic [3:0]             headroom;
  } entry_t;

  typedef struct packed {
    logic                     valid;
    logic                     last;
    logic [QuarterWidth-1:0]  column;
    logic [WordAddrWidth-1:0] base_out;
    dft_info_t                info;
  } write_side_t;

  function automatic logic [SampleWidth-1:0] sample_wrap(input logic [SampleWidth:0] sum);
    if (sum >= (SampleWidth + 1)'(SampleDepth))
      return SampleWidth'(sum - (SampleWidth + 1)'(SampleDepth));
    return sum[SampleWidth-1:0];
  endfunction

  function automatic logic [2:0] bank_of(input logic [2:0] position, input logic [1:0] quarter,
                                         input logic skew);
    if (skew) return {position[2], position[1:0] + quarter};
    return position[2:0];
  endfunction

  // ==========================================================================
  // Input side
  // ==========================================================================
  logic [  CountWidth-1:0] used_q;
  logic [  QueueWidth-1:0] blocks_q;
  logic                    in_block_q;
  logic [SizeIdxWidth-1:0] in_size_q;
  logic [QuarterWidth-1:0] in_quarter_size_q;
  logic                    in_skew_q;
  logic [QuarterWidth-1:0] beat_q;
  logic [QuarterWidth-1:0] quarter_beat_q;
  logic [             1:0] in_quarter_q;
  logic [ SampleWidth-1:0] in_position_q;
  logic [ SampleWidth-1:0] in_base_q;
  logic [ SampleWidth-1:0] in_next_q;
  logic [     IqWidth-2:0] magnitude_q;
  logic                    accept;
  logic                    room_in;
  logic [SizeIdxWidth-1:0] beat_size;
  logic [QuarterWidth-1:0] beat_quarter;
  logic                    beat_skew;
  logic [ SampleWidth-1:0] beat_position;
  logic [             1:0] beat_quarter_index;
  logic                    beat_last;
  logic [     IqWidth-2:0] beat_magnitude;
  logic                    release_in;
  logic [ SampleWidth-1:0] release_samples;


  assign room_in  = (used_q <= CountWidth'(SampleDepth - MaxSize)) && (blocks_q < QueueWidth'(QueueDepth));
  assign in_ready = rst_n && (in_block_q || room_in);
  assign accept = in_valid && in_ready;

  // K = 3 prb_count, and K is a multiple of 4 exactly when prb_count is, so
  // the first beat needs no table lookup on its way to the occupancy count
  assign beat_size = in_block_q ? in_size_q : SizeIndexOfPrb[in_data.block.prb_count];
  assign beat_quarter = in_block_q ? in_quarter_size_q
                      : QuarterWidth'(in_data.block.prb_count) + QuarterWidth'({in_data.block.prb_count, 1'b0});
  assign beat_skew = in_block_q ? in_skew_q : (in_data.block.prb_count[1:0] == 2'b00);
  assign beat_position = in_block_q ? in_position_q : in_next_q;
  assign beat_quarter_index = in_block_q ? in_quarter_q : 2'd0;
  assign beat_last = (in_block_q ? beat_q : '0) == beat_quarter - 1'b1;

  always_comb begin
    beat_magnitude = '0;
    for (int lane = 0; lane < DftLanes; lane++) begin
      beat_magnitude |= in_data.sample[lane].re[IqWidth-2:0]
                      ^ {(IqWidth - 1){in_data.sample[lane].re[IqWidth-1]}};
      beat_magnitude |= in_data.sample[lane].im[IqWidth-2:0]
                      ^ {(IqWidth - 1){in_data.sample[lane].im[IqWidth-1]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_block_q <= 1'b0;
      in_next_q  <= '0;
      used_q     <= '0;
      blocks_q   <= '0;
    end else begin
      if (accept) begin
        in_block_q <= !beat_last;
        if (!in_block_q) begin
          in_next_q <= sample_wrap((SampleWidth + 1)'(in_next_q) +
                                   (SampleWidth + 1)'({beat_quarter, 2'b00}));
        end
      end
      used_q <= used_q
              + ((accept && !in_block_q) ? CountWidth'({beat_quarter, 2'b00}) : '0)
              - (release_in ? CountWidth'(release_samples) : '0);
      blocks_q <= blocks_q + QueueWidth'(accept && !in_block_q) - QueueWidth'(release_in);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_size_q         <= beat_size;
      in_quarter_size_q <= beat_quarter;
      in_skew_q         <= beat_skew;
      in_position_q     <= sample_wrap((SampleWidth + 1)'(beat_position) + (SampleWidth + 1)'(4));
      if (!in_block_q) begin
        in_base_q <= in_next_q;
        beat_q    <= 10'd1;
      end else begin
        beat_q <= beat_q + 1'b1;
      end
      if ((in_block_q ? quarter_beat_q : '0) + 10'd4 == beat_quarter) begin
        quarter_beat_q <= '0;
        in_quarter_q   <= beat_quarter_index + 1'b1;
      end else begin
        quarter_beat_q <= (in_block_q ? quarter_beat_q : '0) + 10'd4;
        in_quarter_q   <= beat_quarter_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      magnitude_q <= '0;
    end else if (accept) begin
      magnitude_q <= beat_last ? '0 : ((in_block_q ? magnitude_q : '0) | beat_magnitude);
    end
  end

  // ==========================================================================
  // Bank write
  // ==========================================================================
  logic                        bank_wr_en_q  [NumBanks];
  logic    [BankAddrWidth-1:0] bank_wr_addr_q[NumBanks];
  cplx16_t                     bank_wr_data_q[NumBanks];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < NumBanks; bank++) bank_wr_en_q[bank] <= 1'b0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) bank_wr_en_q[bank] <= 1'b0;
      if (accept) begin
        for (int lane = 0; lane < DftLanes; lane++) begin
          bank_wr_en_q[bank_of(beat_position[2:0]+3'(lane), beat_quarter_index, beat_skew)] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DftLanes; lane++) begin
      bank_wr_addr_q[bank_of(
          beat_position[2:0]+3'(lane), beat_quarter_index, beat_skew
      )] <= beat_position[SampleWidth-1:3];
      bank_wr_data_q[bank_of(
          beat_position[2:0]+3'(lane), beat_quarter_index, beat_skew
      )] <= in_data.sample[lane];
    end
  end

  // ==========================================================================
  // Block queue
  // ==========================================================================
  logic                    queue_ready;
  logic                    queue_valid;
  logic   [QueueWidth-1:0] queue_count;
  logic                    push_q;
  entry_t                  push_entry_q;
  logic                    pop;
  entry_t                  head;

  function automatic logic [3:0] headroom_of(input logic [IqWidth-2:0] magnitude);
    for (int bit_index = IqWidth - 2; bit_index >= 0; bit_index--) begin
      if (magnitude[bit_index]) return 4'(IqWidth - 2 - bit_index);
    end
    return 4'(IqWidth - 1);
  endfunction

  // The entry is pushed with the bank write of the last beat, so the block is
  // complete in the banks when the reader sees it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= accept && beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && beat_last) begin
      push_entry_q.info.size     <= beat_size;
      push_entry_q.info.inverse  <= in_data.inverse;
      push_entry_q.info.block    <= in_data.block;
      push_entry_q.info.exponent <= '0;
      push_entry_q.base          <= in_block_q ? in_base_q : in_next_q;
      push_entry_q.headroom      <= headroom_of((in_block_q ? magnitude_q : '0) | beat_magnitude);
    end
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
      .in_valid (push_q),
      .in_ready (queue_ready),
      .in_data  (push_entry_q),
      .out_valid(queue_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (queue_count)
  );

  // ==========================================================================
  // First stage read issue
  // ==========================================================================
  logic                            running_q;
  logic        [ QuarterWidth-1:0] column_q;
  logic        [ QuarterWidth-1:0] quarter_q;
  logic                            skew_q;
  logic        [  SampleWidth-1:0] position_q   [DftLanes];
  logic signed [              4:0] shift_q;
  dft_info_t                       info_q;
  logic        [WordAddrWidth-1:0] base_out_q;
  logic        [WordAddrWidth-1:0] next_out_q;
  crt_t                            exponent_q   [DftLanes];
  crt_t                            step_q       [DftLanes];
  logic                            last_issue;
  logic                            start;
  logic        [ QuarterWidth-1:0] head_quarter;
  logic signed [              4:0] head_shift;

  assign head_quarter  = SizeQuarter[head.info.size];
  assign head_shift    = 5'(signed'({1'b0, head.headroom})) - 5'(GuardBits);
  assign last_issue    = running_q && (column_q == quarter_q - 1'b1);
  assign start         = queue_valid && room_ok && (!running_q || last_issue);

  assign pop           = start;
  assign reserve       = start;
  assign reserve_words = head_quarter;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q  <= 1'b0;
      next_out_q <= '0;
    end else if (start) begin
      running_q <= 1'b1;
      next_out_q <= word_wrap(
          (WordAddrWidth + 1)'(next_out_q) + (WordAddrWidth + 1)'(head_quarter)
      );
    end else if (last_issue) begin
      running_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      column_q        <= '0;
      quarter_q       <= head_quarter;
      skew_q          <= SizeSkew[head.info.size][0];
      shift_q         <= head_shift;
      info_q          <= head.info;
      info_q.exponent <= -ExpWidth'(head_shift);
      base_out_q      <= next_out_q;
      for (int quarter = 0; quarter < DftLanes; quarter++) begin
        position_q[quarter] <= sample_wrap(
            (SampleWidth + 1)'(head.base)
                                         + (SampleWidth + 1)'(quarter) * (SampleWidth + 1)'(head_quarter)
        );
        exponent_q[quarter] <= '0;
      end
      step_q[0] <= '0;
      for (int quarter = 1; quarter < DftLanes; quarter++) begin
        step_q[quarter] <= SizeInputStep[head.info.size][quarter-1];
      end
    end else if (running_q) begin
      column_q <= column_q + 1'b1;
      for (int quarter = 0; quarter < DftLanes; quarter++) begin
        position_q[quarter] <= sample_wrap(
            (SampleWidth + 1)'(position_q[quarter]) + (SampleWidth + 1)'(1)
        );
        exponent_q[quarter] <= crt_add(exponent_q[quarter], step_q[quarter]);
      end
    end
  end

  // ==========================================================================
  // Bank read
  // ==========================================================================
  logic                            bank_rd_en    [NumBanks];
  logic        [BankAddrWidth-1:0] bank_rd_addr  [NumBanks];
  cplx16_t                         bank_rd_data  [NumBanks];
  logic        [              2:0] read_bank     [DftLanes];
  logic        [              2:0] read_bank_q   [DftLanes];
  logic                            read_valid_q;
  logic                            read_last_q;
  logic signed [              4:0] read_shift_q;
  logic        [ QuarterWidth-1:0] read_column_q;
  dft_info_t                       read_info_q;
  logic        [WordAddrWidth-1:0] read_base_q;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_rd_en[bank]   = 1'b0;
      bank_rd_addr[bank] = '0;
    end
    for (int quarter = 0; quarter < DftLanes; quarter++) begin
      read_bank[quarter] = bank_of(position_q[quarter][2:0], 2'(quarter), skew_q);
      if (running_q) begin
        bank_rd_en[read_bank[quarter]]   = 1'b1;
        bank_rd_addr[read_bank[quarter]] = position_q[quarter][SampleWidth-1:3];
      end
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    zm_ram_1r1w #(
        .DEPTH(BankRows),
        .WIDTH(CplxWidth)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (bank_wr_en_q[bank]),
        .wr_addr(bank_wr_addr_q[bank]),
        .wr_data(bank_wr_data_q[bank]),
        .rd_en  (bank_rd_en[bank]),
        .rd_addr(bank_rd_addr[bank]),
        .rd_data(bank_rd_data[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= running_q;
    end
  end

  always_ff @(posedge clk) begin
    read_bank_q   <= read_bank;
    read_last_q   <= last_issue;
    read_shift_q  <= shift_q;
    read_column_q <= column_q;
    read_info_q   <= info_q;
    read_base_q   <= base_out_q;
  end

  assign release_in      = read_valid_q && read_last_q;
  assign release_samples = SampleWidth'({SizeQuarter[read_info_q.size], 2'b00});

  // ==========================================================================
  // Normalization and radix-4 butterfly
  // ==========================================================================
  lanes_t                    normal_q;
  logic signed [IqWidth-1:0] half_re_q      [DftLanes];
  logic signed [IqWidth-1:0] half_im_q      [DftLanes];
  lanes_t                    butterfly_q;
  lanes_t                    butterfly_late;
  logic                      inverse_norm_q;
  logic                      inverse_half_q;
  write_side_t               side_norm_q;
  write_side_t               write_side;

  always_ff @(posedge clk) begin
    for (int quarter = 0; quarter < DftLanes; quarter++) begin
      normal_q[quarter].re <= normalize(bank_rd_data[read_bank_q[quarter]].re, read_shift_q);
      normal_q[quarter].im <= normalize(bank_rd_data[read_bank_q[quarter]].im, read_shift_q);
    end
    inverse_norm_q       <= read_info_q.inverse;
    side_norm_q.last     <= read_last_q;
    side_norm_q.column   <= read_column_q;
    side_norm_q.base_out <= read_base_q;
    side_norm_q.info     <= read_info_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_norm_q.valid <= 1'b0;
    end else begin
      side_norm_q.valid <= read_valid_q;
    end
  end

  // First level: sums and differences of quarters 0, 2 and 1, 3
  always_ff @(posedge clk) begin
    half_re_q[0]   <= normal_q[0].re + normal_q[2].re;
    half_im_q[0]   <= normal_q[0].im + normal_q[2].im;
    half_re_q[1]   <= normal_q[0].re - normal_q[2].re;
    half_im_q[1]   <= normal_q[0].im - normal_q[2].im;
    half_re_q[2]   <= normal_q[1].re + normal_q[3].re;
    half_im_q[2]   <= normal_q[1].im + normal_q[3].im;
    half_re_q[3]   <= normal_q[1].re - normal_q[3].re;
    half_im_q[3]   <= normal_q[1].im - normal_q[3].im;
    inverse_half_q <= inverse_norm_q;
  end

  // Second level: (s i)^k rotation of the odd difference
  always_ff @(posedge clk) begin
    butterfly_q[0].re <= half_re_q[0] + half_re_q[2];
    butterfly_q[0].im <= half_im_q[0] + half_im_q[2];
    butterfly_q[2].re <= half_re_q[0] - half_re_q[2];
    butterfly_q[2].im <= half_im_q[0] - half_im_q[2];
    if (inverse_half_q) begin
      butterfly_q[1].re <= half_re_q[1] - half_im_q[3];
      butterfly_q[1].im <= half_im_q[1] + half_re_q[3];
      butterfly_q[3].re <= half_re_q[1] + half_im_q[3];
      butterfly_q[3].im <= half_im_q[1] - half_re_q[3];
    end else begin
      butterfly_q[1].re <= half_re_q[1] + half_im_q[3];
      butterfly_q[1].im <= half_im_q[1] - half_re_q[3];
      butterfly_q[3].re <= half_re_q[1] - half_im_q[3];
      butterfly_q[3].im <= half_im_q[1] + half_re_q[3];
    end
  end

  zm_dft_delay #(
      .WIDTH(LaneWidth),
      .DEPTH(TwiddleLatency - ButterflyDone)
  ) u_butterfly_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (butterfly_q),
      .out_data(butterfly_late)
  );

  // ==========================================================================
  // Twiddles and write
  // ==========================================================================
  cplx16_t twiddle [DftLanes];
  lanes_t  rotated;

  for (genvar lane = 0; lane < DftLanes; lane++) begin : g_lane
    zm_dft_twiddle u_twiddle (
        .clk     (clk),
        .rst_n   (rst_n),
        .exponent(exponent_q[lane]),
        .inverse (info_q.inverse),
        .twiddle (twiddle[lane])
    );

    zm_dft_cmul u_rotate (
        .clk    (clk),
        .a      (butterfly_late[lane]),
        .b      (twiddle[lane]),
        .product(rotated[lane])
    );
  end

  zm_dft_delay #(
      .WIDTH(1),
      .DEPTH(WriteLatency - 2),
      .RESET(1'b1)
  ) u_valid_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (side_norm_q.valid),
      .out_data(write_side.valid)
  );

  zm_dft_delay #(
      .WIDTH($bits(write_side_t) - 1),
      .DEPTH(WriteLatency - 2)
  ) u_side_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (side_norm_q[$bits(write_side_t)-2:0]),
      .out_data(write_side[$bits(write_side_t)-2:0])
  );

  assign wr_en = write_side.valid;
  assign wr_addr = word_wrap(
      (WordAddrWidth + 1)'(write_side.base_out) + (WordAddrWidth + 1)'(write_side.column)
  );
  assign wr_data = rotated;
  assign commit = write_side.valid && write_side.last;
  assign commit_info = write_side.info;
  assign commit_base = write_side.base_out;

endmodule
