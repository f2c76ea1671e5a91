// ============================================================================
// zm_dft_output.sv : natural-order read and final scale
// ============================================================================

module zm_dft_output (
    input logic clk,
    input logic rst_n,

    // Source store
    input  logic                                                  head_valid,
    input  zm_dft_pkg::dft_info_t                                 head_info,
    input  logic                  [zm_dft_pkg::WordAddrWidth-1:0] head_base,
    output logic                                                  pop,
    output logic                                                  rd_en,
    output logic                  [zm_dft_pkg::WordAddrWidth-1:0] rd_addr,
    input  zm_dft_pkg::lanes_t                                    rd_data,
    output logic                                                  release_block,
    output logic                  [ zm_dft_pkg::QuarterWidth-1:0] release_words,

    // Output beats
    output logic              out_valid,
    input  logic              out_ready,
    output logic              out_last,
    output zm_pkg::dft_beat_t out_data
);

  import zm_pkg::*;
  import zm_dft_pkg::*;
  import zm_dft_table_pkg::*;

  localparam int unsigned FifoDepth = 16;
  localparam int unsigned FifoCount = $clog2(FifoDepth + 1);
  localparam int unsigned ProductWidth = 31;
  localparam int unsigned RoundWidth = 33;
  localparam int unsigned ShiftWidth = 40;
  localparam int unsigned ScaleLatency = 4;
  localparam int unsigned MaxShift = 31;

  typedef struct packed {
    logic                    last;
    logic [SizeIdxWidth-1:0] size;
    logic signed [7:0]       shift;
    logic [14:0]             scale;
    logic                    inverse;
    block_tag_t              block;
  } read_side_t;

  typedef struct packed {
    logic      last;
    dft_beat_t beat;
  } fifo_entry_t;

  // ==========================================================================
  // Read issue
  // ==========================================================================
  logic                            running_q;
  logic        [ QuarterWidth-1:0] issued_q;
  logic        [ QuarterWidth-1:0] quarter_q;
  logic        [              2:0] digit_q    [NumSlots];
  logic        [              2:0] radix_q    [NumSlots];
  logic signed [             11:0] delta_q    [NumSlots];
  logic        [ QuarterWidth-1:0] offset_q;
  logic        [WordAddrWidth-1:0] base_q;
  logic signed [              7:0] shift_q;
  logic        [             14:0] scale_q;
  dft_info_t                       info_q;
  logic        [    FifoCount-1:0] inflight_q;
  logic        [    FifoCount-1:0] fifo_count;
  logic                            credit_ok;
  logic                            issue;
  logic                            last_issue;
  logic                            start;
  logic                            push;

  assign credit_ok  = (6'(fifo_count) + 6'(inflight_q)) < 6'(FifoDepth);
  assign issue      = running_q && credit_ok;
  assign last_issue = issue && (issued_q == quarter_q - 1'b1);
  assign start      = head_valid && (!running_q || last_issue);
  assign pop        = start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q  <= 1'b0;
      inflight_q <= '0;
    end else begin
      if (start) begin
        running_q <= 1'b1;
      end else if (last_issue) begin
        running_q <= 1'b0;
      end
      inflight_q <= inflight_q + FifoCount'(issue) - FifoCount'(push);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      issued_q  <= '0;
      quarter_q <= SizeQuarter[head_info.size];
      offset_q  <= '0;
      base_q    <= head_base;
      scale_q   <= SizeScale[head_info.size];
      shift_q   <= 8'sd14 + 8'(SizeScaleShift[head_info.size]) - head_info.exponent;
      info_q    <= head_info;
      for (int slot = 0; slot < NumSlots; slot++) begin
        digit_q[slot] <= '0;
        radix_q[slot] <= SlotRadix[head_info.size][slot];
        delta_q[slot] <= SlotDigit[head_info.size][slot];
      end
    end else if (issue) begin
      issued_q <= issued_q + 1'b1;

      // Mixed-radix count with slot 0 least significant
      begin : digit_step
        logic carry;
        carry = 1'b1;
        for (int slot = 0; slot < NumSlots; slot++) begin
          if (carry) begin
            if (digit_q[slot] == radix_q[slot] - 1'b1) begin
              digit_q[slot] <= '0;
            end else begin
              digit_q[slot] <= digit_q[slot] + 1'b1;
              offset_q      <= QuarterWidth'(12'(offset_q) + delta_q[slot]);
              carry = 1'b0;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Read
  // ==========================================================================
  logic                         read_q;
  logic                         data_q;
  logic       [WordAddrWidth:0] address_sum_q;
  read_side_t                   issue_side;
  read_side_t                   side_read_q;
  read_side_t                   side_data_q;
  read_side_t                   side_fifo;

  always_comb begin
    issue_side.last    = last_issue;
    issue_side.size    = info_q.size;
    issue_side.shift   = shift_q;
    issue_side.scale   = scale_q;
    issue_side.inverse = info_q.inverse;
    issue_side.block   = info_q.block;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      data_q <= 1'b0;
    end else begin
      read_q <= issue;
      data_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    address_sum_q <= (WordAddrWidth + 1)'(base_q) + (WordAddrWidth + 1)'(offset_q);
    side_read_q   <= issue_side;
    side_data_q   <= side_read_q;
  end

  assign rd_en         = read_q;
  assign rd_addr       = word_wrap(address_sum_q);
  assign release_block = read_q && side_read_q.last;
  assign release_words = SizeQuarter[side_read_q.size];

  // ==========================================================================
  // Final scale
  // ==========================================================================
  logic signed [ProductWidth-1:0] product_q  [DftLanes] [2];
  logic signed [  RoundWidth-1:0] rounded_q  [DftLanes] [2];
  logic signed [  ShiftWidth-1:0] shifted_q  [DftLanes] [2];
  lanes_t                         scaled_q;
  logic signed [             7:0] shift_stage[       3];

  function automatic logic signed [IqWidth-1:0] saturate(input logic signed [ShiftWidth-1:0] value);
    if (value > ShiftWidth'(32767)) return 16'sh7fff;
    if (value < -ShiftWidth'(32768)) return -16'sh8000;
    return value[IqWidth-1:0];
  endfunction

  function automatic logic signed [RoundWidth-1:0] half_of(input logic signed [7:0] shift);
    if (shift <= 8'sd0) return '0;
    if (shift >= 8'(MaxShift)) return RoundWidth'(1) <<< (MaxShift - 1);
    return RoundWidth'(1) <<< (shift - 8'sd1);
  endfunction

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < DftLanes; lane++) begin
      product_q[lane][0] <= rd_data[lane].re * $signed({1'b0, side_data_q.scale});
      product_q[lane][1] <= rd_data[lane].im * $signed({1'b0, side_data_q.scale});
    end
    shift_stage[0] <= side_data_q.shift;

    for (int lane = 0; lane < DftLanes; lane++) begin
      for (int part = 0; part < 2; part++) begin
        rounded_q[lane][part] <= RoundWidth'(product_q[lane][part]) + half_of(shift_stage[0]);
      end
    end
    shift_stage[1] <= shift_stage[0];

    for (int lane = 0; lane < DftLanes; lane++) begin
      for (int part = 0; part < 2; part++) begin
        if (shift_stage[1] <= 8'sd0) begin
          shifted_q[lane][part] <= ShiftWidth'(rounded_q[lane][part]) <<< (-shift_stage[1]);
        end else if (shift_stage[1] >= 8'(MaxShift)) begin
          shifted_q[lane][part] <= ShiftWidth'(rounded_q[lane][part]) >>> MaxShift;
        end else begin
          shifted_q[lane][part] <= ShiftWidth'(rounded_q[lane][part]) >>> shift_stage[1];
        end
      end
    end
    shift_stage[2] <= shift_stage[1];

    for (int lane = 0; lane < DftLanes; lane++) begin
      scaled_q[lane].re <= saturate(shifted_q[lane][0]);
      scaled_q[lane].im <= saturate(shifted_q[lane][1]);
    end
  end

  zm_dft_delay #(
      .WIDTH(1),
      .DEPTH(ScaleLatency),
      .RESET(1'b1)
  ) u_valid_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (data_q),
      .out_data(push)
  );

  zm_dft_delay #(
      .WIDTH($bits(read_side_t)),
      .DEPTH(ScaleLatency)
  ) u_side_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (side_data_q),
      .out_data(side_fifo)
  );

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  fifo_entry_t fifo_in;
  fifo_entry_t fifo_out;
  logic        fifo_ready;
  logic        fifo_valid;

  always_comb begin
    fifo_in.last         = side_fifo.last;
    fifo_in.beat.sample  = scaled_q;
    fifo_in.beat.inverse = side_fifo.inverse;
    fifo_in.beat.block   = side_fifo.block;
  end

  zm_fifo #(
      .WIDTH($bits(fifo_entry_t)),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_valid),
      .out_ready(out_ready && rst_n),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  logic [ 7:0] unused_exponent;
  logic [28:0] unused_side;
  assign unused_exponent = info_q.exponent;
  assign unused_side     = {side_fifo.size, side_fifo.shift, side_fifo.scale};

  // The read credit keeps the FIFO from filling, so its ready is not needed
  logic unused_ready;
  assign unused_ready = fifo_ready;

  // Nothing is offered while in reset, before the FIFO count is known
  assign out_valid = rst_n && fifo_valid;
  assign out_last = fifo_out.last;
  assign out_data = fifo_out.beat;

endmodule
