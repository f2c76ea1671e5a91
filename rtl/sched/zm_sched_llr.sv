// ============================================================================
// zm_sched_llr.sv : LLR stream stage and tag map
// ============================================================================

module zm_sched_llr
  import zm_pkg::*;
  import zm_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink   llr_in,
    zm_stream_if.source llr_out,

    // Tag map and job state
    input  logic                map_valid,
    input  logic [TagWidth-1:0] map_tag,
    input  logic [JobWidth-1:0] map_job,
    input  logic [TagWidth-1:0] lookup_tag,
    output logic [JobWidth-1:0] lookup_job,
    input  logic [  NumJob-1:0] job_error,
    output logic                block_valid,
    output logic [JobWidth-1:0] block_job
);

  // --------------------------------------------------------------------------
  // Tag map
  // --------------------------------------------------------------------------
  localparam int unsigned NumTag = 1 << TagWidth;

  logic [NumTag-1:0][JobWidth-1:0] tag_job;

  always_ff @(posedge clk) begin
    if (map_valid) tag_job[map_tag] <= map_job;
  end

  assign lookup_job = tag_job[lookup_tag];

  // --------------------------------------------------------------------------
  // LLR stream, two registers
  // --------------------------------------------------------------------------
  logic                     s1_valid;
  llr_beat_t                s1_beat;
  logic                     s1_last;
  logic      [JobWidth-1:0] s1_job;
  logic                     advance;
  logic                     block_start;
  logic                     block_error;
  logic                     s1_error;
  logic      [JobWidth-1:0] out_job;
  logic                     out_valid_q;

  assign advance      = !out_valid_q || llr_out.ready;
  assign llr_in.ready = rst_n && (!s1_valid || advance);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else if (llr_in.valid && llr_in.ready) begin
      s1_valid <= 1'b1;
    end else if (advance) begin
      s1_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (llr_in.valid && llr_in.ready) begin
      s1_beat <= llr_in.data;
      s1_last <= llr_in.last;
      s1_job  <= tag_job[llr_in.data.user.tag];
    end
  end

  // The error bit is decided on a block's first beat and held, because the
  // sideband is constant within a block and a job may fail in between
  assign s1_error = block_start ? s1_beat.user.erasure && job_error[s1_job] : block_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      block_start <= 1'b1;
      block_error <= 1'b0;
    end else if (advance) begin
      out_valid_q <= s1_valid;
      if (s1_valid) begin
        block_start <= s1_last;
        block_error <= s1_error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && s1_valid) begin
      llr_out.data            <= s1_beat;
      llr_out.data.user.error <= s1_error;
      llr_out.last            <= s1_last;
      out_job                 <= s1_job;
    end
  end

  assign llr_out.valid = rst_n && out_valid_q;
  assign block_valid   = llr_out.valid && llr_out.ready && llr_out.last;
  assign block_job     = out_job;

endmodule
