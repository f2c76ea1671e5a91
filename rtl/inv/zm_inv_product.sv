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
    parameter bit          DESCENDING = 1'b1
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
    input  logic                          start,
    input  logic    [ NUM_LAYER-1:0][5:0] start_shift,
    output logic                          busy,
    output logic                          out_valid,
    output logic    [LayerWidth-1:0]      out_row,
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
  // Row sequence
  // --------------------------------------------------------------------------
  logic [CountWidth-1:0] remaining_q;
  logic [LayerWidth-1:0] next_row_q;
  logic [NUM_LAYER-1:0][5:0] shift_q;

  assign busy = (remaining_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining_q <= '0;
    end else if (start) begin
      remaining_q <= CountWidth'(NUM_LAYER);
    end else if (busy) begin
      remaining_q <= remaining_q - 1'b1;
    end
  end

  // The shifts arrive one cycle after start and are first used in step 4
  logic start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start;
    end
  end

  always_ff @(posedge clk) begin
    if (start_q) begin
      shift_q <= start_shift;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      next_row_q <= DESCENDING ? LayerWidth'(NUM_LAYER - 1) : '0;
    end else if (busy) begin
      next_row_q <= DESCENDING ? next_row_q - 1'b1 : next_row_q + 1'b1;
    end
  end

  // Step 1: A row
  logic                     valid1_q;
  logic    [LayerWidth-1:0] row1_q;
  cplx16_t [ NUM_LAYER-1:0] row_a1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= busy;
    end
  end

  always_ff @(posedge clk) begin
    row1_q <= next_row_q;
    for (int k = 0; k < NUM_LAYER; k++) begin
      row_a1_q[k] <= operand_a_q[next_row_q[IndexWidth-1:0]][k];
    end
  end

  // --------------------------------------------------------------------------
  // Term stages, valid and row
  // --------------------------------------------------------------------------
  localparam int unsigned Lead = 4;

  logic [Lead:2]                 valid_q;
  logic [Lead:2][LayerWidth-1:0] row_q;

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

  // --------------------------------------------------------------------------
  // Adder tree stages, valid and row
  // --------------------------------------------------------------------------
  logic [Levels:0] tree_valid_q;
  logic [Levels:0][LayerWidth-1:0] tree_row_q;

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
    tree_row_q[0] <= row_q[Lead];
    for (int l = 1; l <= Levels; l++) begin
      tree_row_q[l] <= tree_row_q[l-1];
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
      assign b_column[k] = operand_b_q[k][q];
    end

    zm_inv_product_lane #(
        .NUM_LAYER(NUM_LAYER)
    ) u_lane (
        .clk     (clk),
        .a_row   (row_a1_q),
        .b_column(b_column),
        .shift   (shift_q),
        .sum     (out_data[q])
    );
  end

  assign out_valid = tree_valid_q[Levels];
  assign out_row   = tree_row_q[Levels];

endmodule
