// ============================================================================
// zm_max_tree.sv : combinational maximum as a balanced tree
// ============================================================================

module zm_max_tree #(
    parameter int unsigned COUNT  = 16,
    parameter int unsigned WIDTH  = 8,
    parameter bit          SIGNED = 1'b0
) (
    input  logic [COUNT-1:0][WIDTH-1:0] values,
    output logic [WIDTH-1:0]            maximum
);

  localparam int unsigned Levels = (COUNT > 1) ? $clog2(COUNT) : 1;
  localparam int unsigned Leaves = 1 << Levels;

  // Padding leaves hold the smallest value, so they never win
  localparam logic [WIDTH-1:0] Floor = SIGNED ? {1'b1, {(WIDTH - 1) {1'b0}}} : '0;

  function automatic logic [WIDTH-1:0] larger(logic [WIDTH-1:0] a, logic [WIDTH-1:0] b);
    logic b_wins;
    b_wins = SIGNED ? (signed'(b) > signed'(a)) : (b > a);
    return b_wins ? b : a;
  endfunction

  logic [Levels:0][Leaves-1:0][WIDTH-1:0] tree;

  for (genvar k = 0; k < Leaves; k++) begin : g_leaf
    if (k < COUNT) begin : g_value
      assign tree[0][k] = values[k];
    end else begin : g_padding
      assign tree[0][k] = Floor;
    end
  end

  for (genvar l = 1; l <= Levels; l++) begin : g_level
    for (genvar k = 0; k < Leaves; k++) begin : g_node
      if (k < (Leaves >> l)) begin : g_max
        assign tree[l][k] = larger(tree[l-1][2*k], tree[l-1][2*k+1]);
      end else begin : g_unused
        assign tree[l][k] = Floor;
      end
    end
  end

  assign maximum = tree[Levels][0];

endmodule
