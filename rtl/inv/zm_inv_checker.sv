// ============================================================================
// zm_inv_checker.sv : handshake, credit and queue assertions of zm_inv
// ============================================================================

module zm_inv_checker
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned CREDITS    = 16,
    parameter int unsigned DL_CREDITS = 8
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic      [                 15:0] resid_bound_mant,
    input logic      [                  2:0] client_valid,
    input logic      [                  2:0] client_ready,
    input logic      [                  2:0] select,
    input logic                              beat_valid,
    input logic                              beat_last,
    input logic                              request_last,
    input logic      [$clog2(CREDITS+1)-1:0] ul_in_flight,
    input logic      [$clog2(CREDITS+1)-1:0] dl_in_flight,
    input logic                              form_param_valid,
    input logic                              meta_in_ready,
    input logic                              meta_pop,
    input logic                              meta_out_valid,
    input logic                              form_valid,
    input logic                              kept_in_ready,
    input logic                              kept_pop,
    input logic                              kept_valid,
    input logic                              fmt_valid,
    input logic                              out_in_ready,
    input logic                              flags_push,
    input logic                              fmt_last,
    input logic                              info_in_ready,
    input logic                              resid_first,
    input logic                              info_out_valid,
    input logic                              resid_done,
    input logic                              flags_in_ready,
    input logic                              kind_in_ready,
    input logic                              kind_valid,
    input logic                              exact_valid,
    input logic                              series_valid,
    input logic                              x_start,
    input logic                              inverse_due,
    input logic                              residual_due,
    input logic                              issue_due,
    input logic                              series_waiting,
    input logic      [                  1:0] result_valid,
    input logic      [                  1:0] result_ready,
    input inv_resp_t                         ul_result_data,
    input inv_resp_t                         dl_result_data
);

  // The residual compare takes the exponent first, so the bound must be
  // normalized
  a_bound_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) resid_bound_mant[15] || resid_bound_mant == '0)
  else $error("zm_inv: resid_bound mantissa 0x%04h is not normalized", resid_bound_mant);

  // Request side
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> (client_ready == '0));
  a_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(select));
  a_last_on_row :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> (request_last == beat_last));
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ul_in_flight <= ($clog2(
      CREDITS + 1
  ))'(CREDITS));
  a_dl_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dl_in_flight <= ($clog2(
      CREDITS + 1
  ))'(DL_CREDITS));
  for (genvar c = 0; c < 3; c++) begin : g_client
    a_request_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                                     client_valid[c] && !client_ready[c] |=> client_valid[c]);
  end

  // Queues never overflow and are never read empty
  a_meta_push :
  assert property (@(posedge clk) disable iff (!rst_n) form_param_valid |-> meta_in_ready);
  a_meta_pop :
  assert property (@(posedge clk) disable iff (!rst_n) meta_pop |-> meta_out_valid);
  a_kept_push :
  assert property (@(posedge clk) disable iff (!rst_n) form_valid |-> kept_in_ready);
  a_kept_pop :
  assert property (@(posedge clk) disable iff (!rst_n) kept_pop |-> kept_valid);
  a_out_push :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_valid |-> out_in_ready);
  a_info_push :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_last |-> info_in_ready);
  a_info_pop :
  assert property (@(posedge clk) disable iff (!rst_n) resid_first |-> info_out_valid);
  a_flags_push :
  assert property (@(posedge clk) disable iff (!rst_n) flags_push |-> flags_in_ready);
  a_kind_push :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_last |-> kind_in_ready);
  a_kind_pop :
  assert property (@(posedge clk) disable iff (!rst_n) resid_done |-> kind_valid);

  // Exact and Neumann rows never meet at the output format
  a_format_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(exact_valid && series_valid));

  // The engine slots of the Neumann unit rely on these fixed exact runs
  a_inverse_due :
  assert property (@(posedge clk) disable iff (!rst_n) x_start == inverse_due);
  a_residual_due :
  assert property (@(posedge clk) disable iff (!rst_n) fmt_last == residual_due);
  a_series_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) issue_due |-> series_waiting);

  // Result streams hold their beat until taken, each with its own direction
  for (genvar d = 0; d < 2; d++) begin : g_result
    a_result_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                                    result_valid[d] && !result_ready[d] |=> result_valid[d]);
  end
  a_ul_result_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid[0] && !result_ready[0] |=> $stable(ul_result_data));
  a_dl_result_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid[1] && !result_ready[1] |=> $stable(dl_result_data));
  a_ul_result_client :
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid[0] |-> ul_result_data.tag.client != CLIENT_DOWNLINK);
  a_dl_result_client :
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid[1] |-> dl_result_data.tag.client == CLIENT_DOWNLINK);

endmodule

bind zm_inv zm_inv_checker #(
    .CREDITS   (CREDITS),
    .DL_CREDITS(DL_CREDITS)
) u_zm_inv_checker (
    .clk(clk),
    .rst_n(rst_n),
    .resid_bound_mant(resid_bound.mant),
    .client_valid(client_valid),
    .client_ready(client_ready),
    .select(select),
    .beat_valid(beat_valid),
    .beat_last(beat_last),
    .request_last     ((select[0] && feedback_req.last) || (select[1] && firstpass_req.last)
                     || (select[2] && downlink_req.last)),
    .ul_in_flight(in_flight_q[Ul]),
    .dl_in_flight(in_flight_q[Dl]),
    .form_param_valid(form_param_valid),
    .meta_in_ready(meta_in_ready),
    .meta_pop(meta_pop),
    .meta_out_valid(meta_out_valid),
    .form_valid(form_valid),
    .kept_in_ready(kept_in_ready),
    .kept_pop(kept_pop),
    .kept_valid(kept_valid),
    .fmt_valid(fmt_valid),
    .out_in_ready(out_row_room[row_downlink_q[2]]),
    .flags_push(flags_push),
    .fmt_last(fmt_last),
    .info_in_ready(info_in_ready),
    .resid_first(resid_first),
    .info_out_valid(info_out_valid),
    .resid_done(resid_done),
    .flags_in_ready(out_flags_room[resid_tag.client == CLIENT_DOWNLINK]),
    .kind_in_ready(kind_in_ready),
    .kind_valid(kind_valid),
    .exact_valid(x_valid),
    .series_valid(issue_valid),
    .x_start(x_start),
    .inverse_due(ahead_q[InverseLead]),
    .residual_due(ahead_q[ResidualLead] || ahead_neumann_q[SeriesLead]),
    .issue_due(issue_pending_q && (issue_timer_q == '0)),
    .series_waiting(series_waiting),
    .result_valid({dl_result.valid, ul_result.valid}),
    .result_ready({dl_result.ready, ul_result.ready}),
    .ul_result_data(ul_result.data),
    .dl_result_data(dl_result.data)
);
