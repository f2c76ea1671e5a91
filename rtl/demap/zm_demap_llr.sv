// ============================================================================
// zm_demap_llr.sv : max-log LLR codes of one sample
// ============================================================================

module zm_demap_llr
  import zm_pkg::*;
  import zm_demap_pkg::*;
(
    input  logic                         clk,
    input  cplx16_t                      sample,
    input  ufloat_t                      weight,
    input  modulation_e                  modulation,
    output llr_code_t   [BitsPerSym-1:0] code
);

  localparam int unsigned Dims = 2;
  localparam int unsigned BitsPerDim = BitsPerSym / Dims;
  localparam int unsigned CoordWidth = 28;
  localparam int unsigned DistWidth = 29;
  localparam int unsigned ShiftWidth = 10;

  // --------------------------------------------------------------------------
  // Scale and weight products
  // --------------------------------------------------------------------------
  mod_index_t         mod_s1;
  logic signed [ 7:0] exp_s1;
  logic signed [31:0] prod_s1   [Dims];
  logic        [31:0] weight_s1;

  always_ff @(posedge clk) begin
    mod_s1     <= mod_index(modulation);
    exp_s1     <= weight.exp;
    prod_s1[0] <= sample.re * $signed(ScaleC[mod_index(modulation)]);
    prod_s1[1] <= sample.im * $signed(ScaleC[mod_index(modulation)]);
    weight_s1  <= weight.mant * InvPowerK[mod_index(modulation)];
  end

  // --------------------------------------------------------------------------
  // Coordinate and region
  // --------------------------------------------------------------------------
  mod_index_t                   mod_s2;
  logic signed [           7:0] exp_s2;
  logic signed [CoordWidth-1:0] coord_s2  [Dims];
  logic        [           3:0] region_s2 [Dims];
  logic        [          15:0] weight_s2;

  function automatic logic [3:0] region_of(logic signed [CoordWidth-1:0] coord, mod_index_t mod);
    logic signed [7:0] half_step;
    logic signed [7:0] top;
    half_step = 8'(coord >>> 21) + 8'(1 << mod);
    top       = 8'((2 << mod) - 1);
    if (half_step < 0) return 4'd0;
    if (half_step > top) return 4'(top);
    return 4'(half_step);
  endfunction

  logic signed [31:0] coord_full[Dims];

  always_comb begin
    for (int dim = 0; dim < Dims; dim++) begin
      coord_full[dim] = prod_s1[dim] >>> ScaleShift[mod_s1];
    end
  end

  always_ff @(posedge clk) begin
    mod_s2    <= mod_s1;
    exp_s2    <= exp_s1;
    weight_s2 <= 16'((weight_s1 + 32'd32768) >> 16);
    for (int dim = 0; dim < Dims; dim++) begin
      coord_s2[dim]  <= CoordWidth'(coord_full[dim]);
      region_s2[dim] <= region_of(CoordWidth'(coord_full[dim]), mod_s1);
    end
  end

  // --------------------------------------------------------------------------
  // Distance to the bit boundary
  // --------------------------------------------------------------------------
  mod_index_t                  mod_s3;
  logic signed [          7:0] exp_s3;
  logic        [         15:0] weight_s3;
  logic signed [DistWidth-1:0] dist_s3   [Dims][BitsPerDim];
  logic                        dneg_s3   [Dims][BitsPerDim];
  logic        [          3:0] dhalf_s3  [Dims][BitsPerDim];

  always_ff @(posedge clk) begin
    mod_s3    <= mod_s2;
    exp_s3    <= exp_s2;
    weight_s3 <= weight_s2;
    for (int dim = 0; dim < Dims; dim++) begin
      for (int j = 0; j < BitsPerDim; j++) begin
        logic [LevelEntryWidth-1:0] entry;
        entry = LevelTable[((int'(mod_s2) * 4 + j) * 16 + int'(region_s2[dim])) *
                           LevelEntryWidth +: LevelEntryWidth];
        dist_s3[dim][j] <= (DistWidth'(coord_s2[dim]) <<< 1) - (DistWidth'($signed(
            entry[5:0]
        )) <<< 20);
        dneg_s3[dim][j] <= entry[10];
        dhalf_s3[dim][j] <= entry[9:6];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Magnitude and sign
  // --------------------------------------------------------------------------
  mod_index_t                  mod_s4;
  logic signed [          7:0] exp_s4;
  logic        [         15:0] weight_s4;
  logic        [DistWidth-2:0] dist_mag_s4[Dims][BitsPerDim];
  logic                        neg_s4     [Dims][BitsPerDim];
  logic        [          3:0] dhalf_s4   [Dims][BitsPerDim];

  always_ff @(posedge clk) begin
    mod_s4    <= mod_s3;
    exp_s4    <= exp_s3;
    weight_s4 <= weight_s3;
    for (int dim = 0; dim < Dims; dim++) begin
      for (int j = 0; j < BitsPerDim; j++) begin
        dist_mag_s4[dim][j] <= (DistWidth-1)'(dist_s3[dim][j] < 0 ? -dist_s3[dim][j] : dist_s3[dim][j]);
        neg_s4[dim][j] <= dneg_s3[dim][j] ^ (dist_s3[dim][j] < 0);
        dhalf_s4[dim][j] <= dhalf_s3[dim][j];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slope product
  // --------------------------------------------------------------------------
  mod_index_t         mod_s5;
  logic signed [ 7:0] exp_s5;
  logic        [15:0] weight_s5;
  logic        [30:0] slope_s5  [Dims][BitsPerDim];
  logic               neg_s5    [Dims][BitsPerDim];

  always_ff @(posedge clk) begin
    mod_s5    <= mod_s4;
    exp_s5    <= exp_s4;
    weight_s5 <= weight_s4;
    for (int dim = 0; dim < Dims; dim++) begin
      for (int j = 0; j < BitsPerDim; j++) begin
        slope_s5[dim][j] <= 31'(dist_mag_s4[dim][j]) * 31'(dhalf_s4[dim][j]);
        neg_s5[dim][j]   <= neg_s4[dim][j];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Normalization
  // --------------------------------------------------------------------------
  mod_index_t         mod_s6;
  logic signed [ 7:0] exp_s6;
  logic        [15:0] weight_s6;
  logic        [30:0] slope_s6  [Dims][BitsPerDim];
  logic        [ 4:0] zeros_s6  [Dims][BitsPerDim];
  logic               neg_s6    [Dims][BitsPerDim];

  always_ff @(posedge clk) begin
    mod_s6    <= mod_s5;
    exp_s6    <= exp_s5;
    weight_s6 <= weight_s5;
    for (int dim = 0; dim < Dims; dim++) begin
      for (int j = 0; j < BitsPerDim; j++) begin
        slope_s6[dim][j] <= slope_s5[dim][j];
        zeros_s6[dim][j] <= lzc31(slope_s5[dim][j]);
        neg_s6[dim][j]   <= neg_s5[dim][j];
      end
    end
  end

  logic        [          15:0] mant_s7   [Dims][BitsPerDim];
  logic signed [ShiftWidth-1:0] shift_s7  [Dims][BitsPerDim];
  logic                         neg_s7    [Dims][BitsPerDim];
  logic        [          15:0] weight_s7;

  always_ff @(posedge clk) begin
    weight_s7 <= weight_s6;
    for (int dim = 0; dim < Dims; dim++) begin
      for (int j = 0; j < BitsPerDim; j++) begin
        mant_s7[dim][j] <= 16'((slope_s6[dim][j] << zeros_s6[dim][j]) >> 15);
        shift_s7[dim][j]    <= ShiftWidth'(exp_s6) - ShiftWidth'(17) -
                               ShiftWidth'(InvPowerExp[mod_s6]) - ShiftWidth'(zeros_s6[dim][j]);
        neg_s7[dim][j] <= neg_s6[dim][j];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Weight product
  // --------------------------------------------------------------------------
  logic        [          31:0] prod_s8 [Dims][BitsPerDim];
  logic signed [ShiftWidth-1:0] shift_s8[Dims][BitsPerDim];
  logic                         neg_s8  [Dims][BitsPerDim];

  always_ff @(posedge clk) begin
    for (int dim = 0; dim < Dims; dim++) begin
      for (int j = 0; j < BitsPerDim; j++) begin
        prod_s8[dim][j]  <= mant_s7[dim][j] * weight_s7;
        shift_s8[dim][j] <= shift_s7[dim][j];
        neg_s8[dim][j]   <= neg_s7[dim][j];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Exponent shift with saturation
  // --------------------------------------------------------------------------
  // A right shift keeps one extra bit for the round-half-up of the next stage
  logic       left_s9  [Dims][BitsPerDim];
  logic       sat_s9   [Dims][BitsPerDim];
  logic [6:0] left_s9_v[Dims][BitsPerDim];
  logic [7:0] half_s9  [Dims][BitsPerDim];
  logic       neg_s9   [Dims][BitsPerDim];

  always_ff @(posedge clk) begin
    for (int dim = 0; dim < Dims; dim++) begin
      for (int j = 0; j < BitsPerDim; j++) begin
        logic [31:0] pr;
        logic [31:0] halved;
        logic [ShiftWidth-1:0] right;
        pr    = prod_s8[dim][j];
        right = -shift_s8[dim][j];
        left_s9[dim][j] <= !shift_s8[dim][j][ShiftWidth-1];
        neg_s9[dim][j]  <= neg_s8[dim][j];
        if (!shift_s8[dim][j][ShiftWidth-1]) begin
          if (shift_s8[dim][j] >= 7) begin
            sat_s9[dim][j] <= (pr != 0);
          end else begin
            sat_s9[dim][j] <= (pr > (32'd127 >> shift_s8[dim][j]));
          end
          left_s9_v[dim][j] <= 7'(pr << shift_s8[dim][j]);
          half_s9[dim][j]   <= '0;
        end else begin
          sat_s9[dim][j]    <= 1'b0;
          left_s9_v[dim][j] <= '0;
          if (right >= 33) begin
            halved = '0;
          end else begin
            halved = pr >> (right - 1);
          end
          half_s9[dim][j] <= (halved > 32'd255) ? 8'd255 : 8'(halved);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Rounding and sign
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int dim = 0; dim < Dims; dim++) begin
      for (int j = 0; j < BitsPerDim; j++) begin
        logic [8:0] rounded;
        logic [6:0] mag;
        rounded = (9'(half_s9[dim][j]) + 9'd1) >> 1;
        if (left_s9[dim][j]) begin
          mag = sat_s9[dim][j] ? 7'd127 : left_s9_v[dim][j];
        end else begin
          mag = (rounded > 9'd127) ? 7'd127 : 7'(rounded);
        end
        code[2*j+dim] <= neg_s9[dim][j] ? -llr_code_t'({1'b0, mag}) : llr_code_t'({1'b0, mag});
      end
    end
  end

endmodule
