// ============================================================================
// zm_ufloat_front.sv : stage control and normalization for zm_recip, zm_rsqrt
// ============================================================================

module zm_ufloat_front
  import zm_pkg::*;
#(
    parameter int unsigned TAG_WIDTH = 1,
    parameter int unsigned LATENCY   = 10,
    parameter int unsigned EXP_WIDTH = 10
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic        [TAG_WIDTH-1:0] in_tag,
    input  ufloat_t                     in_value,
    output logic        [    LATENCY:1] stage_valid,
    output logic        [TAG_WIDTH-1:0] out_tag,
    output logic        [         15:0] norm_mant,
    output logic signed [EXP_WIDTH-1:0] norm_exp,
    output logic                        norm_zero
);

  typedef logic signed [EXP_WIDTH-1:0] wide_exp_t;

  function automatic logic [3:0] leading_zeros(logic [15:0] value);
    leading_zeros = 4'd0;
    for (int i = 0; i < 16; i++) begin
      if (value[i]) begin
        leading_zeros = 4'(15 - i);
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Valid and tag pipeline
  // --------------------------------------------------------------------------
  logic [LATENCY:1]                valid_q;
  logic [LATENCY:1][TAG_WIDTH-1:0] tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tag_q[1] <= in_tag;
    end
  end

  for (genvar s = 2; s <= LATENCY; s++) begin : g_tag
    always_ff @(posedge clk) begin
      if (valid_q[s-1]) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  assign stage_valid = valid_q;
  assign out_tag     = tag_q[LATENCY];

  // --------------------------------------------------------------------------
  // 1: leading zeros
  // --------------------------------------------------------------------------
  logic        [15:0] mant1_q;
  logic signed [ 7:0] exp1_q;
  logic        [ 3:0] shift1_q;
  logic               zero1_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mant1_q  <= in_value.mant;
      exp1_q   <= in_value.exp;
      shift1_q <= leading_zeros(in_value.mant);
      zero1_q  <= (in_value.mant == '0);
    end
  end

  // --------------------------------------------------------------------------
  // 2: normalize
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      norm_mant <= mant1_q << shift1_q;
      norm_exp  <= wide_exp_t'(exp1_q) - wide_exp_t'(shift1_q);
      norm_zero <= zero1_q;
    end
  end

endmodule
