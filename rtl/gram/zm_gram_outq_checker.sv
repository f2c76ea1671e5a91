// ============================================================================
// zm_gram_outq_checker.sv : Gram beat queue and credit assertions
// ============================================================================

module zm_gram_outq_checker #(
    parameter int unsigned QUEUE_DEPTH  = 34,
    parameter int unsigned MATRIX_BEATS = 17,
    parameter int unsigned CREDIT_WIDTH = 6
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [             1:0] reserve,
    input logic [             1:0] room,
    input logic                    in_valid,
    input logic                    in_ready,
    input logic                    in_last,
    input logic                    in_downlink,
    input logic [             1:0] push,
    input logic [             1:0] pop,
    input logic [CREDIT_WIDTH-1:0] credit_ul,
    input logic [CREDIT_WIDTH-1:0] credit_dl,
    input logic [CREDIT_WIDTH-1:0] count_ul,
    input logic [CREDIT_WIDTH-1:0] count_dl,
    input logic                    ul_valid,
    input logic                    ul_ready,
    input logic                    spill_valid,
    input logic                    spill_ready,
    input logic                    dl_valid,
    input logic                    dl_ready,
    input logic                    dl_last
);

  // Beats reserved by a grant and not yet pushed
  int unsigned pending[2];
  int unsigned credit [2];
  int unsigned count  [2];

  assign credit[0] = int'(credit_ul);
  assign credit[1] = int'(credit_dl);
  assign count[0]  = int'(count_ul);
  assign count[1]  = int'(count_dl);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending[0] <= 0;
      pending[1] <= 0;
    end else begin
      for (int d = 0; d < 2; d++) begin
        pending[d] <= pending[d] + (reserve[d] ? MATRIX_BEATS : 0) - (push[d] ? 1 : 0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reservation
  // --------------------------------------------------------------------------
  for (genvar d = 0; d < 2; d++) begin : g_direction
    assert property (@(posedge clk) disable iff (!rst_n) reserve[d] |-> room[d])
    else $error("zm_gram_outq: direction %0d reserved without room", d);

    assert property (@(posedge clk) disable iff (!rst_n) push[d] |-> pending[d] > 0)
    else $error("zm_gram_outq: direction %0d beat pushed without a reservation", d);

    assert property (@(posedge clk) disable iff (!rst_n)
                     credit[d] + count[d] + pending[d] == QUEUE_DEPTH)
    else
      $error(
          "zm_gram_outq: direction %0d credits %0d, queued %0d, reserved %0d, depth %0d",
          d,
          credit[d],
          count[d],
          pending[d],
          QUEUE_DEPTH
      );

    assert property (@(posedge clk) disable iff (!rst_n) credit[d] <= QUEUE_DEPTH)
    else $error("zm_gram_outq: direction %0d credit count %0d above the depth", d, credit[d]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready)
  else $error("zm_gram_outq: reserved beat refused by its queue");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(reserve))
  else $error("zm_gram_outq: both directions reserved in one cycle");

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) !rst_n |-> !ul_valid && !spill_valid && !dl_valid)
  else $error("zm_gram_outq: output valid during reset");

  assert property (@(posedge clk) disable iff (!rst_n) dl_valid && !dl_ready |=> dl_valid)
  else $error("zm_gram_outq: downlink beat withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) ul_valid && !ul_ready |=> ul_valid)
  else $error("zm_gram_outq: uplink beat withdrawn");

  assert property (@(posedge clk) disable iff (!rst_n) spill_valid && !spill_ready |=> spill_valid)
  else $error("zm_gram_outq: spill beat withdrawn");

  logic unused_checker;
  assign unused_checker = ^{in_last, in_downlink, pop, dl_last};

endmodule

bind zm_gram_outq zm_gram_outq_checker #(
    .QUEUE_DEPTH (QueueDepth),
    .MATRIX_BEATS(MatrixBeats),
    .CREDIT_WIDTH(CreditWidth)
) u_zm_gram_outq_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .reserve    (reserve),
    .room       (room),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_last    (in_last),
    .in_downlink(in_downlink),
    .push       (push),
    .pop        (pop),
    .credit_ul  (credit_q[0]),
    .credit_dl  (credit_q[1]),
    .count_ul   (count[0]),
    .count_dl   (count[1]),
    .ul_valid   (ul_out.valid),
    .ul_ready   (ul_out.ready),
    .spill_valid(spill_out.valid),
    .spill_ready(spill_out.ready),
    .dl_valid   (dl_out.valid),
    .dl_ready   (dl_out.ready),
    .dl_last    (dl_out.last)
);
