// ============================================================================
// zm_inv_ufloat.sv : positive fixed-point value to ufloat_t
// ============================================================================

module zm_inv_ufloat
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned FRAC      = 16,
    parameter int unsigned TAG_WIDTH = 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic    [TAG_WIDTH-1:0] in_tag,
    input  logic    [         31:0] in_value,
    output logic                    out_valid,
    output logic    [TAG_WIDTH-1:0] out_tag,
    output ufloat_t                 out_value
);

  logic        [          2:0] valid_q;
  logic        [TAG_WIDTH-1:0] tag_q    [3];
  logic        [         31:0] value1_q;
  logic        [          5:0] msb1_q;
  logic                        zero1_q;
  logic signed [  WideWidth:0] half2_q;
  logic        [          5:0] msb2_q;
  logic                        zero2_q;
  logic signed [         31:0] rounded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Leading one
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    tag_q[0] <= in_tag;
    value1_q <= in_value;
    msb1_q   <= msb_index(WideWidth'(in_value));
    zero1_q  <= (in_value == '0);
  end

  // --------------------------------------------------------------------------
  // Normalize
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    tag_q[1] <= tag_q[0];
    half2_q  <= scale_step(wide_t'({1'b0, value1_q}), shift_t'(15) - shift_t'(msb1_q));
    msb2_q   <= msb1_q;
    zero2_q  <= zero1_q;
  end

  // --------------------------------------------------------------------------
  // Round, renormalize on carry out
  // --------------------------------------------------------------------------
  assign rounded = round_sat32(half2_q);

  always_ff @(posedge clk) begin
    tag_q[2] <= tag_q[1];
    if (zero2_q) begin
      out_value.mant <= '0;
      out_value.exp  <= '0;
    end else if (rounded == 32'sh0001_0000) begin
      out_value.mant <= 16'h8000;
      out_value.exp  <= 8'(signed'({2'b0, msb2_q}) + 8'sd1 - 8'(FRAC));
    end else begin
      out_value.mant <= rounded[15:0];
      out_value.exp  <= 8'(signed'({2'b0, msb2_q}) - 8'(FRAC));
    end
  end

  assign out_valid = valid_q[2];
  assign out_tag   = tag_q[2];

endmodule
