// ============================================================================
// zm_dft_slot.sv : one lane-serial mixed-radix stage
// ============================================================================

module zm_dft_slot #(
    parameter int unsigned SLOT = 0
) (
    input logic clk,
    input logic rst_n,

    // Source store
    input  logic                                                  head_valid,
    input  zm_dft_pkg::dft_info_t                                 head_info,
    input  logic                  [zm_dft_pkg::WordAddrWidth-1:0] head_base,
    input  logic                  [                          3:0] head_headroom,
    output logic                                                  pop,
    output logic                                                  rd_en,
    output logic                  [zm_dft_pkg::WordAddrWidth-1:0] rd_addr,
    input  zm_dft_pkg::lanes_t                                    rd_data,
    output logic                                                  release_block,
    output logic                  [ zm_dft_pkg::QuarterWidth-1:0] release_words,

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

  localparam int unsigned TwiddleLatency = 8;
  localparam int unsigned DotLatency = 7;
  localparam int unsigned CmulLatency = 3;
  localparam int unsigned WriteLatency = TwiddleLatency + CmulLatency;
  localparam int unsigned SumWidth = 32;
  localparam int unsigned GroupDelay = MaxRadix;
  localparam int unsigned HistoryDepth = 2 * MaxRadix - 1;

  typedef struct packed {
    logic                     valid;
    logic                     last;
    logic [2:0]               q;
    logic [2:0]               radix;
    logic [QuarterWidth-1:0]  offset;
    logic                     first_column;
    crt_t                     step;
    logic signed [4:0]        shift;
    logic [WordAddrWidth-1:0] base_out;
    dft_info_t                info;
  } read_side_t;

  typedef struct packed {
    logic                     valid;
    logic                     last;
    logic [QuarterWidth-1:0]  offset;
    logic [WordAddrWidth-1:0] base_out;
    dft_info_t                info;
  } write_side_t;

  // ==========================================================================
  // Read issue
  // ==========================================================================
  logic                            running_q;
  logic        [              2:0] radix_q;
  logic        [ QuarterWidth-1:0] span_q;
  logic        [ QuarterWidth-1:0] jump_q;
  logic        [ QuarterWidth-1:0] quarter_q;
  crt_t                            step_q;
  logic        [              2:0] q_q;
  logic        [ QuarterWidth-1:0] column_q;
  logic        [ QuarterWidth-1:0] row_q;
  logic        [ QuarterWidth-1:0] offset_q;
  logic        [ QuarterWidth-1:0] issued_q;
  logic        [WordAddrWidth-1:0] base_in_q;
  logic        [WordAddrWidth-1:0] base_out_q;
  logic        [WordAddrWidth-1:0] next_out_q;
  logic signed [              4:0] shift_q;
  dft_info_t                       info_q;

  logic        [              2:0] head_radix;
  logic        [ QuarterWidth-1:0] head_quarter;
  logic signed [              4:0] head_shift;
  logic                            last_issue;
  logic                            group_done;
  logic                            start;

  assign head_radix = SlotRadix[head_info.size][SLOT];
  assign head_quarter = SizeQuarter[head_info.size];
  assign head_shift   = (head_radix == 3'd1) ? 5'sd0
                      : 5'(signed'({1'b0, head_headroom})) - 5'(GuardBits);

  assign last_issue = running_q && (issued_q == quarter_q - 1'b1);
  assign group_done = (q_q == radix_q - 1'b1);

  assign start = head_valid && room_ok && (!running_q || last_issue);

  assign pop = start;
  assign reserve = start;
  assign reserve_words = head_quarter;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q  <= 1'b0;
      radix_q    <= 3'd1;
      next_out_q <= '0;
    end else begin
      if (start) begin
        running_q <= 1'b1;
        radix_q <= head_radix;
        next_out_q <= word_wrap(
            (WordAddrWidth + 1)'(next_out_q) + (WordAddrWidth + 1)'(head_quarter)
        );
      end else if (last_issue) begin
        running_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      span_q          <= SlotSpan[head_info.size][SLOT];
      jump_q          <= SlotJump[head_info.size][SLOT];
      quarter_q       <= head_quarter;
      step_q          <= SlotTwiddleStep[head_info.size][SLOT];
      base_in_q       <= head_base;
      base_out_q      <= next_out_q;
      shift_q         <= head_shift;
      info_q          <= head_info;
      info_q.exponent <= head_info.exponent - ExpWidth'(head_shift);
      q_q             <= '0;
      column_q        <= '0;
      row_q           <= '0;
      offset_q        <= '0;
      issued_q        <= '0;
    end else if (running_q) begin
      issued_q <= issued_q + 1'b1;
      if (!group_done) begin
        q_q      <= q_q + 1'b1;
        offset_q <= offset_q + span_q;
      end else begin
        q_q <= '0;
        if (column_q == span_q - 1'b1) begin
          column_q <= '0;
          row_q    <= row_q + jump_q;
          offset_q <= row_q + jump_q;
        end else begin
          column_q <= column_q + 1'b1;
          row_q    <= row_q + 1'b1;
          offset_q <= row_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Read address
  // ==========================================================================
  read_side_t                   issue_side;
  read_side_t                   side_read_q;
  read_side_t                   side_data_q;
  read_side_t                   side_norm_q;
  logic       [WordAddrWidth:0] address_sum_q;

  always_comb begin
    issue_side              = '0;
    issue_side.valid        = running_q;
    issue_side.last         = last_issue;
    issue_side.q            = q_q;
    issue_side.radix        = radix_q;
    issue_side.offset       = offset_q;
    issue_side.first_column = (column_q == '0);
    issue_side.step         = step_q;
    issue_side.shift        = shift_q;
    issue_side.base_out     = base_out_q;
    issue_side.info         = info_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_read_q.valid <= 1'b0;
      side_data_q.valid <= 1'b0;
      side_norm_q.valid <= 1'b0;
    end else begin
      side_read_q.valid <= issue_side.valid;
      side_data_q.valid <= side_read_q.valid;
      side_norm_q.valid <= side_data_q.valid;
    end
  end

  always_ff @(posedge clk) begin
    side_read_q[$bits(read_side_t)-2:0] <= issue_side[$bits(read_side_t)-2:0];
    side_data_q[$bits(read_side_t)-2:0] <= side_read_q[$bits(read_side_t)-2:0];
    side_norm_q[$bits(read_side_t)-2:0] <= side_data_q[$bits(read_side_t)-2:0];
    address_sum_q <= (WordAddrWidth + 1)'(base_in_q) + (WordAddrWidth + 1)'(offset_q);
  end

  assign rd_en         = side_read_q.valid;
  assign rd_addr       = word_wrap(address_sum_q);
  assign release_block = side_read_q.valid && side_read_q.last;
  assign release_words = SizeQuarter[side_read_q.info.size];

  // ==========================================================================
  // Normalization
  // ==========================================================================
  lanes_t normal_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DftLanes; lane++) begin
      normal_q[lane].re <= normalize(rd_data[lane].re, side_data_q.shift);
      normal_q[lane].im <= normalize(rd_data[lane].im, side_data_q.shift);
    end
  end

  // ==========================================================================
  // Group schedule
  // ==========================================================================
  // Output p of a group is computed GroupDelay cycles after word p of the
  // group was read. The butterfly thus works in the read cycles shifted by a
  // fixed delay, and a block of smaller radix starts right behind a larger
  // one. The history taps need the words of a group on consecutive cycles.
  read_side_t                   group_side_q     [GroupDelay];
  read_side_t                   group_side;
  lanes_t                       history_q        [HistoryDepth];
  logic                         next_group_start;
  logic                         next_first_column;
  crt_t                         next_step;
  crt_t                         column_step_q;
  crt_t                         exponent_q;

  assign group_side        = group_side_q[GroupDelay-1];
  assign next_group_start  = group_side_q[GroupDelay-2].valid && group_side_q[GroupDelay-2].q == '0;
  assign next_first_column = group_side_q[GroupDelay-2].first_column;
  assign next_step         = group_side_q[GroupDelay-2].step;

  // The shift and the twiddle step were used at earlier stages
  logic unused_group;
  assign unused_group = ^{group_side.shift, group_side.first_column, group_side.step};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < GroupDelay; i++) group_side_q[i].valid <= 1'b0;
    end else begin
      group_side_q[0].valid <= side_norm_q.valid;
      for (int i = 1; i < GroupDelay; i++) group_side_q[i].valid <= group_side_q[i-1].valid;
    end
  end

  always_ff @(posedge clk) begin
    group_side_q[0][$bits(read_side_t)-2:0] <= side_norm_q[$bits(read_side_t)-2:0];
    for (int i = 1; i < GroupDelay; i++) begin
      group_side_q[i][$bits(read_side_t)-2:0] <= group_side_q[i-1][$bits(read_side_t)-2:0];
    end

    history_q[0] <= normal_q;
    for (int i = 1; i < HistoryDepth; i++) history_q[i] <= history_q[i-1];
  end

  // Twiddle exponent of the next output
  always_ff @(posedge clk) begin
    if (next_group_start) begin
      column_step_q <= next_first_column ? '0 : crt_add(column_step_q, next_step);
      exponent_q    <= '0;
    end else begin
      exponent_q <= crt_add(exponent_q, column_step_q);
    end
  end

  // ==========================================================================
  // Butterfly
  // ==========================================================================
  write_side_t                              output_side;
  write_side_t                              write_side;
  cplx16_t     [MaxRadix-1:0]               coefficient_q;
  cplx16_t     [DftLanes-1:0][MaxRadix-1:0] operand_q;
  logic signed [SumWidth-1:0]               real_part_q    [DftLanes] [MaxRadix] [2];
  logic signed [SumWidth-1:0]               imag_part_q    [DftLanes] [MaxRadix] [2];
  logic signed [SumWidth-1:0]               real_term_q    [DftLanes] [MaxRadix];
  logic signed [SumWidth-1:0]               imag_term_q    [DftLanes] [MaxRadix];
  logic signed [SumWidth-1:0]               real_pair_q    [DftLanes] [       3];
  logic signed [SumWidth-1:0]               imag_pair_q    [DftLanes] [       3];
  logic signed [SumWidth-1:0]               real_quad_q    [DftLanes] [       2];
  logic signed [SumWidth-1:0]               imag_quad_q    [DftLanes] [       2];
  logic signed [SumWidth-1:0]               real_total_q   [DftLanes];
  logic signed [SumWidth-1:0]               imag_total_q   [DftLanes];
  lanes_t                                   butterfly_q;
  lanes_t                                   butterfly_late;
  cplx16_t                                  twiddle;
  lanes_t                                   rotated;

  function automatic logic signed [IqWidth-1:0] round_sum(input logic signed [SumWidth-1:0] value);
    logic signed [SumWidth-1:0] rounded;
    rounded = (value + SumWidth'(1 << 13)) >>> 14;
    if (rounded > SumWidth'(32767)) return 16'sh7fff;
    if (rounded < -SumWidth'(32768)) return -16'sh8000;
    return rounded[IqWidth-1:0];
  endfunction

  always_comb begin
    output_side          = '0;
    output_side.valid    = group_side.valid;
    output_side.last     = group_side.last;
    output_side.offset   = group_side.offset;
    output_side.base_out = group_side.base_out;
    output_side.info     = group_side.info;
  end

  // Coefficients and operands, word q of output p taps history 4 + p - q
  always_ff @(posedge clk) begin
    if (group_side.valid) begin
      for (int q = 0; q < MaxRadix; q++) begin
        coefficient_q[q] <= group_side.info.inverse ?
            conjugate(Coefficient[group_side.radix-1'b1][group_side.q][q]) :
            Coefficient[group_side.radix-1'b1][group_side.q][q];
        for (int p = 0; p < MaxRadix; p++) begin
          if (group_side.q == 3'(p)) begin
            for (int lane = 0; lane < DftLanes; lane++) begin
              operand_q[lane][q] <= (3'(q) < group_side.radix) ?
                  history_q[MaxRadix-1+p-q][lane] : '0;
            end
          end
        end
      end
    end
  end

  // Products, terms and adder tree
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DftLanes; lane++) begin
      for (int q = 0; q < MaxRadix; q++) begin
        real_part_q[lane][q][0] <= operand_q[lane][q].re * coefficient_q[q].re;
        real_part_q[lane][q][1] <= operand_q[lane][q].im * coefficient_q[q].im;
        imag_part_q[lane][q][0] <= operand_q[lane][q].re * coefficient_q[q].im;
        imag_part_q[lane][q][1] <= operand_q[lane][q].im * coefficient_q[q].re;
        real_term_q[lane][q]    <= real_part_q[lane][q][0] - real_part_q[lane][q][1];
        imag_term_q[lane][q]    <= imag_part_q[lane][q][0] + imag_part_q[lane][q][1];
      end
      real_pair_q[lane][0] <= real_term_q[lane][0] + real_term_q[lane][1];
      real_pair_q[lane][1] <= real_term_q[lane][2] + real_term_q[lane][3];
      real_pair_q[lane][2] <= real_term_q[lane][4];
      imag_pair_q[lane][0] <= imag_term_q[lane][0] + imag_term_q[lane][1];
      imag_pair_q[lane][1] <= imag_term_q[lane][2] + imag_term_q[lane][3];
      imag_pair_q[lane][2] <= imag_term_q[lane][4];
      real_quad_q[lane][0] <= real_pair_q[lane][0] + real_pair_q[lane][1];
      real_quad_q[lane][1] <= real_pair_q[lane][2];
      imag_quad_q[lane][0] <= imag_pair_q[lane][0] + imag_pair_q[lane][1];
      imag_quad_q[lane][1] <= imag_pair_q[lane][2];
      real_total_q[lane]   <= real_quad_q[lane][0] + real_quad_q[lane][1];
      imag_total_q[lane]   <= imag_quad_q[lane][0] + imag_quad_q[lane][1];
      butterfly_q[lane].re <= round_sum(real_total_q[lane]);
      butterfly_q[lane].im <= round_sum(imag_total_q[lane]);
    end
  end

  zm_dft_delay #(
      .WIDTH(LaneWidth),
      .DEPTH(TwiddleLatency - DotLatency)
  ) u_butterfly_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (butterfly_q),
      .out_data(butterfly_late)
  );

  // ==========================================================================
  // Twiddle
  // ==========================================================================
  zm_dft_twiddle u_twiddle (
      .clk     (clk),
      .rst_n   (rst_n),
      .exponent(exponent_q),
      .inverse (group_side.info.inverse),
      .twiddle (twiddle)
  );

  for (genvar lane = 0; lane < DftLanes; lane++) begin : g_rotate
    zm_dft_cmul u_rotate (
        .clk    (clk),
        .a      (butterfly_late[lane]),
        .b      (twiddle),
        .product(rotated[lane])
    );
  end

  // ==========================================================================
  // Write
  // ==========================================================================
  zm_dft_delay #(
      .WIDTH(1),
      .DEPTH(WriteLatency),
      .RESET(1'b1)
  ) u_valid_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (output_side.valid),
      .out_data(write_side.valid)
  );

  zm_dft_delay #(
      .WIDTH($bits(write_side_t) - 1),
      .DEPTH(WriteLatency)
  ) u_side_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (output_side[$bits(write_side_t)-2:0]),
      .out_data(write_side[$bits(write_side_t)-2:0])
  );

  assign wr_en = write_side.valid;
  assign wr_addr = word_wrap(
      (WordAddrWidth + 1)'(write_side.base_out) + (WordAddrWidth + 1)'(write_side.offset)
  );
  assign wr_data = rotated;
  assign commit = write_side.valid && write_side.last;
  assign commit_info = write_side.info;
  assign commit_base = write_side.base_out;

endmodule
