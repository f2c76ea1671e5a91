// ============================================================================
// zm_dfe_pkg.sv : equalizer store layouts and number helpers
// ============================================================================

package zm_dfe_pkg;

  import zm_pkg::*;

  // --------------------------------------------------------------------------
  // Store geometry
  // --------------------------------------------------------------------------
  localparam int unsigned UnitCount = SlotGranules;
  localparam int unsigned UnitWidth = GranuleWidth;
  localparam int unsigned XBanks = 4;
  localparam int unsigned TurnBanks = 4;
  localparam int unsigned TurnRows = NumSubcarrier / TurnBanks;
  localparam int unsigned TurnAddrWidth = $clog2(2 * TurnRows);
  localparam int unsigned TurnCountWidth = $clog2(2 * TurnRows + 1);
  localparam int unsigned ScalarAddrWidth = $clog2(2 * UnitCount);
  localparam int unsigned EqShift = 5;
  localparam int unsigned ExpWidth = 12;

  typedef logic signed [ExpWidth-1:0] exp_t;

  // Gain in the low half, weight in the high half
  typedef struct packed {
    ufloat_t weight;
    ufloat_t gain;
  } scalar_t;

  localparam int unsigned ScalarWidth = $bits(scalar_t);

  // --------------------------------------------------------------------------
  // Rounding helpers
  // --------------------------------------------------------------------------
  // Second step of a ufloat_t product: round bits 31 to 14 of the mantissa
  // product, the only bits that reach the result
  function automatic ufloat_t product_round(logic [17:0] product, exp_t exponent, logic zero);
    logic [17:0] rounded;
    logic [16:0] mant;
    exp_t        exp_sum;
    if (product[17]) begin
      rounded = {1'b0, product[17:1]} + 18'd1;
      exp_sum = exponent + exp_t'(1);
    end else begin
      rounded = {1'b0, product[16:0]} + 18'd1;
      exp_sum = exponent;
    end
    mant = 17'(rounded >> 1);
    if (mant[16]) begin
      mant    = 17'h08000;
      exp_sum = exp_sum + exp_t'(1);
    end
    if (zero || exp_sum < -exp_t'(128)) begin
      product_round = '0;
    end else if (exp_sum > exp_t'(127)) begin
      product_round = '{exp: 8'sd127, mant: 16'hffff};
    end else begin
      product_round = '{exp: 8'(exp_sum), mant: mant[15:0]};
    end
  endfunction

  // Unsigned fixed-point field with frac fraction bits, at most 32767
  function automatic logic [15:0] to_fixed(ufloat_t value, logic [6:0] frac);
    exp_t        shift;
    logic [47:0] wide;
    logic [17:0] part;
    shift = exp_t'(value.exp) - exp_t'(15) + exp_t'(frac);
    if (shift >= 0) begin
      wide = (shift > exp_t'(16)) ? ((value.mant != '0) ? 48'h7fff : 48'h0) :
          (48'(value.mant) << shift);
    end else if (shift < -exp_t'(17)) begin
      wide = '0;
    end else begin
      part = ({2'b0, value.mant} >> (-shift - exp_t'(1))) + 18'd1;
      wide = 48'(part >> 1);
    end
    to_fixed = (wide > 48'h7fff) ? 16'h7fff : wide[15:0];
  endfunction

  // kappa field, exponent in bits 15 to 11 and an 11-bit mantissa below it.
  // Every kappa has bit 15 of its mantissa set.
  function automatic logic [15:0] kappa_field(ufloat_t value);
    logic [11:0] rounded;
    exp_t        exponent;
    rounded  = 12'(value.mant[14:4]) + 12'(value.mant[3]);
    exponent = exp_t'(value.exp) + exp_t'(rounded[11]);
    if (exponent < 0 || !value.mant[15]) begin
      kappa_field = 16'h0000;
    end else if (exponent > exp_t'(31)) begin
      kappa_field = 16'hffff;
    end else begin
      kappa_field = {exponent[4:0], rounded[10:0]};
    end
  endfunction

endpackage
