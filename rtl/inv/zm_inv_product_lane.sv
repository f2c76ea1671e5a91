// ============================================================================
// zm_inv_product_lane.sv : one output column of the product engine
// ============================================================================

module zm_inv_product_lane
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input  logic                         clk,
    input  cplx16_t [NUM_LAYER-1:0]      a_row,
    input  cplx16_t [NUM_LAYER-1:0]      b_column,
    input  logic    [NUM_LAYER-1:0][5:0] shift,
    output slot_t                        sum
);

  localparam int unsigned Levels = $clog2(NUM_LAYER);

  typedef logic signed [31:0] term_t;
  typedef logic signed [WideWidth:0] half_t;

  // --------------------------------------------------------------------------
  // Terms a_pk b_kq 2^-shift_k
  // --------------------------------------------------------------------------
  term_t [NUM_LAYER-1:0][3:0] product2_q;
  wide_t [NUM_LAYER-1:0][1:0] sum3_q;
  half_t [NUM_LAYER-1:0][1:0] half4_q;
  term_t [NUM_LAYER-1:0][1:0] term;

  term_t [NUM_LAYER-1:0][3:0] product2_d;
  wide_t [NUM_LAYER-1:0][1:0] sum3_d;
  half_t [NUM_LAYER-1:0][1:0] half4_d;

  for (genvar k = 0; k < NUM_LAYER; k++) begin : g_term
    assign product2_d[k][0] = a_row[k].re * b_column[k].re;
    assign product2_d[k][1] = a_row[k].im * b_column[k].im;
    assign product2_d[k][2] = a_row[k].re * b_column[k].im;
    assign product2_d[k][3] = a_row[k].im * b_column[k].re;

    assign sum3_d[k][0] = wide_t'(product2_q[k][0]) - wide_t'(product2_q[k][1]);
    assign sum3_d[k][1] = wide_t'(product2_q[k][2]) + wide_t'(product2_q[k][3]);

    assign half4_d[k][0] = scale_step(sum3_q[k][0], -shift_t'(shift[k]));
    assign half4_d[k][1] = scale_step(sum3_q[k][1], -shift_t'(shift[k]));

    assign term[k][0] = round_sat32(half4_q[k][0]);
    assign term[k][1] = round_sat32(half4_q[k][1]);
  end

  always_ff @(posedge clk) begin
    product2_q <= product2_d;
    sum3_q     <= sum3_d;
    half4_q    <= half4_d;
  end

  // --------------------------------------------------------------------------
  // Adder tree over k, one level per stage
  // --------------------------------------------------------------------------
  term_t [Levels:0][NUM_LAYER-1:0][1:0] tree_q;
  term_t [Levels:0][NUM_LAYER-1:0][1:0] tree_d;

  assign tree_d[0] = term;

  for (genvar l = 1; l <= Levels; l++) begin : g_tree_level
    for (genvar k = 0; k < NUM_LAYER; k++) begin : g_tree_node
      if (k < (NUM_LAYER >> l)) begin : g_sum
        assign tree_d[l][k][0] = sat32(
            wide_t'(tree_q[l-1][2*k][0]) + wide_t'(tree_q[l-1][2*k+1][0])
        );
        assign tree_d[l][k][1] = sat32(
            wide_t'(tree_q[l-1][2*k][1]) + wide_t'(tree_q[l-1][2*k+1][1])
        );
      end else begin : g_unused
        assign tree_d[l][k] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    tree_q <= tree_d;
  end

  assign sum.re = tree_q[Levels][0][0];
  assign sum.im = tree_q[Levels][0][1];

endmodule
