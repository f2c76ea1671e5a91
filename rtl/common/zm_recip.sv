// ============================================================================
// zm_recip.sv : pipelined reciprocal of a ufloat_t
// ============================================================================

module zm_recip
  import zm_pkg::*;
#(
    parameter  int unsigned TAG_WIDTH = 1,
    localparam int unsigned LATENCY   = 10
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
  // exp_low = -e - 1 for a mantissa below 2^16, exp_high = -e when the
  // rounded mantissa reaches 2^16
  logic      [15:0] seed2;
  logic      [15:0] mant3_q;
  logic      [15:0] y0_3_q;
  wide_exp_t        exp_low_q [3:9];
  wide_exp_t        exp_high_q[3:9];
  logic             zero_q    [3:9];

  zm_recip_seed u_seed (
      .index(mant2_q[14:9]),
      .seed (seed2)
  );

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      mant3_q       <= mant2_q;
      y0_3_q        <= seed2;
      exp_low_q[3]  <= ~exp2_q;
      exp_high_q[3] <= -exp2_q;
      zero_q[3]     <= zero2_q;
    end
  end

  // --------------------------------------------------------------------------
  // 4 to 6: first Newton step
  // --------------------------------------------------------------------------
  // The residual 2^31 - 1 - m*y is the inverted product, because every
  // iterate stays below 1/m. Only the product bits kept by the next stage
  // are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] product4;
  logic [31:0] product5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] mant4_q;
  logic [15:0] y0_4_q;
  logic [15:0] residual4_q;
  logic [15:0] mant5_q;
  logic [15:0] y0_5_q;
  logic [ 9:0] step5_q;
  logic [15:0] mant6_q;
  logic [15:0] y1_6_q;

  assign product4 = mant3_q * y0_3_q;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      mant4_q     <= mant3_q;
      y0_4_q      <= y0_3_q;
      residual4_q <= ~product4[24:9];
    end
  end

  assign product5 = y0_4_q * residual4_q;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      mant5_q <= mant4_q;
      y0_5_q  <= y0_4_q;
      step5_q <= product5[31:22];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      mant6_q <= mant5_q;
      y1_6_q  <= y0_5_q + 16'(step5_q);
    end
  end

  // --------------------------------------------------------------------------
  // 7 to 9: second Newton step with rounding
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] product7;
  logic [31:0] product8;
  logic [24:0] sum9;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [15:0] y1_7_q;
  logic [15:0] residual7_q;
  logic [15:0] y1_8_q;
  logic [12:0] step8_q;
  logic [16:0] rounded9_q;

  assign product7 = mant6_q * y1_6_q;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      y1_7_q      <= y1_6_q;
      residual7_q <= ~product7[19:4];
    end
  end

  assign product8 = y1_7_q * residual7_q;

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      y1_8_q  <= y1_7_q;
      step8_q <= product8[31:19];
    end
  end

  assign sum9 = {1'b0, y1_8_q, 8'h80} + 25'(step8_q);

  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      rounded9_q <= sum9[24:8];
    end
  end

  // --------------------------------------------------------------------------
  // Exponent and zero delay
  // --------------------------------------------------------------------------
  for (genvar s = 4; s <= 9; s++) begin : g_side
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        exp_low_q[s]  <= exp_low_q[s-1];
        exp_high_q[s] <= exp_high_q[s-1];
        zero_q[s]     <= zero_q[s-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // 10: result
  // --------------------------------------------------------------------------
  wide_exp_t result_exp;

  assign result_exp = rounded9_q[16] ? exp_high_q[9] : exp_low_q[9];

  always_ff @(posedge clk) begin
    if (valid_q[9]) begin
      out_zero <= zero_q[9];
      if (zero_q[9] || (result_exp > wide_exp_t'(127))) begin
        out_value.mant <= 16'hffff;
        out_value.exp  <= 8'sd127;
      end else begin
        out_value.mant <= rounded9_q[16] ? 16'h8000 : rounded9_q[15:0];
        out_value.exp  <= result_exp[7:0];
      end
    end
  end

endmodule
