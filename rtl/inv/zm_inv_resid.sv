// ============================================================================
// zm_inv_resid.sv : largest residual entry and the flags
// ============================================================================

module zm_inv_resid
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  ufloat_t                              resid_bound,
    input  logic                                 in_valid,
    input  logic        [   LayerWidth-1:0]      in_row,
    input  slot_t       [    NUM_LAYER-1:0]      in_data,
    input  logic signed [              7:0]      matrix_exp,
    input  logic        [LayerCntWidth-1:0]      matrix_layers,
    input  logic signed [    NUM_LAYER-1:0][5:0] matrix_norm,
    input  logic                                 matrix_series,
    input  inv_tag_t                             matrix_tag,
    input  logic        [LayerCntWidth-1:0]      matrix_singular,
    output logic                                 first,
    output logic                                 done,
    output inv_tag_t                             done_tag,
    output logic        [LayerCntWidth-1:0]      done_singular,
    output logic                                 ill_conditioned,
    output ufloat_t                              residual
);

  localparam int unsigned Levels = $clog2(NUM_LAYER);
  localparam int unsigned IndexWidth = $clog2(NUM_LAYER);

  typedef logic signed [5:0] norm_t;
  typedef logic signed [10:0] floor_exp_t;

  assign first = in_valid && (in_row == '0);

  // --------------------------------------------------------------------------
  // Per-matrix lane shifts ls_q = v_max + v_q + 2 ey_max - 1, two banks
  // --------------------------------------------------------------------------
  logic                         parity_q;
  shift_t                       lane_shift_q[2] [NUM_LAYER];
  logic     [LayerCntWidth-1:0] layers_q    [2];
  inv_tag_t                     tag_q       [2];
  logic     [LayerCntWidth-1:0] singular_q  [2];
  logic                         series_q    [2];
  logic     [             31:0] floor_q     [2];
  norm_t                        norm_max;
  floor_exp_t                   floor_exp;
  logic     [             31:0] floor_value;

  always_comb begin
    norm_max = -norm_t'(32);
    for (int k = 0; k < NUM_LAYER; k++) begin
      if ((LayerCntWidth'(k) < matrix_layers) && ($signed(matrix_norm[k]) > norm_max)) begin
        norm_max = $signed(matrix_norm[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
    end else if (first) begin
      parity_q <= !parity_q;
    end
  end

  // Rounding floor of a Neumann result, 2^(2 (v_max + ey_max) - 15) in Q8.24
  always_comb begin
    floor_exp   = ((floor_exp_t'(norm_max) + floor_exp_t'(matrix_exp)) <<< 1) + floor_exp_t'(9);
    floor_value = '0;
    if (floor_exp > floor_exp_t'(30)) begin
      floor_value = 32'h8000_0000;
    end else if (floor_exp >= floor_exp_t'(0)) begin
      floor_value = 32'd1 << floor_exp[4:0];
    end
  end

  // Lane shifts of the arriving matrix
  shift_t matrix_shift[NUM_LAYER];

  always_comb begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      matrix_shift[q] = shift_t'(norm_max) + shift_t'($signed(matrix_norm[q])) +
          (shift_t'(matrix_exp) <<< 1) - shift_t'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (first) begin
      layers_q[!parity_q]   <= matrix_layers;
      tag_q[!parity_q]      <= matrix_tag;
      singular_q[!parity_q] <= matrix_singular;
      series_q[!parity_q]   <= matrix_series;
      floor_q[!parity_q]    <= matrix_series ? floor_value : '0;
      for (int q = 0; q < NUM_LAYER; q++) begin
        lane_shift_q[!parity_q][q] <= matrix_shift[q];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row pipeline
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  last;
    logic                  parity;
    logic [LayerWidth-1:0] row;
  } row_info_t;

  localparam int unsigned Depth = 6 + Levels;

  logic      [Depth:1] valid_q;
  row_info_t           info_q  [1:Depth];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Depth-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    info_q[1] <= '{
        last: (in_row == LayerWidth'(NUM_LAYER - 1)),
        parity: first ? !parity_q : parity_q,
        row: in_row
    };
    for (int s = 2; s <= Depth; s++) begin
      info_q[s] <= info_q[s-1];
    end
  end

  // Step 1: register the row
  // A Neumann result takes the shift of its row in every lane, which scales
  // R_pq by 2^(v_p - v_q) and leaves the identity as it is. Without it the
  // rows of a user with a small diagonal would be held far below the bound.
  slot_t [NUM_LAYER-1:0] data1_q;
  logic                  series1_q;
  shift_t                row_shift1_q;

  always_ff @(posedge clk) begin
    data1_q <= in_data;
    if (first) begin
      series1_q    <= matrix_series;
      row_shift1_q <= matrix_shift[0];
    end else begin
      series1_q    <= series_q[parity_q];
      row_shift1_q <= lane_shift_q[parity_q][in_row[IndexWidth-1:0]];
    end
  end

  // Step 2: scale to Q8.24
  logic signed [WideWidth:0] half2_q[NUM_LAYER][2];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      shift_t shift;
      shift = series1_q ? row_shift1_q : lane_shift_q[info_q[1].parity][q];
      half2_q[q][0] <= scale_step(wide_t'(data1_q[q].re), shift);
      half2_q[q][1] <= scale_step(wide_t'(data1_q[q].im), shift);
    end
  end

  // Step 3: round
  logic signed [31:0] product3_q[NUM_LAYER][2];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      product3_q[q][0] <= round_sat32(half2_q[q][0]);
      product3_q[q][1] <= round_sat32(half2_q[q][1]);
    end
  end

  // Step 4: subtract from the identity
  logic signed [31:0] entry4_q[NUM_LAYER][2];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      if (LayerWidth'(q) == info_q[3].row) begin
        entry4_q[q][0] <= sat32((wide_t'(1) <<< ResidFrac) - wide_t'(product3_q[q][0]));
      end else begin
        entry4_q[q][0] <= sat32(-wide_t'(product3_q[q][0]));
      end
      entry4_q[q][1] <= sat32(-wide_t'(product3_q[q][1]));
    end
  end

  // Step 5: magnitudes
  logic [31:0] part5_q[NUM_LAYER][2];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      for (int c = 0; c < 2; c++) begin
        part5_q[q][c] <= entry4_q[q][c][31] ? 32'(-entry4_q[q][c]) : 32'(entry4_q[q][c]);
      end
    end
  end

  // Step 6: larger part, inactive layers masked
  logic [31:0] magnitude6_q[NUM_LAYER];
  logic        row_active5;

  assign row_active5 = (LayerCntWidth'(info_q[5].row) < layers_q[info_q[5].parity]);

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      if (!row_active5 || (LayerCntWidth'(q) >= layers_q[info_q[5].parity])) begin
        magnitude6_q[q] <= '0;
      end else begin
        magnitude6_q[q] <= (part5_q[q][0] > part5_q[q][1]) ? part5_q[q][0] : part5_q[q][1];
      end
    end
  end

  // Steps 7 on: maximum over the row
  // Levels 1 to Levels packed one after the other, root last
  localparam int unsigned Nodes = NUM_LAYER - 1;

  function automatic int unsigned level_base(int unsigned level);
    level_base = NUM_LAYER - ((2 * NUM_LAYER) >> level);
  endfunction

  function automatic logic [31:0] larger(logic [31:0] a, logic [31:0] b);
    return (a > b) ? a : b;
  endfunction

  logic [31:0] tree_q[Nodes];

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER / 2; q++) begin
      tree_q[q] <= larger(magnitude6_q[2*q], magnitude6_q[2*q+1]);
    end
  end

  for (genvar l = 2; l <= Levels; l++) begin : g_level
    localparam int unsigned Base = level_base(l);
    localparam int unsigned Below = level_base(l - 1);

    always_ff @(posedge clk) begin
      for (int q = 0; q < (NUM_LAYER >> l); q++) begin
        tree_q[Base+q] <= larger(tree_q[Below+2*q], tree_q[Below+2*q+1]);
      end
    end
  end

  // Running maximum over the rows of one matrix, from the floor
  logic [31:0] largest_q;
  logic [31:0] largest;
  row_info_t row_end;

  assign row_end = info_q[Depth];
  assign largest = larger(tree_q[Nodes-1], (row_end.row == '0) ? floor_q[row_end.parity]
                                                                 : largest_q);

  always_ff @(posedge clk) begin
    if (valid_q[Depth]) begin
      largest_q <= largest;
    end
  end

  // --------------------------------------------------------------------------
  // Float conversion and bound check
  // --------------------------------------------------------------------------
  logic    float_valid;
  logic    float_parity;
  ufloat_t float_value;
  logic    above;

  zm_inv_ufloat #(
      .FRAC     (ResidFrac),
      .TAG_WIDTH(1)
  ) u_float (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[Depth] && row_end.last),
      .in_tag   (row_end.parity),
      .in_value (largest),
      .out_valid(float_valid),
      .out_tag  (float_parity),
      .out_value(float_value)
  );

  always_comb begin
    if (float_value.mant == '0) begin
      above = 1'b0;
    end else if (resid_bound.mant == '0) begin
      above = 1'b1;
    end else if (float_value.exp != resid_bound.exp) begin
      above = (float_value.exp > resid_bound.exp);
    end else begin
      above = (float_value.mant > resid_bound.mant);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else begin
      done <= float_valid;
    end
  end

  always_ff @(posedge clk) begin
    done_tag        <= tag_q[float_parity];
    done_singular   <= singular_q[float_parity];
    residual        <= float_value;
    ill_conditioned <= above;
  end

endmodule
