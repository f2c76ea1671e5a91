// ============================================================================
// zm_sched_llr_formal.sv : LLR stream order and block proof harness
// ============================================================================

module zm_sched_llr_formal
  import zm_pkg::*;
  import zm_sched_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input logic                     in_last,
    input llr_beat_t                in_data,
    input logic                     out_ready,
    input logic                     map_valid,
    input logic      [TagWidth-1:0] map_tag,
    input logic      [JobWidth-1:0] map_job,
    input logic      [TagWidth-1:0] lookup_tag,
    input logic      [  NumJob-1:0] job_error,
    input logic                     watch
);

  localparam int unsigned NumTag = 1 << TagWidth;
  // Serial numbers wrap, and stay unambiguous while at most two are held
  localparam int unsigned SerialWidth = 3;

  typedef logic [SerialWidth-1:0] serial_t;

  // ==========================================================================
  // Unit
  // ==========================================================================
  zm_stream_if #(
      .payload_t(llr_beat_t)
  ) llr_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(llr_beat_t)
  ) llr_out (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [JobWidth-1:0] lookup_job;
  logic                block_valid;
  logic [JobWidth-1:0] block_job;

  assign llr_in.valid  = in_valid;
  assign llr_in.last   = in_last;
  assign llr_in.data   = in_data;
  assign llr_out.ready = out_ready;

  zm_sched_llr dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .llr_in     (llr_in),
      .llr_out    (llr_out),
      .map_valid  (map_valid),
      .map_tag    (map_tag),
      .map_job    (map_job),
      .lookup_tag (lookup_tag),
      .lookup_job (lookup_job),
      .job_error  (job_error),
      .block_valid(block_valid),
      .block_job  (block_job)
  );

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  logic                                 take;
  logic                                 give;
  serial_t                              taken_q;
  serial_t                              given_q;
  serial_t                              held;
  logic      [NumTag-1:0][JobWidth-1:0] map_q;
  logic      [NumTag-1:0]               map_known_q;
  logic                                 in_open_q;
  llr_user_t                            in_user_q;
  logic                                 out_open_q;
  logic                                 out_error_q;

  assign take = in_valid && llr_in.ready;
  assign give = llr_out.valid && out_ready;
  assign held = taken_q - given_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q     <= '0;
      given_q     <= '0;
      map_known_q <= '0;
      in_open_q   <= 1'b0;
      out_open_q  <= 1'b0;
    end else begin
      taken_q <= taken_q + serial_t'(take);
      given_q <= given_q + serial_t'(give);
      if (map_valid) begin
        map_q[map_tag]       <= map_job;
        map_known_q[map_tag] <= 1'b1;
      end
      if (take) begin
        in_open_q <= !in_last;
        in_user_q <= in_data.user;
      end
      if (give) begin
        out_open_q  <= !llr_out.last;
        out_error_q <= llr_out.data.user.error;
      end
    end
  end

  // --------------------------------------------------------------------------
  // One watched beat
  // --------------------------------------------------------------------------
  // The solver picks any beat to watch, so the checks hold for every beat
  logic                     watching_q;
  serial_t                  watch_serial_q;
  llr_beat_t                watch_data_q;
  logic                     watch_last_q;
  logic                     watch_known_q;
  logic      [JobWidth-1:0] watch_job_q;
  logic                     watch_head;

  assign watch_head = watching_q && watch_serial_q == given_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching_q <= 1'b0;
    end else if (!watching_q && take && watch) begin
      watching_q     <= 1'b1;
      watch_serial_q <= taken_q;
      watch_data_q   <= in_data;
      watch_last_q   <= in_last;
      watch_known_q  <= map_known_q[in_data.user.tag];
      watch_job_q    <= map_q[in_data.user.tag];
    end else if (watch_head && give) begin
      watching_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The demapper keeps the sideband of a block on every beat
  always_comb begin
    if (rst_n && in_valid && in_open_q) begin
      assume (in_data.user.tag == in_user_q.tag);
      assume (in_data.user.erasure == in_user_q.erasure);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Beat n out is beat n in with its data, last and sideband, only the error
  // flag set, which is the same on every beat of a block and set only on
  // erasures. Each block counts once, to the job its tag named on entry.
  // The stage holds at most two beats and takes a beat whenever it is empty.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      held_bound : assert (held <= serial_t'(2));
      empty_ready : assert (held != '0 || llr_in.ready);
      watch_held : assert (!watching_q || (watch_serial_q - given_q) < held);
      watch_data :
      assert (!(watch_head && llr_out.valid) ||
              (llr_out.data.llr == watch_data_q.llr && llr_out.data.keep == watch_data_q.keep &&
               llr_out.data.user.tag == watch_data_q.user.tag &&
               llr_out.data.user.erasure == watch_data_q.user.erasure &&
               llr_out.data.user.pass == watch_data_q.user.pass &&
               llr_out.data.user.layer == watch_data_q.user.layer &&
               llr_out.data.user.symbol == watch_data_q.user.symbol &&
               llr_out.data.user.reserved == watch_data_q.user.reserved &&
               llr_out.last == watch_last_q));
      watch_block :
      assert (!(watch_head && block_valid && watch_known_q) || block_job == watch_job_q);
      block_once : assert (block_valid == (give && llr_out.last));
      error_erasure :
      assert (!llr_out.valid || !llr_out.data.user.error || llr_out.data.user.erasure);
      error_block :
      assert (!(llr_out.valid && out_open_q) || llr_out.data.user.error == out_error_q);
    end
  end

endmodule
