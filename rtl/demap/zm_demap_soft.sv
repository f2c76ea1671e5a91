// ============================================================================
// zm_demap_soft.sv : soft-symbol mean and variance of one sample
// ============================================================================

module zm_demap_soft
  import zm_pkg::*;
  import zm_demap_pkg::*;
  import zm_demap_tanh_pkg::*;
(
    input  logic                         clk,
    input  llr_code_t   [BitsPerSym-1:0] code,
    input  modulation_e                  modulation,
    output cplx16_t                      mean,
    output logic        [          15:0] variance
);

  localparam int unsigned Dims = 2;
  localparam int unsigned BitsPerDim = BitsPerSym / Dims;
  localparam int unsigned Levels = BitsPerDim - 1;
  localparam int unsigned LevelDelay = 3 * Levels + 1;
  localparam int unsigned Terms = Dims * BitsPerDim;

  typedef logic signed [15:0] soft_bit_t;
  typedef logic [15:0] level_t;

  // --------------------------------------------------------------------------
  // Soft bits
  // --------------------------------------------------------------------------
  soft_bit_t  tanh_d  [LevelDelay][Dims][BitsPerDim];
  logic [15:0] sech_d [LevelDelay][Dims][BitsPerDim];
  mod_index_t mod_d   [LevelDelay];

  always_ff @(posedge clk) begin
    mod_d[0] <= mod_index(modulation);
    for (int dim = 0; dim < Dims; dim++) begin
      for (int j = 0; j < BitsPerDim; j++) begin
        logic [7:0] value;
        logic [6:0] magnitude;
        value     = code[2*j+dim];
        magnitude = value[7] ? 7'(-value) : 7'(value);
        tanh_d[0][dim][j] <= value[7] ? -$signed(
            tanh_q15(magnitude)
        ) : $signed(
            tanh_q15(magnitude)
        );
        sech_d[0][dim][j] <= sech2_q15(magnitude);
      end
    end
    for (int stage = 1; stage < LevelDelay; stage++) begin
      tanh_d[stage] <= tanh_d[stage-1];
      sech_d[stage] <= sech_d[stage-1];
      mod_d[stage]  <= mod_d[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Nested level means, innermost first
  // --------------------------------------------------------------------------
  // level[l][dim][i] holds E_i once level i is done, E_0 being one
  level_t level[Levels+1][Dims][BitsPerDim];

  always_ff @(posedge clk) begin
    for (int dim = 0; dim < Dims; dim++) begin
      level[0][dim][0] <= level_t'(1) << LevelFrac[mod_index(modulation)];
      for (int i = 1; i < BitsPerDim; i++) begin
        level[0][dim][i] <= '0;
      end
    end
  end

  for (genvar lvl = 1; lvl <= Levels; lvl++) begin : g_level
    localparam int unsigned Half = 1 << lvl;

    logic               active;
    logic        [ 1:0] bit_index;
    logic               active_a;
    logic signed [31:0] prod_a    [Dims];
    level_t             hist_a    [Dims] [BitsPerDim];
    logic               active_b;
    logic signed [16:0] p_b       [Dims];
    level_t             hist_b    [Dims] [BitsPerDim];
    logic        [ 3:0] frac_b;

    // Level lvl serves dimension bit m - lvl and exists only when lvl < m
    assign active    = (int'(mod_d[3*(lvl-1)]) >= lvl);
    assign bit_index = active ? 2'(int'(mod_d[3*(lvl-1)]) + 1 - lvl) : 2'd0;

    // E is unsigned and enters zero-extended, a 16x16 multiply with one signed operand
    always_ff @(posedge clk) begin
      active_a <= active;
      for (int dim = 0; dim < Dims; dim++) begin
        prod_a[dim] <= tanh_d[3*(lvl-1)][dim][bit_index] * $signed(
            {1'b0, level[lvl-1][dim][lvl-1]}
        );
        hist_a[dim] <= level[lvl-1][dim];
      end
    end

    always_ff @(posedge clk) begin
      active_b <= active_a;
      frac_b   <= LevelFrac[mod_d[3*(lvl-1)+1]];
      for (int dim = 0; dim < Dims; dim++) begin
        p_b[dim]    <= 17'((prod_a[dim] + 32'sd16384) >>> 15);
        hist_b[dim] <= hist_a[dim];
      end
    end

    always_ff @(posedge clk) begin
      for (int dim = 0; dim < Dims; dim++) begin
        level[lvl][dim] <= hist_b[dim];
        if (active_b) begin
          level[lvl][dim][lvl] <= level_t'((17'(Half) << frac_b) - p_b[dim]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Squares and the mean scale
  // --------------------------------------------------------------------------
  // Term k of a dimension uses the mean of the levels inside bit k, E_(m-1-k)
  mod_index_t        mod_f1;
  soft_bit_t         sign_bit_f1[Dims];
  logic       [15:0] sech_f1    [Dims] [BitsPerDim];
  logic       [31:0] scale_f1   [Dims];
  logic       [31:0] square_f1  [Dims] [BitsPerDim];

  always_ff @(posedge clk) begin
    mod_index_t mod;
    mod = mod_d[LevelDelay-1];
    mod_f1 <= mod;
    for (int dim = 0; dim < Dims; dim++) begin
      sign_bit_f1[dim] <= tanh_d[LevelDelay-1][dim][0];
      sech_f1[dim]     <= sech_d[LevelDelay-1][dim];
      scale_f1[dim]    <= level[Levels][dim][mod] * InvRootR[mod];
      for (int k = 0; k < BitsPerDim; k++) begin
        if (k <= int'(mod)) begin
          square_f1[dim][k] <= level[Levels][dim][int'(mod)-k] * level[Levels][dim][int'(mod)-k];
        end else begin
          square_f1[dim][k] <= '0;
        end
      end
    end
  end

  mod_index_t        mod_f2;
  soft_bit_t         sign_bit_f2[Dims];
  logic       [15:0] sech_f2    [Dims] [BitsPerDim];
  logic       [15:0] scale_f2   [Dims];
  logic       [15:0] square_f2  [Dims] [BitsPerDim];

  always_ff @(posedge clk) begin
    mod_f2 <= mod_f1;
    for (int dim = 0; dim < Dims; dim++) begin
      sign_bit_f2[dim] <= sign_bit_f1[dim];
      sech_f2[dim]     <= sech_f1[dim];
      scale_f2[dim]    <= 16'((scale_f1[dim] + 32'd32768) >> 16);
      for (int k = 0; k < BitsPerDim; k++) begin
        square_f2[dim][k] <= 16'((square_f1[dim][k] + (32'd1 << (15 - 2 * k))) >> (16 - 2 * k));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Mean and variance terms
  // --------------------------------------------------------------------------
  mod_index_t         mod_f3;
  logic signed [31:0] mean_prod_f3[Dims];
  logic        [31:0] term_f3     [Dims] [BitsPerDim];

  always_ff @(posedge clk) begin
    mod_f3 <= mod_f2;
    for (int dim = 0; dim < Dims; dim++) begin
      mean_prod_f3[dim] <= sign_bit_f2[dim] * $signed({1'b0, scale_f2[dim]});
      for (int k = 0; k < BitsPerDim; k++) begin
        term_f3[dim][k] <= sech_f2[dim][k] * square_f2[dim][k];
      end
    end
  end

  mod_index_t        mod_f4;
  cplx16_t           mean_f4;
  logic       [31:0] term_f4 [Terms];

  always_ff @(posedge clk) begin
    mod_f4     <= mod_f3;
    mean_f4.re <= 16'((mean_prod_f3[0] + 32'sd131072) >>> 18);
    mean_f4.im <= 16'((mean_prod_f3[1] + 32'sd131072) >>> 18);
    for (int dim = 0; dim < Dims; dim++) begin
      for (int k = 0; k < BitsPerDim; k++) begin
        term_f4[dim*BitsPerDim+k] <= (term_f3[dim][k] + (32'd1 << (2 * k))) >> (2 * k + 1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Variance sum
  // --------------------------------------------------------------------------
  mod_index_t        mod_f5;
  cplx16_t           mean_f5;
  logic       [31:0] sum4_f5 [Terms/2];

  always_ff @(posedge clk) begin
    mod_f5  <= mod_f4;
    mean_f5 <= mean_f4;
    for (int index = 0; index < Terms / 2; index++) begin
      sum4_f5[index] <= term_f4[2*index] + term_f4[2*index+1];
    end
  end

  mod_index_t        mod_f6;
  cplx16_t           mean_f6;
  logic       [31:0] sum2_f6 [Terms/4];

  always_ff @(posedge clk) begin
    mod_f6  <= mod_f5;
    mean_f6 <= mean_f5;
    for (int index = 0; index < Terms / 4; index++) begin
      sum2_f6[index] <= sum4_f5[2*index] + sum4_f5[2*index+1];
    end
  end

  mod_index_t        mod_f7;
  cplx16_t           mean_f7;
  logic       [31:0] sum_f7;

  always_ff @(posedge clk) begin
    mod_f7  <= mod_f6;
    mean_f7 <= mean_f6;
    sum_f7  <= sum2_f6[0] + sum2_f6[1];
  end

  mod_index_t        mod_f8;
  cplx16_t           mean_f8;
  logic       [15:0] sum_scaled_f8;

  always_ff @(posedge clk) begin
    logic [32:0] rounded;
    rounded = (33'(sum_f7) + (33'd1 << (SumShift[mod_f7] - 5'd1))) >> SumShift[mod_f7];
    mod_f8        <= mod_f7;
    mean_f8       <= mean_f7;
    sum_scaled_f8 <= (rounded > 33'd65535) ? 16'hffff : 16'(rounded);
  end

  mod_index_t        mod_f9;
  cplx16_t           mean_f9;
  logic       [31:0] var_prod_f9;

  always_ff @(posedge clk) begin
    mod_f9      <= mod_f8;
    mean_f9     <= mean_f8;
    var_prod_f9 <= sum_scaled_f8 * InvPowerK[mod_f8];
  end

  always_ff @(posedge clk) begin
    mean     <= mean_f9;
    variance <= 16'((33'(var_prod_f9) + (33'd1 << (VarShift[mod_f9] - 5'd1))) >> VarShift[mod_f9]);
  end

endmodule
