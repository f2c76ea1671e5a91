// ============================================================================
// zm_rsqrt.sv : pipelined inverse square root of a ufloat_t
// ============================================================================

module zm_rsqrt
  import zm_pkg::*;
#(
    parameter  int unsigned TAG_WIDTH = 1,
    localparam int unsigned LATENCY   = 14
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic    [TAG_WIDTH-1:0] in_tag,
    input  ufloat_t                 in_value,
    output logic                    out_valid,
    output logic    [TAG_WIDTH-1:0] out_tag,
    output ufloat_t                 out_value,
    output logic                    out_zero
);

  localparam int unsigned ExpWidth = 10;

  typedef logic signed [ExpWidth-1:0] wide_exp_t;

  // --------------------------------------------------------------------------
  // 1 and 2: stage control and normalization
  // --------------------------------------------------------------------------
  logic      [LATENCY:1] valid_q;
  logic      [     15:0] mant2_q;
  wide_exp_t             exp2_q;
  logic                  zero2_q;

  zm_ufloat_front #(
      .TAG_WIDTH(TAG_WIDTH),
      .LATENCY  (LATENCY),
      .EXP_WIDTH(ExpWidth)
  ) u_front (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_tag     (in_tag),
      .in_value   (in_value),
      .stage_valid(valid_q),
      .out_tag    (out_tag),
      .norm_mant  (mant2_q),
      .norm_exp   (exp2_q),
      .norm_zero  (zero2_q)
  );

  assign out_valid = valid_q[LATENCY];

  // --------------------------------------------------------------------------
  // 3: seed and result exponents
  // --------------------------------------------------------------------------
  // An odd exponent moves one factor of two into the mantissa, which then
  // stands for 2m. With h = e >>> 1, exp_low = -h - 1 and exp_high = -h,
  // both within the 8-bit range.
  wide_exp_t          half2;
  logic        [15:0] mant_q    [3:LATENCY-1];
  logic               odd_q     [3:LATENCY-1];
  logic signed [ 7:0] exp_low_q [3:LATENCY-1];
  logic signed [ 7:0] exp_high_q[3:LATENCY-1];
  logic               zero_q    [3:LATENCY-1];
  logic        [15:0] seed2;
  logic        [15:0] y0_3_q;

  assign half2 = exp2_q >>> 1;

  zm_rsqrt_seed u_seed (
      .index({exp2_q[0], mant2_q[14:9]}),
      .seed (seed2)
  );

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      mant_q[3]     <= mant2_q;
      odd_q[3]      <= exp2_q[0];
      exp_low_q[3]  <= 8'(~half2);
      exp_high_q[3] <= 8'(-half2);
      zero_q[3]     <= zero2_q;
      y0_3_q        <= seed2;
    end
  end

  for (genvar s = 4; s <= LATENCY - 1; s++) begin : g_side
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        mant_q[s]     <= mant_q[s-1];
        odd_q[s]      <= odd_q[s-1];
        exp_low_q[s]  <= exp_low_q[s-1];
        exp_high_q[s] <= exp_high_q[s-1];
        zero_q[s]     <= zero_q[s-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // 4 to 8: first Newton step
  // --------------------------------------------------------------------------
  // Rounding y^2 only needs bits 31:14 of the square, so the rounding add is
  // 19 bits wide. Only the product bits kept by the next stage are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [31:0] square4;
  logic        [18:0] square_sum5;
  logic        [31:0] product6;
  logic signed [31:0] product7;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [15:0] y0_4_q;
  logic        [17:0] square4_q;
  logic        [15:0] y0_5_q;
  logic        [15:0] square5_q;
  logic        [15:0] y0_6_q;
  logic signed [15:0] residual6_q;
  logic        [15:0] y0_7_q;
  logic signed [10:0] step7_q;
  logic signed [17:0] sum8;
  logic        [15:0] y1_8_q;

  assign square4 = y0_3_q * y0_3_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      y0_4_q    <= y0_3_q;
      square4_q <= square4[31:14];
    end
  end

  assign square_sum5 = {1'b0, square4_q} + (odd_q[4] ? 19'd1 : 19'd2);

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      y0_5_q <= y0_4_q;
      if (!odd_q[4]) begin
        square5_q <= square_sum5[17:2];
      end else begin
        square5_q <= (square_sum5[18:17] != 2'b00) ? 16'hffff : square_sum5[16:1];
      end
    end
  end

  // The residual 2^31 - 1 - P is P with its low 31 bits inverted, read as
  // a signed number
  assign product6 = mant_q[5] * square5_q;

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      y0_6_q      <= y0_5_q;
      residual6_q <= ~product6[25:10];
    end
  end

  assign product7 = $signed({1'b0, y0_6_q[15:1]}) * residual6_q;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      y0_7_q  <= y0_6_q;
      step7_q <= product7[31:21];
    end
  end

  assign sum8 = $signed({2'b00, y0_7_q}) + 18'(step7_q);

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      if (sum8 < 0) begin
        y1_8_q <= 16'h0000;
      end else if (sum8 > 18'sh0ffff) begin
        y1_8_q <= 16'hffff;
      end else begin
        y1_8_q <= sum8[15:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // 9 to 13: second Newton step with rounding
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [31:0] square9;
  logic        [18:0] square_sum10;
  logic        [31:0] product11;
  logic signed [31:0] product12;
  logic signed [25:0] sum13;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [15:0] y1_9_q;
  logic        [17:0] square9_q;
  logic        [15:0] y1_10_q;
  logic        [15:0] square10_q;
  logic        [15:0] y1_11_q;
  logic signed [15:0] residual11_q;
  logic        [15:0] y1_12_q;
  logic signed [12:0] step12_q;
  logic        [16:0] rounded13_q;

  assign square9 = y1_8_q * y1_8_q;

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      y1_9_q    <= y1_8_q;
      square9_q <= square9[31:14];
    end
  end

  assign square_sum10 = {1'b0, square9_q} + (odd_q[9] ? 19'd1 : 19'd2);

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      y1_10_q <= y1_9_q;
      if (!odd_q[9]) begin
        square10_q <= square_sum10[17:2];
      end else begin
        square10_q <= (square_sum10[18:17] != 2'b00) ? 16'hffff : square_sum10[16:1];
      end
    end
  end

  assign product11 = mant_q[10] * square10_q;

  always_ff @(posedge clk) begin
    if (valid_q[10]) begin
      y1_11_q      <= y1_10_q;
      residual11_q <= ~product11[19:4];
    end
  end

  assign product12 = $signed({1'b0, y1_11_q[15:1]}) * residual11_q;

  always_ff @(posedge clk) begin
    if (valid_q[11]) begin
      y1_12_q  <= y1_11_q;
      step12_q <= product12[31:19];
    end
  end

  assign sum13 = $signed({2'b00, y1_12_q, 8'h80}) + 26'(step12_q);

  always_ff @(posedge clk) begin
    if (valid_q[12]) begin
      rounded13_q <= sum13[24:8];
    end
  end

  // --------------------------------------------------------------------------
  // 14: result
  // --------------------------------------------------------------------------
  logic signed [7:0] result_exp;

  assign result_exp = rounded13_q[16] ? exp_high_q[13] : exp_low_q[13];

  always_ff @(posedge clk) begin
    if (valid_q[13]) begin
      out_zero <= zero_q[13];
      if (zero_q[13]) begin
        out_value.mant <= 16'hffff;
        out_value.exp  <= 8'sd127;
      end else begin
        out_value.mant <= rounded13_q[16] ? 16'h8000 : rounded13_q[15:0];
        out_value.exp  <= result_exp;
      end
    end
  end

endmodule
