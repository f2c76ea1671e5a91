// ============================================================================
// zm_gram_readout.sv : shared exponent, quantization and Gram beats
// ============================================================================

module zm_gram_readout #(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // Accumulator banks
    input  logic                   [                          1:0] bank_full,
    input  zm_gram_pkg::gram_tag_t                                 bank_tag     [2],
    input  logic signed            [                          9:0] bank_exp_base[2],
    input  logic                   [                         30:0] bank_diag_or [2],
    output logic                                                   read_valid,
    output logic                                                   read_bank,
    output logic                   [zm_gram_pkg::BeatIdxWidth-1:0] read_group,
    output logic                                                   read_release,
    input  logic                   [             NUM_ANT/8*64-1:0] read_data,

    // Gram beats
    output logic                    out_valid,
    input  logic                    out_ready,
    output logic                    out_last,
    output zm_gram_pkg::gram_beat_t out_beat
);

  import zm_pkg::*;
  import zm_gram_pkg::*;

  localparam int unsigned EntryBeat = NUM_ANT / AntPerGroup;
  localparam int unsigned NumEntry = NUM_LAYER * (NUM_LAYER + 1) / 2;
  localparam int unsigned NumGroup = NumEntry / EntryBeat;
  localparam int unsigned GroupWidth = BeatIdxWidth;
  localparam int unsigned AccWidth = 32;
  localparam int unsigned WideWidth = 48;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned CreditWidth = $clog2(FifoDepth + 1);
  localparam int unsigned BeatWidth = $bits(gram_beat_t);

  typedef enum logic [1:0] {
    READ_IDLE     = 2'd0,
    READ_EXPONENT = 2'd1,
    READ_GROUPS   = 2'd2
  } read_state_e;

  typedef struct packed {
    gram_tag_t         tag;
    logic signed [7:0] exp;
    logic signed [5:0] shift;
  } matrix_t;

  function automatic logic is_diagonal(input int unsigned n);
    int unsigned remaining = n;
    for (int unsigned p = 0; p < NUM_LAYER; p++) begin
      if (remaining == 0) return 1'b1;
      if (remaining < NUM_LAYER - p) return 1'b0;
      remaining -= NUM_LAYER - p;
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Shared exponent from the largest diagonal bit
  // --------------------------------------------------------------------------
  read_state_e                   state;
  logic                          bank;
  logic        [ GroupWidth-1:0] group;
  logic        [CreditWidth-1:0] credit;
  matrix_t                       matrix;
  logic        [            4:0] bit_length;
  logic signed [           10:0] exp_wide;
  logic                          fifo_pop;

  always_comb begin
    bit_length = '0;
    for (int i = 0; i < 31; i++) begin
      if (bank_diag_or[bank][i]) begin
        bit_length = 5'(i + 1);
      end
    end
  end

  assign exp_wide = 11'(bank_exp_base[bank]) + 11'(signed'({1'b0, bit_length})) - 11'sd15;

  assign read_valid   = (state == READ_GROUPS) && credit != '0;
  assign read_bank    = bank;
  assign read_group   = group;
  assign read_release = read_valid && group == GroupWidth'(NumGroup - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= READ_IDLE;
      bank  <= 1'b0;
      group <= '0;
    end else begin
      case (state)
        READ_IDLE: begin
          if (bank_full[bank]) begin
            state <= READ_EXPONENT;
          end
        end
        READ_EXPONENT: begin
          state <= READ_GROUPS;
          group <= '0;
        end
        READ_GROUPS: begin
          if (read_valid) begin
            group <= group + 1'b1;
            if (read_release) begin
              state <= READ_IDLE;
              bank  <= ~bank;
            end
          end
        end
        default: state <= READ_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == READ_EXPONENT) begin
      matrix.tag   <= bank_tag[bank];
      matrix.shift <= 6'(signed'({1'b0, bit_length})) - 6'sd15;
      if (exp_wide > 11'sd127) begin
        matrix.exp <= 8'sd127;
      end else if (exp_wide < -11'sd128) begin
        matrix.exp <= -8'sd128;
      end else begin
        matrix.exp <= 8'(exp_wide);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output credits
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit <= CreditWidth'(FifoDepth);
    end else begin
      credit <= credit - CreditWidth'(read_valid) + CreditWidth'(fifo_pop);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: shift into a 17-bit window
  // --------------------------------------------------------------------------
  logic                           stage1_valid;
  logic                           stage2_valid;
  logic        [  GroupWidth-1:0] stage1_group;
  logic        [  GroupWidth-1:0] stage2_group;
  matrix_t                        stage1_matrix;
  matrix_t                        stage2_matrix;
  logic signed [            16:0] window_re     [EntryBeat];
  logic signed [            16:0] window_im     [EntryBeat];
  cplx16_t     [MaxEntryBeat-1:0] entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else begin
      stage1_valid <= read_valid;
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_group  <= group;
    stage1_matrix <= matrix;
    stage2_group  <= stage1_group;
    stage2_matrix <= stage1_matrix;
  end

  function automatic logic signed [16:0] window(input logic signed [AccWidth-1:0] value,
                                                input logic signed [5:0] shift);
    logic signed [WideWidth-1:0] wide;
    wide = WideWidth'(value);
    if (shift > 6'sd0) begin
      wide = wide >>> (shift - 6'sd1);
    end else begin
      wide = wide <<< (6'sd1 - shift);
    end
    if (wide > WideWidth'(65535)) begin
      return 17'sd65535;
    end else if (wide < -WideWidth'(65536)) begin
      return -17'sd65536;
    end
    return 17'(wide);
  endfunction

  always_ff @(posedge clk) begin
    for (int e = 0; e < EntryBeat; e++) begin
      logic signed [AccWidth-1:0] value_re;
      logic signed [AccWidth-1:0] value_im;
      value_re = read_data[e*2*AccWidth+:AccWidth];
      value_im = read_data[e*2*AccWidth+AccWidth+:AccWidth];
      // Downlink entries are the conjugate, taken before rounding
      if (stage1_matrix.tag.client == CLIENT_DOWNLINK) begin
        value_im = -value_im;
      end
      window_re[e] <= window(value_re, stage1_matrix.shift);
      window_im[e] <= window(value_im, stage1_matrix.shift);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: round half up and saturate
  // --------------------------------------------------------------------------
  function automatic logic signed [15:0] round_window(input logic signed [16:0] value);
    logic signed [17:0] sum;
    sum = 18'(value) + 18'sd1;
    if (sum > 18'sd65535) begin
      return 16'sd32767;
    end
    return 16'(sum >>> 1);
  endfunction

  always_comb begin
    entry = '0;
    for (int e = 0; e < EntryBeat; e++) begin
      entry[e].re = round_window(window_re[e]);
      entry[e].im = round_window(window_im[e]);
      for (int g = 0; g < NumGroup; g++) begin
        if (stage2_group == GroupWidth'(g) && is_diagonal(g * EntryBeat + e)) begin
          entry[e].im = '0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output FIFO
  // --------------------------------------------------------------------------
  gram_beat_t                           push_beat;
  logic       [            BeatWidth:0] fifo_out;
  logic                                 fifo_in_ready;
  logic       [$clog2(FifoDepth+1)-1:0] fifo_count;

  always_comb begin
    push_beat.tag   = stage2_matrix.tag;
    push_beat.exp   = stage2_matrix.exp;
    push_beat.beat  = stage2_group;
    push_beat.entry = entry;
  end

  zm_fifo #(
      .WIDTH(BeatWidth + 1),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage2_valid),
      .in_ready (fifo_in_ready),
      .in_data  ({stage2_group == GroupWidth'(NumGroup - 1), push_beat}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  logic unused_status;

  assign unused_status = ^{fifo_in_ready, fifo_count, stage2_matrix.shift};

  assign fifo_pop = out_valid && out_ready;
  assign out_last = fifo_out[BeatWidth];
  assign out_beat = fifo_out[BeatWidth-1:0];

endmodule
