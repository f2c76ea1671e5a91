// ============================================================================
// zm_inv_neumann_checker.sv : sequence assertions of the Neumann unit
// ============================================================================

module zm_inv_neumann_checker #(
    parameter int unsigned NUM_LAYER      = 16,
    parameter int unsigned ENGINE_LATENCY = 10
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             start,
    input logic                             busy,
    input logic                             take,
    input logic [   zm_pkg::LayerWidth-1:0] in_row,
    input logic [zm_pkg::LayerCntWidth-1:0] rows_in,
    input logic                             engine_start,
    input logic                             engine_valid,
    input logic [   zm_pkg::LayerWidth-1:0] engine_row
);

  // Request side
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take |-> (zm_pkg::LayerCntWidth'(in_row) == rows_in));

  // The load gap of the next product assumes this engine latency
  a_engine_latency :
  assert property (@(posedge clk) disable iff (!rst_n) engine_start |-> ##ENGINE_LATENCY
                   (engine_valid && (engine_row == zm_pkg::LayerWidth'(NUM_LAYER - 1))));

endmodule

bind zm_inv_neumann zm_inv_neumann_checker #(
    .NUM_LAYER     (NUM_LAYER),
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
    .engine_valid(engine_valid),
    .engine_row  (engine_row)
);
