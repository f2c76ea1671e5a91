// ============================================================================
// zm_inv_outq_checker.sv : inverter result queue assertions
// ============================================================================

module zm_inv_outq_checker #(
    parameter int unsigned ROW_WIDTH = 64
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [          1:0] row_push,
    input logic [          1:0] row_room,
    input logic [          1:0] flags_push,
    input logic [          1:0] flags_room,
    input logic [          1:0] pop,
    input logic [          1:0] row_head_valid,
    input logic [          1:0] flags_head_valid,
    input logic [          1:0] matrix_done,
    input logic [          1:0] second,
    input logic [          1:0] neumann,
    input logic [          1:0] head_valid,
    input logic [          1:0] head_ready,
    input logic [ROW_WIDTH-1:0] ul_head_row,
    input logic [ROW_WIDTH-1:0] dl_head_row
);

  for (genvar d = 0; d < 2; d++) begin : g_direction
    a_row_push :
    assert property (@(posedge clk) disable iff (!rst_n) row_push[d] |-> row_room[d])
    else $error("zm_inv_outq: direction %0d row pushed into a full queue", d);

    a_flags_push :
    assert property (@(posedge clk) disable iff (!rst_n) flags_push[d] |-> flags_room[d])
    else $error("zm_inv_outq: direction %0d flags pushed into a full queue", d);

    a_pop :
    assert property (@(posedge clk) disable iff (!rst_n) pop[d] |-> row_head_valid[d]
                     && flags_head_valid[d])
    else $error("zm_inv_outq: direction %0d row taken or dropped without its flags", d);

    a_matrix_done :
    assert property (@(posedge clk) disable iff (!rst_n) matrix_done[d] |-> flags_head_valid[d])
    else $error("zm_inv_outq: direction %0d flags popped from an empty queue", d);

    a_second :
    assert property (@(posedge clk) disable iff (!rst_n) second[d] |-> flags_head_valid[d]
                     && neumann[d])
    else $error("zm_inv_outq: direction %0d second result of a request that is not Neumann", d);

    a_head_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     head_valid[d] && !head_ready[d] |=> head_valid[d])
    else $error("zm_inv_outq: direction %0d result withdrawn", d);
  end

  a_ul_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid[0] && !head_ready[0] |=> $stable(
      ul_head_row
  ))
  else $error("zm_inv_outq: uplink result row changed while held");

  a_dl_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid[1] && !head_ready[1] |=> $stable(
      dl_head_row
  ))
  else $error("zm_inv_outq: downlink result row changed while held");

endmodule

bind zm_inv_outq zm_inv_outq_checker #(
    .ROW_WIDTH(ROW_WIDTH)
) u_zm_inv_outq_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .row_push        ({g_direction[1].row_push, g_direction[0].row_push}),
    .row_room        (row_room),
    .flags_push      ({g_direction[1].flags_push, g_direction[0].flags_push}),
    .flags_room      (flags_room),
    .pop             ({g_direction[1].pop, g_direction[0].pop}),
    .row_head_valid  ({g_direction[1].row_head_valid, g_direction[0].row_head_valid}),
    .flags_head_valid({g_direction[1].flags_head_valid, g_direction[0].flags_head_valid}),
    .matrix_done     ({g_direction[1].matrix_done, g_direction[0].matrix_done}),
    .second          ({g_direction[1].second_q, g_direction[0].second_q}),
    .neumann         ({g_direction[1].neumann, g_direction[0].neumann}),
    .head_valid      (head_valid),
    .head_ready      (head_ready),
    .ul_head_row     (head_row[0]),
    .dl_head_row     (head_row[1])
);
