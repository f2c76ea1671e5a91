// ============================================================================
// zm_sched_llr_checker.sv : LLR stream order and block assertions
// ============================================================================

module zm_sched_llr_checker
  import zm_pkg::*;
  import zm_sched_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input logic                     in_ready,
    input logic                     in_last,
    input llr_beat_t                in_data,
    input logic                     out_valid,
    input logic                     out_ready,
    input logic                     out_last,
    input llr_beat_t                out_data,
    input logic                     map_valid,
    input logic      [TagWidth-1:0] map_tag,
    input logic      [JobWidth-1:0] map_job,
    input logic                     block_valid,
    input logic      [JobWidth-1:0] block_job
);

  localparam int unsigned NumTag = 1 << TagWidth;

  typedef struct packed {
    llr_beat_t           beat;
    logic                last;
    logic                known;
    logic [JobWidth-1:0] job;
  } expect_t;

  logic                                   take;
  logic                                   give;
  logic      [  NumTag-1:0][JobWidth-1:0] map_q;
  logic      [  NumTag-1:0]               map_known_q;
  logic                                   in_open_q;
  logic      [TagWidth-1:0]               in_tag_q;
  logic                                   in_erasure_q;
  logic                                   out_open_q;
  logic                                   out_error_q;
  expect_t                                expected     [$];
  expect_t                                head;
  llr_beat_t                              compared;
  logic                                   order_ok;
  logic                                   job_ok;

  assign take = in_valid && in_ready;
  assign give = out_valid && out_ready;

  // --------------------------------------------------------------------------
  // Beats in flight
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      map_known_q <= '0;
      in_open_q   <= 1'b0;
      out_open_q  <= 1'b0;
      expected.delete();
    end else begin
      if (give && expected.size() != 0) void'(expected.pop_front());
      if (take) begin
        expected.push_back('{beat: in_data, last: in_last, known: map_known_q[in_data.user.tag],
                           job: map_q[in_data.user.tag]});
        in_open_q    <= !in_last;
        in_tag_q     <= in_data.user.tag;
        in_erasure_q <= in_data.user.erasure;
      end
      if (map_valid) begin
        map_q[map_tag]       <= map_job;
        map_known_q[map_tag] <= 1'b1;
      end
      if (give) begin
        out_open_q  <= !out_last;
        out_error_q <= out_data.user.error;
      end
    end
  end

  always_comb begin
    head = expected.size() != 0 ? expected[0] : '0;
    compared = out_data;
    compared.user.error = head.beat.user.error;
    order_ok = expected.size() != 0 && compared == head.beat && out_last == head.last;
    job_ok = !head.known || block_job == head.job;
  end

  // --------------------------------------------------------------------------
  // Partner of the stage
  // --------------------------------------------------------------------------
  // The proof of the LLR stream stage assumes this
  a_block_sideband :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_open_q |-> in_data.user.tag == in_tag_q &&
                                in_data.user.erasure == in_erasure_q)
  else $error("zm_sched: LLR sideband changes within a block");

  // --------------------------------------------------------------------------
  // Stream stage
  // --------------------------------------------------------------------------
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) expected.size() <= 2)
  else $error("zm_sched: LLR stage holds %0d beats", expected.size());

  a_empty_ready :
  assert property (@(posedge clk) disable iff (!rst_n) expected.size() == 0 |-> in_ready)
  else $error("zm_sched: empty LLR stage refuses a beat");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) give |-> order_ok)
  else $error("zm_sched: LLR beat out of order, lost or changed");

  a_block_once :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid == (give && out_last))
  else $error("zm_sched: LLR block counted apart from its last beat");

  a_block_job :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid |-> job_ok)
  else $error("zm_sched: LLR block counted to job %0d", block_job);

  a_error_erasure :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_data.user.error |-> out_data.user.erasure)
  else $error("zm_sched: error flag on a beat that is no erasure");

  a_error_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_open_q |-> out_data.user.error == out_error_q)
  else $error("zm_sched: error flag changes within an LLR block");

endmodule

bind zm_sched_llr zm_sched_llr_checker u_zm_sched_llr_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (llr_in.valid),
    .in_ready   (llr_in.ready),
    .in_last    (llr_in.last),
    .in_data    (llr_in.data),
    .out_valid  (llr_out.valid),
    .out_ready  (llr_out.ready),
    .out_last   (llr_out.last),
    .out_data   (llr_out.data),
    .map_valid  (map_valid),
    .map_tag    (map_tag),
    .map_job    (map_job),
    .block_valid(block_valid),
    .block_job  (block_job)
);
