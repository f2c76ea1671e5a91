// ============================================================================
// zm_mf.sv : matched filter with exponent alignment
// ============================================================================

module zm_mf #(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink   req,
    zm_mem_if.requester slot_rd,
    zm_mem_if.requester exp_rd,
    zm_mem_if.requester chan_rd,
    zm_mem_if.requester mf_wr,
    zm_stream_if.source done
);

  import zm_pkg::*;
  import zm_gram_pkg::*;
  import zm_mf_pkg::*;

  // A group is drained in four cycles after the array fills it, so the small
  // build, whose groups take eight cycles, keeps a third result bank
  localparam int unsigned NumBank = (NUM_ANT / RowsPerWord >= 16) ? 2 : 3;

  logic                         order_valid;
  logic                         order_ready;
  mf_done_t                     order_data;
  logic                         chan_valid;
  logic      [  StoreWidth-1:0] chan_data;
  logic                         chan_pop;
  logic      [             3:0] sample_valid;
  logic      [AxiDataWidth-1:0] sample_data    [4];
  logic                         sample_pop;
  logic                         exp_valid;
  logic      [ExpWordWidth-1:0] exp_data;
  logic                         exp_pop;
  logic                         group_valid;
  mf_group_t                    group_data;
  logic                         group_pop;
  logic                         bank_release;
  logic                         result_valid;
  logic      [            31:0] result_re      [4] [NUM_LAYER];
  logic      [            31:0] result_im      [4] [NUM_LAYER];
  mf_group_t                    result_group;
  logic      [             3:0] result_exp_max;

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------
  zm_mf_fetch #(
      .NUM_ANT(NUM_ANT)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (req),
      .slot_rd     (slot_rd),
      .exp_rd      (exp_rd),
      .chan_rd     (chan_rd),
      .order_valid (order_valid),
      .order_ready (order_ready),
      .order_data  (order_data),
      .chan_valid  (chan_valid),
      .chan_data   (chan_data),
      .chan_pop    (chan_pop),
      .sample_valid(sample_valid),
      .sample_data (sample_data),
      .sample_pop  (sample_pop),
      .exp_valid   (exp_valid),
      .exp_data    (exp_data),
      .exp_pop     (exp_pop),
      .group_valid (group_valid),
      .group_data  (group_data),
      .group_pop   (group_pop)
  );

  // --------------------------------------------------------------------------
  // Multiply-accumulate array
  // --------------------------------------------------------------------------
  zm_mf_array #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER),
      .NUM_BANK (NumBank)
  ) u_array (
      .clk           (clk),
      .rst_n         (rst_n),
      .chan_valid    (chan_valid),
      .chan_data     (chan_data),
      .chan_pop      (chan_pop),
      .sample_valid  (sample_valid),
      .sample_data   (sample_data),
      .sample_pop    (sample_pop),
      .exp_valid     (exp_valid),
      .exp_data      (exp_data),
      .exp_pop       (exp_pop),
      .group_valid   (group_valid),
      .group_data    (group_data),
      .group_pop     (group_pop),
      .bank_release  (bank_release),
      .result_valid  (result_valid),
      .result_re     (result_re),
      .result_im     (result_im),
      .result_group  (result_group),
      .result_exp_max(result_exp_max)
  );

  // --------------------------------------------------------------------------
  // Normalization and writes
  // --------------------------------------------------------------------------
  zm_mf_out #(
      .NUM_LAYER(NUM_LAYER),
      .NUM_BANK (NumBank)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .result_valid  (result_valid),
      .result_re     (result_re),
      .result_im     (result_im),
      .result_group  (result_group),
      .result_exp_max(result_exp_max),
      .bank_release  (bank_release),
      .order_valid   (order_valid),
      .order_ready   (order_ready),
      .order_data    (order_data),
      .mf_wr         (mf_wr),
      .done          (done)
  );

endmodule
