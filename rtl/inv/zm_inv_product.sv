// ============================================================================
// zm_inv_product.sv : 16x16 complex matrix product with per-term shifts
// ============================================================================

module zm_inv_product
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned NUM_LAYER  = 16,
    parameter int unsigned A_MODE     = 0,
    parameter int unsigned B_MODE     = 0,
    parameter bit          DESCENDING = 1'b1,
    parameter int unsigned KIND_WIDTH = 3
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          a_write,
    input  logic    [LayerWidth-1:0]      a_row,
    input  cplx16_t [ NUM_LAYER-1:0]      a_data,
    input  cplx16_t [ NUM_LAYER-1:0]      a_lower,
    input  logic                          b_write,
    input  logic    [LayerWidth-1:0]      b_row,
    input  cplx16_t [ NUM_LAYER-1:0]      b_data,
    input  logic                          series_write,
    input  logic    [LayerWidth-1:0]      series_row,
    input  cplx16_t [ NUM_LAYER-1:0]      series_a,
    input  cplx16_t [ NUM_LAYER-1:0]      series_a_lower,
    input  cplx16_t [ NUM_LAYER-1:0]      series_b,
    input  logic                          start,
    input  logic    [ NUM_LAYER-1:0][5:0] start_shift,
    input  logic                          start_series,
    input  logic    [KIND_WIDTH-1:0]      start_kind,
    output logic                          busy,
    output logic                          out_valid,
    output logic    [LayerWidth-1:0]      out_row,
    output logic                          out_series,
    output logic    [KIND_WIDTH-1:0]      out_kind,
    output slot_t   [ NUM_LAYER-1:0]      out_data
);

  localparam int unsigned ModeRow = 0;
  localparam int unsigned ModeConjCol = 1;
  localparam int unsigned ModeHermitian = 2;
  localparam int unsigned Levels = $clog2(NUM_LAYER);
  localparam int unsigned CountWidth = $clog2(NUM_LAYER + 1);
  localparam int unsigned IndexWidth = $clog2(NUM_LAYER);

  function automatic cplx16_t conj(cplx16_t value);
    conj.re = value.re;
    conj.im = (value.im == -16'sh8000) ? 16'sh7fff : -value.im;
  endfunction

  // --------------------------------------------------------------------------
  // Operand arrays
  // --------------------------------------------------------------------------
  cplx16_t                 operand_a_q[NUM_LAYER][NUM_LAYER];
  cplx16_t                 operand_b_q[NUM_LAYER][NUM_LAYER];
  logic    [NUM_LAYER-1:0] a_hit;
  logic    [NUM_LAYER-1:0] b_hit;

  for (genvar i = 0; i < NUM_LAYER; i++) begin : g_select
    assign a_hit[i] = a_write && (LayerWidth'(i) == a_row);
    assign b_hit[i] = b_write && (LayerWidth'(i) == b_row);
  end

  // The lower triangle takes no entry of row 0
  logic unused_lower;

  if (A_MODE == ModeHermitian) begin : g_lower_unused
    assign unused_lower = ^a_lower[0];
  end else begin : g_lower_unused
    assign unused_lower = ^a_lower;
  end

  // The next values come from continuous assignments and a single process
  // copies whole arrays, which keeps elaboration linear in the array size
  cplx16_t operand_a_d[NUM_LAYER][NUM_LAYER];
  cplx16_t operand_b_d[NUM_LAYER][NUM_LAYER];

  for (genvar i = 0; i < NUM_LAYER; i++) begin : g_operand_row
    for (genvar j = 0; j < NUM_LAYER; j++) begin : g_operand_col
      if (A_MODE == ModeRow || (A_MODE == ModeHermitian && j >= i)) begin : g_a_row
        assign operand_a_d[i][j] = a_hit[i] ? a_data[j] : operand_a_q[i][j];
      end else if (A_MODE == ModeConjCol) begin : g_a_col
        assign operand_a_d[i][j] = a_hit[j] ? conj(a_data[i]) : operand_a_q[i][j];
      end else begin : g_a_lower
        assign operand_a_d[i][j] = a_hit[j] ? a_lower[i] : operand_a_q[i][j];
      end

      if (B_MODE == ModeRow || (B_MODE == ModeHermitian && j >= i)) begin : g_b_row
        assign operand_b_d[i][j] = b_hit[i] ? b_data[j] : operand_b_q[i][j];
      end else begin : g_b_col
        assign operand_b_d[i][j] = b_hit[j] ? conj(b_data[i]) : operand_b_q[i][j];
      end
    end
  end

  always_ff @(posedge clk) begin
    operand_a_q <= operand_a_d;
    operand_b_q <= operand_b_d;
  end

  // --------------------------------------------------------------------------
  // Series operand arrays, both Hermitian
  // --------------------------------------------------------------------------
  // A second pair of arrays holds the operands of a Neumann product, so that
  // they load while the other pair is in use by a run
  cplx16_t                 series_a_q          [NUM_LAYER][NUM_LAYER];
  cplx16_t                 series_b_q          [NUM_LAYER][NUM_LAYER];
  cplx16_t                 series_a_d          [NUM_LAYER][NUM_LAYER];
  cplx16_t                 series_b_d          [NUM_LAYER][NUM_LAYER];
  logic    [NUM_LAYER-1:0] series_hit;
  logic                    unused_series_lower;

  assign unused_series_lower = ^series_a_lower[0];

  for (genvar i = 0; i < NUM_LAYER; i++) begin : g_series_row
    assign series_hit[i] = series_write && (LayerWidth'(i) == series_row);

    for (genvar j = 0; j < NUM_LAYER; j++) begin : g_series_col
      if (j >= i) begin : g_upper
        assign series_a_d[i][j] = series_hit[i] ? series_a[j] : series_a_q[i][j];
        assign series_b_d[i][j] = series_hit[i] ? series_b[j] : series_b_q[i][j];
      end else begin : g_lower
        assign series_a_d[i][j] = series_hit[j] ? series_a_lower[i] : series_a_q[i][j];
        assign series_b_d[i][j] = series_hit[j] ? conj(series_b[i]) : series_b_q[i][j];
      end
    end
  end

  always_ff @(posedge clk) begin
    series_a_q <= series_a_d;
    series_b_q <= series_b_d;
  end

  // --------------------------------------------------------------------------
  // Row sequence
  // --------------------------------------------------------------------------
  logic [CountWidth-1:0]      remaining_q;
  logic [LayerWidth-1:0]      next_row_q;
  logic [ NUM_LAYER-1:0][5:0] shift_q;
  logic                       run_series_q;
  logic [KIND_WIDTH-1:0]      run_kind_q;
  logic                       run_down;

  assign busy = (remaining_q != '0);
  assign run_down = DESCENDING || run_series_q;

  // A start in the cycle of the last row of a run continues without a gap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_series_q <= 1'b0;
      run_kind_q   <= '0;
    end else if (start) begin
      run_series_q <= start_series;
      run_kind_q   <= start_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining_q <= '0;
    end else if (start) begin
      remaining_q <= CountWidth'(NUM_LAYER);
    end else if (busy) begin
      remaining_q <= remaining_q - 1'b1;
    end
  end

  // The shifts arrive one cycle after start and are first used in step 4.
  // A series run keeps them, as the rows of the run before may still need them.
  logic start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start && !start_series;
    end
  end

  always_ff @(posedge clk) begin
    if (start_q) begin
      shift_q <= start_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      next_row_q <= (DESCENDING || start_series) ? LayerWidth'(NUM_LAYER - 1) : '0;
    end else if (busy) begin
      next_row_q <= run_down ? next_row_q - 1'b1 : next_row_q + 1'b1;
    end
  end

  // Step 1: A row
  logic                     valid1_q;
  logic    [LayerWidth-1:0] row1_q;
  logic                     series1_q;
  logic    [KIND_WIDTH-1:0] kind1_q;
  cplx16_t [ NUM_LAYER-1:0] row_a1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= busy;
    end
  end

  always_ff @(posedge clk) begin
    row1_q    <= next_row_q;
    series1_q <= run_series_q;
    kind1_q   <= run_kind_q;
    for (int k = 0; k < NUM_LAYER; k++) begin
      row_a1_q[k] <= run_series_q ? series_a_q[next_row_q[IndexWidth-1:0]][k]
                                  : operand_a_q[next_row_q[IndexWidth-1:0]][k];
    end
  end

  // --------------------------------------------------------------------------
  // Term stages, valid and row
  // --------------------------------------------------------------------------
  localparam int unsigned Lead = 4;

  logic [Lead:2]                 valid_q;
  logic [Lead:2][LayerWidth-1:0] row_q;
  logic [Lead:2]                 series_q;
  logic [Lead:2][KIND_WIDTH-1:0] kind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Lead-1:2], valid1_q};
    end
  end

  always_ff @(posedge clk) begin
    row_q[2] <= row1_q;
    for (int s = 3; s <= Lead; s++) begin
      row_q[s] <= row_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    series_q[2] <= series1_q;
    kind_q[2]   <= kind1_q;
    for (int s = 3; s <= Lead; s++) begin
      series_q[s] <= series_q[s-1];
      kind_q[s]   <= kind_q[s-1];
    end
  end

  // Series rows align every term to the guard shift, and their sums are in
  // step 3 while the shifts of a following run may already be loaded
  logic [NUM_LAYER-1:0][5:0] term_shift;

  assign term_shift = series_q[3] ? {NUM_LAYER{6'(GuardShift)}} : shift_q;

  // --------------------------------------------------------------------------
  // Adder tree stages, valid and row
  // --------------------------------------------------------------------------
  logic [Levels:0] tree_valid_q;
  logic [Levels:0][LayerWidth-1:0] tree_row_q;
  logic [Levels:0] tree_series_q;
  logic [Levels:0][KIND_WIDTH-1:0] tree_kind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l <= Levels; l++) begin
        tree_valid_q[l] <= 1'b0;
      end
    end else begin
      tree_valid_q[0] <= valid_q[Lead];
      for (int l = 1; l <= Levels; l++) begin
        tree_valid_q[l] <= tree_valid_q[l-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    tree_row_q[0]    <= row_q[Lead];
    tree_series_q[0] <= series_q[Lead];
    tree_kind_q[0]   <= kind_q[Lead];
    for (int l = 1; l <= Levels; l++) begin
      tree_row_q[l]    <= tree_row_q[l-1];
      tree_series_q[l] <= tree_series_q[l-1];
      tree_kind_q[l]   <= tree_kind_q[l-1];
    end
  end

  // --------------------------------------------------------------------------
  // Column lanes
  // --------------------------------------------------------------------------
  // Each column is its own module so that synthesis maps one lane and reuses
  // it, instead of mapping all multipliers of the engine as one netlist.
  for (genvar q = 0; q < NUM_LAYER; q++) begin : g_lane
    cplx16_t [NUM_LAYER-1:0] b_column;

    for (genvar k = 0; k < NUM_LAYER; k++) begin : g_column
      assign b_column[k] = series1_q ? series_b_q[k][q] : operand_b_q[k][q];
    end

    zm_inv_product_lane #(
        .NUM_LAYER(NUM_LAYER)
    ) u_lane (
        .clk     (clk),
        .a_row   (row_a1_q),
        .b_column(b_column),
        .shift   (term_shift),
        .sum     (out_data[q])
    );
  end

  assign out_valid  = tree_valid_q[Levels];
  assign out_row    = tree_row_q[Levels];
  assign out_series = tree_series_q[Levels];
  assign out_kind   = tree_kind_q[Levels];

endmodule
