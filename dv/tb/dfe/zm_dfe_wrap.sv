// ============================================================================
// zm_dfe_wrap.sv : zm_dfe with flat ports for unit lint
// ============================================================================

module zm_dfe_wrap
  import zm_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic                          weight_job_valid,
    output logic                          weight_job_ready,
    input  logic                          weight_job_last,
    input  weight_job_t                   weight_job_data,
    input  logic                          gram_valid,
    output logic                          gram_ready,
    input  logic                          gram_last,
    input  zm_gram_pkg::gram_beat_t       gram_data,
    output logic                          inv_req_valid,
    input  logic                          inv_req_ready,
    output logic                          inv_req_last,
    output zm_inv_pkg::inv_req_t          inv_req_data,
    input  logic                          inv_resp_valid,
    output logic                          inv_resp_ready,
    input  logic                          inv_resp_last,
    input  zm_inv_pkg::inv_resp_t         inv_resp_data,
    output logic                          stats_valid,
    input  logic                          stats_ready,
    output logic                          stats_last,
    output weight_stats_t                 stats_data,
    input  logic                          cmd_valid,
    output logic                          cmd_ready,
    input  logic                          cmd_last,
    input  eq_cmd_t                       cmd_data,
    output logic                          done_valid,
    input  logic                          done_ready,
    output logic                          done_last,
    output eq_done_t                      done_data,
    output logic                          mf_req,
    input  logic                          mf_gnt,
    output logic                          mf_write,
    output logic [SlotRowAddrWidth-1:0]   mf_addr,
    output logic [MfWordWidth-1:0]        mf_wdata,
    input  logic                          mf_rvalid,
    input  logic [MfWordWidth-1:0]        mf_rdata,
    output logic                          dft_in_valid,
    input  logic                          dft_in_ready,
    output logic                          dft_in_last,
    output dft_beat_t                     dft_in_data,
    input  logic                          dft_out_valid,
    output logic                          dft_out_ready,
    input  logic                          dft_out_last,
    input  dft_beat_t                     dft_out_data,
    output logic                          demap_valid,
    input  logic                          demap_ready,
    output logic                          demap_last,
    output sym_beat_t                     demap_data
);

  zm_stream_if #(.payload_t(weight_job_t)) weight_job (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_gram_pkg::gram_beat_t)) gram_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_inv_pkg::inv_req_t)) inv_req (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_inv_pkg::inv_resp_t)) inv_resp (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(weight_stats_t)) weight_stats (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_cmd_t)) eq_cmd (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_done_t)) eq_done (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) dft_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) dft_out (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(sym_beat_t)) demap_out (.clk(clk), .rst_n(rst_n));
  zm_mem_if #(
      .ADDR_WIDTH(SlotRowAddrWidth),
      .DATA_WIDTH(MfWordWidth)
  ) mf_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign weight_job.valid = weight_job_valid;
  assign weight_job.last  = weight_job_last;
  assign weight_job.data  = weight_job_data;
  assign weight_job_ready = weight_job.ready;
  assign gram_in.valid    = gram_valid;
  assign gram_in.last     = gram_last;
  assign gram_in.data     = gram_data;
  assign gram_ready       = gram_in.ready;
  assign inv_req_valid    = inv_req.valid;
  assign inv_req_last     = inv_req.last;
  assign inv_req_data     = inv_req.data;
  assign inv_req.ready    = inv_req_ready;
  assign inv_resp.valid   = inv_resp_valid;
  assign inv_resp.last    = inv_resp_last;
  assign inv_resp.data    = inv_resp_data;
  assign inv_resp_ready   = inv_resp.ready;
  assign stats_valid      = weight_stats.valid;
  assign stats_last       = weight_stats.last;
  assign stats_data       = weight_stats.data;
  assign weight_stats.ready = stats_ready;
  assign eq_cmd.valid     = cmd_valid;
  assign eq_cmd.last      = cmd_last;
  assign eq_cmd.data      = cmd_data;
  assign cmd_ready        = eq_cmd.ready;
  assign done_valid       = eq_done.valid;
  assign done_last        = eq_done.last;
  assign done_data        = eq_done.data;
  assign eq_done.ready    = done_ready;
  assign mf_req           = mf_rd.req;
  assign mf_write         = mf_rd.write;
  assign mf_addr          = mf_rd.addr;
  assign mf_wdata         = mf_rd.wdata;
  assign mf_rd.gnt        = mf_gnt;
  assign mf_rd.rvalid     = mf_rvalid;
  assign mf_rd.rdata      = mf_rdata;
  assign dft_in_valid     = dft_in.valid;
  assign dft_in_last      = dft_in.last;
  assign dft_in_data      = dft_in.data;
  assign dft_in.ready     = dft_in_ready;
  assign dft_out.valid    = dft_out_valid;
  assign dft_out.last     = dft_out_last;
  assign dft_out.data     = dft_out_data;
  assign dft_out_ready    = dft_out.ready;
  assign demap_valid      = demap_out.valid;
  assign demap_last       = demap_out.last;
  assign demap_data       = demap_out.data;
  assign demap_out.ready  = demap_ready;

  zm_dfe #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_dfe (
      .clk         (clk),
      .rst_n       (rst_n),
      .weight_job  (weight_job),
      .gram_in     (gram_in),
      .inv_req     (inv_req),
      .inv_resp    (inv_resp),
      .weight_stats(weight_stats),
      .eq_cmd      (eq_cmd),
      .eq_done     (eq_done),
      .mf_rd       (mf_rd),
      .dft_in      (dft_in),
      .dft_out     (dft_out),
      .demap_out   (demap_out)
  );

endmodule
