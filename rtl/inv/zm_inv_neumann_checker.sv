// ============================================================================
// zm_inv_neumann_checker.sv : request and product order of the Neumann unit
// ============================================================================

module zm_inv_neumann_checker #(
    parameter int unsigned NUM_LAYER      = 16,
    parameter int unsigned ENGINES        = 2,
    parameter int unsigned ENGINE_LATENCY = 10
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic busy,
    input logic take,
    input logic [zm_pkg::LayerWidth-1:0] in_row,
    input logic [zm_pkg::LayerCntWidth-1:0] rows_in,
    input logic [ENGINES-1:0] engine_start,
    input logic [ENGINES-1:0] result_valid,
    input logic [ENGINES-1:0][zm_pkg::LayerWidth-1:0] result_row,
    input logic [ENGINES-1:0] half_valid,
    input zm_inv_pkg::product_kind_t [ENGINES-1:0] half_kind
);

  // Request side
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> (zm_pkg::LayerCntWidth'(in_row) == rows_in));

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    // The chain gap of the next product assumes this engine latency
    a_engine_latency :
    assert property (@(posedge clk) disable iff (!rst_n) engine_start[e] |-> ##ENGINE_LATENCY
                     (result_valid[e] && (result_row[e] == zm_pkg::LayerWidth'(NUM_LAYER - 1))));
  end

  // Each store takes the rows of one product at a time
  logic [ENGINES-1:0] factor_rows;

  for (genvar e = 0; e < ENGINES; e++) begin : g_factor_rows
    assign factor_rows[e] = half_valid[e] && half_kind[e].factor;
  end

  a_one_square :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(half_valid & ~factor_rows) <= 1);
  a_one_factor :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(factor_rows) <= 1);

endmodule

bind zm_inv_neumann zm_inv_neumann_checker #(
    .NUM_LAYER     (NUM_LAYER),
    .ENGINES       (ENGINES),
    .ENGINE_LATENCY(EngineLatency)
) u_zm_inv_neumann_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .busy        (busy),
    .take        (take),
    .in_row      (in_row),
    .rows_in     (rows_in_q),
    .engine_start(engine_start),
    .result_valid(result_valid),
    .result_row  (result_row),
    .half_valid  (half_valid_q),
    .half_kind   (half_kind_q)
);
