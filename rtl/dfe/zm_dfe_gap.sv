// ============================================================================
// zm_dfe_gap.sv : feedback gap (S X S G)_pp of one result
// ============================================================================

module zm_dfe_gap
  import zm_pkg::*;
  import zm_dfe_pkg::*;
#(
    parameter  int unsigned NUM_LAYER  = 16,
    parameter  int unsigned TAG_WIDTH  = 1,
    localparam int unsigned XWordWidth = 32 * NUM_LAYER + 48,
    localparam int unsigned GAddrWidth = $clog2(UnitCount * NUM_LAYER / 8),
    localparam int unsigned RowWidth   = $clog2(NUM_LAYER)
) (
    input logic clk,
    input logic rst_n,

    input  logic                  load_want,
    input  logic [ UnitWidth-1:0] load_unit,
    output logic                  g_full,
    input  logic                  g_rd_busy,
    output logic                  g_rd_en,
    output logic [GAddrWidth-1:0] g_rd_addr,
    input  logic [XWordWidth-1:0] g_rd_data[XBanks],

    input logic                                  row_take,
    input logic        [     RowWidth-1:0]       row,
    input cplx16_t     [    NUM_LAYER-1:0]       x_row,
    input logic signed [              7:0]       row_exp,
    input ufloat_t                               diag,
    input logic        [LayerCntWidth-1:0]       layers,
    input logic        [    NUM_LAYER-1:0][15:0] scale,
    input logic        [    TAG_WIDTH-1:0]       tag,

    output logic                    out_valid,
    output logic    [TAG_WIDTH-1:0] out_tag,
    output ufloat_t                 out_gap,
    output logic                    out_use,
    output ufloat_t                 out_diag,
    output ufloat_t                 out_delta_diag
);

  localparam int unsigned PairWords = NUM_LAYER / 2;
  localparam int unsigned ReadCycles = NUM_LAYER / 8;
  localparam int unsigned StepWidth = $clog2(ReadCycles + 1);
  localparam int unsigned Levels = $clog2(NUM_LAYER);
  localparam int unsigned Half = 24;

  // Carried with a row from intake to the drain
  typedef struct packed {
    logic [TAG_WIDTH-1:0] tag;
    logic                 active;
    logic [15:0]          scale;
    ufloat_t              diag;
  } carry_t;

  typedef enum logic [1:0] {
    EMPTY,
    LOAD,
    FULL
  } g_state_e;

  // --------------------------------------------------------------------------
  // G words of the granule
  // --------------------------------------------------------------------------
  g_state_e                  state_q;
  logic     [ StepWidth-1:0] step_q;
  logic                      capture_q;
  logic     [ StepWidth-1:0] capture_step_q;
  logic     [XWordWidth-1:0] word_q         [PairWords];
  logic                      load_issue;

  assign load_issue = (state_q == LOAD) && (32'(step_q) < ReadCycles) && !g_rd_busy;
  assign g_rd_en    = load_issue;
  assign g_rd_addr  = GAddrWidth'(load_unit) * GAddrWidth'(ReadCycles) + GAddrWidth'(step_q);
  assign g_full     = (state_q == FULL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= EMPTY;
      step_q    <= '0;
      capture_q <= 1'b0;
    end else begin
      capture_q <= load_issue;
      case (state_q)
        EMPTY: begin
          if (load_want) begin
            state_q <= LOAD;
            step_q  <= '0;
          end
        end
        LOAD: begin
          if (load_issue) begin
            step_q <= step_q + StepWidth'(1);
          end
          if (capture_q && 32'(capture_step_q) == ReadCycles - 1) begin
            state_q <= FULL;
          end
        end
        default: begin
          if (row_take && row == '0) begin
            state_q <= EMPTY;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load_issue) begin
      capture_step_q <= step_q;
    end
  end

  for (genvar word = 0; word < PairWords; word++) begin : g_word
    always_ff @(posedge clk) begin
      if (capture_q && 32'(capture_step_q) == word / XBanks) begin
        word_q[word] <= g_rd_data[word%XBanks];
      end
    end
  end

  // Row p of G from its pair word, zero left of the diagonal
  cplx16_t g_rows[NUM_LAYER][NUM_LAYER];

  for (genvar p = 0; p < NUM_LAYER; p++) begin : g_grow
    for (genvar q = 0; q < NUM_LAYER; q++) begin : g_gcol
      if (q < p) begin : g_lower
        assign g_rows[p][q] = '0;
      end else if (p < PairWords) begin : g_front
        assign g_rows[p][q] = word_q[p][32*q+:32];
      end else if (q == p) begin : g_diag
        assign g_rows[p][q] = word_q[NUM_LAYER-1-p][32*NUM_LAYER+:32];
      end else begin : g_back
        assign g_rows[p][q] = word_q[NUM_LAYER-1-p][32*(q-p-1)+:32];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Intake
  // --------------------------------------------------------------------------
  logic signed [7:0] exp_q[NUM_LAYER];
  logic [LayerCntWidth-1:0] active_layers;

  assign active_layers = (layers == '0) ? LayerCntWidth'(1) :
      ((32'(layers) > NUM_LAYER) ? LayerCntWidth'(NUM_LAYER) : layers);

  always_ff @(posedge clk) begin
    if (row_take) begin
      exp_q[row] <= row_exp;
    end
  end

  logic                              s0_valid;
  logic                              s0_first;
  logic                              s0_last;
  logic        [ RowWidth-1:0]       s0_row;
  cplx16_t     [NUM_LAYER-1:0]       s0_x;
  cplx16_t     [NUM_LAYER-1:0]       s0_g;
  logic signed [          9:0]       s0_base  [NUM_LAYER];
  logic        [NUM_LAYER-1:0]       s0_mask;
  logic        [NUM_LAYER-1:0][15:0] s0_scale;
  carry_t                            s0_carry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= row_take;
    end
  end

  // Exponent of a term before the shift of its product, e_p + e_q + e_G - 13
  always_ff @(posedge clk) begin
    if (row_take) begin
      s0_first <= (row == RowWidth'(NUM_LAYER - 1));
      s0_last  <= (row == '0);
      s0_row   <= row;
      s0_x     <= x_row;
      s0_scale <= scale;
      for (int q = 0; q < NUM_LAYER; q++) begin
        s0_g[q] <= g_rows[row][q];
        s0_mask[q] <= (q >= int'(row)) && (q < int'(active_layers));
        s0_base[q] <= 10'(row_exp) + 10'((q == int'(row)) ? row_exp : exp_q[q]) + 10'($signed(
            word_q[0][32*NUM_LAYER+32+:8]
        )) - 10'sd13;
      end
      s0_carry.tag    <= tag;
      s0_carry.active <= (32'(row) < 32'(active_layers));
      s0_carry.scale  <= scale[row];
      s0_carry.diag   <= diag;
    end
  end

  // --------------------------------------------------------------------------
  // Term pipeline, one row of lanes per cycle
  // --------------------------------------------------------------------------
  logic                         valid_q[1:6];
  logic                         first_q[1:6];
  logic                         last_q [1:6];
  logic   [ RowWidth-1:0]       row_q  [1:6];
  carry_t                       carry_q[1:6];
  logic   [NUM_LAYER-1:0]       mask_q [1:6];
  logic   [NUM_LAYER-1:0][15:0] scale_q[1:4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 1; i < 7; i++) begin
        valid_q[i] <= 1'b0;
      end
    end else begin
      valid_q[1] <= s0_valid;
      for (int i = 2; i < 7; i++) begin
        valid_q[i] <= valid_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    first_q[1] <= s0_first;
    last_q[1]  <= s0_last;
    row_q[1]   <= s0_row;
    carry_q[1] <= s0_carry;
    mask_q[1]  <= s0_mask;
    scale_q[1] <= s0_scale;
    for (int i = 2; i < 7; i++) begin
      first_q[i] <= first_q[i-1];
      last_q[i]  <= last_q[i-1];
      row_q[i]   <= row_q[i-1];
      carry_q[i] <= carry_q[i-1];
      mask_q[i]  <= mask_q[i-1];
    end
    for (int i = 2; i < 5; i++) begin
      scale_q[i] <= scale_q[i-1];
    end
  end

  logic signed [         31:0] real1_q        [NUM_LAYER];
  logic signed [         31:0] imag1_q        [NUM_LAYER];
  logic signed [          9:0] base1_q        [NUM_LAYER];
  logic signed [          9:0] base2_q        [NUM_LAYER];
  logic signed [          9:0] base3_q        [NUM_LAYER];
  logic signed [         32:0] sum2_q         [NUM_LAYER];
  logic signed [         32:0] sum3_q         [NUM_LAYER];
  logic        [          4:0] shift3_q       [NUM_LAYER];
  logic signed [         15:0] mant4_q        [NUM_LAYER];
  logic signed [         10:0] exp4_q         [NUM_LAYER];
  logic signed [         32:0] own5_q         [NUM_LAYER];
  logic signed [         32:0] other5_q       [NUM_LAYER];
  logic signed [         10:0] exp5_q         [NUM_LAYER];
  logic signed [         47:0] own6_q         [NUM_LAYER];
  logic signed [         47:0] other6_q       [NUM_LAYER];
  logic        [NUM_LAYER-1:0] own_clamp6_q;
  logic        [NUM_LAYER-1:0] other_clamp6_q;

  for (genvar q = 0; q < NUM_LAYER; q++) begin : g_lane
    logic        [32:0] magnitude;
    logic signed [32:0] shifted;
    logic signed [47:0] own_aligned;
    logic signed [47:0] other_aligned;
    logic               own_clamped;
    logic               other_clamped;

    always_ff @(posedge clk) begin
      real1_q[q]  <= 32'(s0_x[q].re) * 32'(s0_g[q].re);
      imag1_q[q]  <= 32'(s0_x[q].im) * 32'(s0_g[q].im);
      base1_q[q]  <= s0_base[q];
      sum2_q[q]   <= 33'(real1_q[q]) + 33'(imag1_q[q]);
      base2_q[q]  <= base1_q[q];
      sum3_q[q]   <= sum2_q[q];
      base3_q[q]  <= base2_q[q];
      shift3_q[q] <= (magnitude < 33'h8000) ? 5'd0 : 5'(msb64(64'(magnitude)) - 7'd14);
    end

    // bits(c) - 16 from the highest bit that differs from the sign
    assign magnitude = sum2_q[q][32] ? ~sum2_q[q] : sum2_q[q];

    // m = sat16(rnd(c, zc))
    assign shifted = (shift3_q[q] == '0) ? sum3_q[q] :
        ((sum3_q[q] >>> (shift3_q[q] - 5'd1)) + 33'sd1) >>> 1;

    always_ff @(posedge clk) begin
      mant4_q[q] <= (shifted > 33'sd32767) ? 16'sd32767 : 16'(shifted);
      exp4_q[q]  <= 11'(base3_q[q]) + 11'(shift3_q[q]);
    end

    always_ff @(posedge clk) begin
      own5_q[q]   <= 33'(mant4_q[q]) * $signed({17'd0, scale_q[4][q]});
      other5_q[q] <= 33'(mant4_q[q]) * $signed({17'd0, carry_q[4].scale});
      exp5_q[q]   <= exp4_q[q];
    end

    assign {own_clamped, own_aligned}     = align(own5_q[q], exp5_q[q]);
    assign {other_clamped, other_aligned} = align(other5_q[q], exp5_q[q]);

    always_ff @(posedge clk) begin
      own6_q[q]         <= own_aligned;
      other6_q[q]       <= other_aligned;
      own_clamp6_q[q]   <= own_clamped && mask_q[5][q];
      other_clamp6_q[q] <= other_clamped && mask_q[5][q] && (q != int'(row_q[5]));
    end
  end

  // al(v, h) of a product, with the clamp flag above the value
  function automatic logic [48:0] align(logic signed [32:0] value, logic signed [10:0] shift);
    logic signed [79:0] wide;
    logic signed [32:0] part;
    if (shift >= 0) begin
      wide = (shift > 11'sd40) ? ((value == '0) ? 80'sd0 : (value < 0 ? -80'sd1 <<< 60 :
          80'sd1 <<< 60)) : (80'(value) <<< shift);
    end else if (shift < -11'sd33) begin
      wide = '0;
    end else begin
      part = (value >>> (-shift - 11'sd1)) + 33'sd1;
      wide = 80'(part >>> 1);
    end
    if (wide > 80'sh7fff_ffff_ffff) begin
      align = {1'b1, 48'h7fff_ffff_ffff};
    end else if (wide < -80'sh8000_0000_0000) begin
      align = {1'b1, 48'h8000_0000_0000};
    end else begin
      align = {1'b0, 48'(wide)};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Own terms: lane sum of row p, in a high and a low half
  // --------------------------------------------------------------------------
  logic signed [        31:0] leaf_high   [NUM_LAYER];
  logic        [        31:0] leaf_low    [NUM_LAYER];
  logic signed [        31:0] tree_high_q [ 1:Levels] [NUM_LAYER];
  logic        [        31:0] tree_low_q  [ 1:Levels] [NUM_LAYER];
  logic                       tree_valid_q[ 1:Levels];
  logic                       tree_clamp_q[ 1:Levels];
  logic        [RowWidth-1:0] tree_row_q  [ 1:Levels];
  carry_t                     tree_carry_q[ 1:Levels];

  always_comb begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      leaf_high[q] = mask_q[6][q] ? 32'($signed(own6_q[q][47:Half])) : '0;
      leaf_low[q]  = mask_q[6][q] ? 32'(own6_q[q][Half-1:0]) : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_LAYER / 2; i++) begin
      tree_high_q[1][i] <= leaf_high[2*i] + leaf_high[2*i+1];
      tree_low_q[1][i]  <= leaf_low[2*i] + leaf_low[2*i+1];
    end
    for (int i = NUM_LAYER / 2; i < NUM_LAYER; i++) begin
      tree_high_q[1][i] <= '0;
      tree_low_q[1][i]  <= '0;
    end
    tree_clamp_q[1] <= |own_clamp6_q;
    tree_row_q[1]   <= row_q[6];
    tree_carry_q[1] <= carry_q[6];
    for (int level = 2; level <= Levels; level++) begin
      for (int i = 0; i < NUM_LAYER / 2; i++) begin
        tree_high_q[level][i] <= tree_high_q[level-1][2*i] + tree_high_q[level-1][2*i+1];
        tree_low_q[level][i]  <= tree_low_q[level-1][2*i] + tree_low_q[level-1][2*i+1];
      end
      for (int i = NUM_LAYER / 2; i < NUM_LAYER; i++) begin
        tree_high_q[level][i] <= '0;
        tree_low_q[level][i]  <= '0;
      end
      tree_clamp_q[level] <= tree_clamp_q[level-1];
      tree_row_q[level]   <= tree_row_q[level-1];
      tree_carry_q[level] <= tree_carry_q[level-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int level = 1; level <= Levels; level++) begin
        tree_valid_q[level] <= 1'b0;
      end
    end else begin
      tree_valid_q[1] <= valid_q[6];
      for (int level = 2; level <= Levels; level++) begin
        tree_valid_q[level] <= tree_valid_q[level-1];
      end
    end
  end

  logic signed [31:0] own_high_q [NUM_LAYER];
  logic        [31:0] own_low_q  [NUM_LAYER];
  logic               own_clamp_q[NUM_LAYER];
  carry_t             carry_mem_q[NUM_LAYER];

  always_ff @(posedge clk) begin
    if (tree_valid_q[Levels]) begin
      own_high_q[tree_row_q[Levels]]  <= tree_high_q[Levels][0];
      own_low_q[tree_row_q[Levels]]   <= tree_low_q[Levels][0];
      own_clamp_q[tree_row_q[Levels]] <= tree_clamp_q[Levels];
      carry_mem_q[tree_row_q[Levels]] <= tree_carry_q[Levels];
    end
  end

  // --------------------------------------------------------------------------
  // Terms of other rows, one per lane and row
  // --------------------------------------------------------------------------
  logic signed [31:0] other_high_q [NUM_LAYER];
  logic        [31:0] other_low_q  [NUM_LAYER];
  logic               other_clamp_q[NUM_LAYER];
  logic signed [31:0] held_high_q  [NUM_LAYER];
  logic        [31:0] held_low_q   [NUM_LAYER];
  logic               held_clamp_q [NUM_LAYER];
  logic               hold_q;

  // Row L-1 has no such term and starts the sums of a granule
  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      for (int q = 0; q < NUM_LAYER; q++) begin
        if (first_q[6]) begin
          other_high_q[q]  <= '0;
          other_low_q[q]   <= '0;
          other_clamp_q[q] <= 1'b0;
        end else if (mask_q[6][q] && q != int'(row_q[6])) begin
          other_high_q[q]  <= other_high_q[q] + 32'($signed(other6_q[q][47:Half]));
          other_low_q[q]   <= other_low_q[q] + 32'(other6_q[q][Half-1:0]);
          other_clamp_q[q] <= other_clamp_q[q] || other_clamp6_q[q];
        end
      end
    end
  end

  // The next granule's row L-1 clears the sums at the earliest three cycles
  // after this hold, because its G words are read after this row 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= valid_q[6] && last_q[6];
    end
  end

  always_ff @(posedge clk) begin
    if (hold_q) begin
      held_high_q  <= other_high_q;
      held_low_q   <= other_low_q;
      held_clamp_q <= other_clamp_q;
    end
  end

  // --------------------------------------------------------------------------
  // Drain, rows L-1 down to 0, one per cycle
  // --------------------------------------------------------------------------
  logic                drain_q;
  logic [RowWidth-1:0] drain_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_q     <= 1'b0;
      drain_row_q <= '0;
    end else if (hold_q) begin
      drain_q     <= 1'b1;
      drain_row_q <= RowWidth'(NUM_LAYER - 1);
    end else if (drain_q) begin
      drain_q     <= (drain_row_q != '0);
      drain_row_q <= drain_row_q - RowWidth'(1);
    end
  end

  logic d1_valid_q, d2_valid_q, d3_valid_q, d4_valid_q, d5_valid_q;
  carry_t d1_carry_q, d2_carry_q, d3_carry_q, d4_carry_q, d5_carry_q;
  logic d1_clamp_q, d2_clamp_q, d3_clamp_q, d4_clamp_q;
  logic signed [31:0] d1_high_q;
  logic        [31:0] d1_low_q;
  logic signed [31:0] d2_high_q;
  logic        [23:0] d2_low_q;
  logic        [31:0] d2_square_q;
  ufloat_t d3_value_q, d3_root_q, d3_delta_q;
  logic d3_positive_q, d4_positive_q;
  logic [17:0] d4_gap_product_q, d4_diag_product_q;
  exp_t d4_gap_exp_q, d4_diag_exp_q;
  logic d4_gap_zero_q, d4_diag_zero_q;
  logic d5_use_q;
  ufloat_t d5_gap_q, d5_diag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d2_valid_q <= 1'b0;
      d3_valid_q <= 1'b0;
      d4_valid_q <= 1'b0;
      d5_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= drain_q;
      d2_valid_q <= d1_valid_q;
      d3_valid_q <= d2_valid_q;
      d4_valid_q <= d3_valid_q;
      d5_valid_q <= d4_valid_q;
    end
  end

  // V_p = (high sums) 2^24 + (low sums), units of 2^-32
  always_ff @(posedge clk) begin
    if (drain_q) begin
      d1_high_q  <= own_high_q[drain_row_q] + held_high_q[drain_row_q];
      d1_low_q   <= own_low_q[drain_row_q] + held_low_q[drain_row_q];
      d1_clamp_q <= own_clamp_q[drain_row_q] || held_clamp_q[drain_row_q];
      d1_carry_q <= carry_mem_q[drain_row_q];
    end
  end

  always_ff @(posedge clk) begin
    if (d1_valid_q) begin
      d2_high_q   <= d1_high_q + 32'(d1_low_q[31:Half]);
      d2_low_q    <= d1_low_q[Half-1:0];
      d2_clamp_q  <= d1_clamp_q;
      d2_carry_q  <= d1_carry_q;
      d2_square_q <= 32'(d1_carry_q.scale) * 32'(d1_carry_q.scale);
    end
  end

  always_ff @(posedge clk) begin
    if (d2_valid_q) begin
      d3_value_q    <= to_ufloat(64'({d2_high_q, d2_low_q}), 7'd32);
      d3_positive_q <= !d2_high_q[31] && ({d2_high_q, d2_low_q} != '0);
      d3_root_q     <= to_ufloat(64'(d2_carry_q.scale), 7'd15);
      d3_delta_q    <= to_ufloat(64'(d2_square_q), 7'd30);
      d3_clamp_q    <= d2_clamp_q;
      d3_carry_q    <= d2_carry_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d3_valid_q) begin
      d4_gap_product_q  <= 18'((32'(d3_value_q.mant) * 32'(d3_root_q.mant)) >> 14);
      d4_gap_exp_q      <= exp_t'(d3_value_q.exp) + exp_t'(d3_root_q.exp);
      d4_gap_zero_q     <= (d3_value_q.mant == '0) || (d3_root_q.mant == '0);
      d4_diag_product_q <= 18'((32'(d3_carry_q.diag.mant) * 32'(d3_delta_q.mant)) >> 14);
      d4_diag_exp_q     <= exp_t'(d3_carry_q.diag.exp) + exp_t'(d3_delta_q.exp);
      d4_diag_zero_q    <= (d3_carry_q.diag.mant == '0) || (d3_delta_q.mant == '0);
      d4_positive_q     <= d3_positive_q;
      d4_clamp_q        <= d3_clamp_q;
      d4_carry_q        <= d3_carry_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d4_valid_q) begin
      d5_gap_q   <= product_round(d4_gap_product_q, d4_gap_exp_q, d4_gap_zero_q);
      d5_diag_q  <= product_round(d4_diag_product_q, d4_diag_exp_q, d4_diag_zero_q);
      d5_use_q   <= d4_carry_q.active && d4_positive_q && !d4_clamp_q;
      d5_carry_q <= d4_carry_q;
    end
  end

  assign out_valid      = d5_valid_q;
  assign out_tag        = d5_carry_q.tag;
  assign out_gap        = d5_gap_q;
  assign out_use        = d5_use_q;
  assign out_diag       = d5_carry_q.diag;
  assign out_delta_diag = d5_diag_q;

  // Fields that the drain does not read
  logic unused_fields;
  assign unused_fields = ^{d5_carry_q.active, d5_carry_q.scale};

endmodule
