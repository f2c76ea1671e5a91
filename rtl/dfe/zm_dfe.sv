// ============================================================================
// zm_dfe.sv : uplink weight stores, equalizers and corner turns
// ============================================================================

module zm_dfe #(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink   weight_job,
    zm_stream_if.sink   gram_in,
    zm_stream_if.source inv_req,
    zm_stream_if.sink   inv_resp,
    zm_stream_if.source weight_stats,

    zm_stream_if.sink   eq_cmd,
    zm_stream_if.source eq_done,
    zm_mem_if.requester mf_rd,

    zm_stream_if.source dft_in,
    zm_stream_if.sink   dft_out,
    zm_stream_if.source demap_out,

    zm_stream_if.sink   fb_weight_job,
    zm_stream_if.sink   fb_gram_in,
    zm_stream_if.source fb_inv_req,
    zm_stream_if.source fb_weight_stats,

    zm_stream_if.sink   fb_cmd,
    zm_stream_if.source fb_done,
    zm_mem_if.requester fb_mf_rd,
    zm_mem_if.requester soft_rd,

    zm_stream_if.source fb_dft_in,
    zm_stream_if.sink   fb_dft_out,
    zm_stream_if.source fb_demap_out,

    zm_stream_if.sink   soft_in,
    zm_stream_if.source soft_dft_in,
    zm_stream_if.sink   soft_dft_out,
    zm_mem_if.requester soft_wr,
    zm_stream_if.source soft_done
);

  import zm_pkg::*;
  import zm_dfe_pkg::*;

  localparam int unsigned XWordWidth = 32 * NUM_LAYER + 48;
  localparam int unsigned XDepth = 2 * UnitCount * NUM_LAYER / 8;
  localparam int unsigned XAddrWidth = $clog2(XDepth);
  localparam int unsigned SWordWidth = ScalarWidth * NUM_LAYER;
  localparam int unsigned PairWords = NUM_LAYER / 2;
  localparam int unsigned JobDepth = 4;
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned OpDelay = $clog2(NUM_LAYER) + 13;

  if (!(NUM_ANT == 64 && NUM_LAYER == 16) && !(NUM_ANT == 32 && NUM_LAYER == 8)) begin : g_build_check
    $error("zm_dfe: only the 64/16 and 32/8 builds are supported");
  end

  // --------------------------------------------------------------------------
  // Job records, one copy for the feed and one for the results
  // --------------------------------------------------------------------------
  logic                                 feed_job_ready;
  logic                                 feed_job_valid;
  weight_job_t                          feed_job;
  logic                                 feed_job_pop;
  logic                                 result_job_ready;
  logic                                 result_job_valid;
  weight_job_t                          result_job;
  logic                                 result_job_pop;
  logic        [$clog2(JobDepth+1)-1:0] unused_feed_count;
  logic        [$clog2(JobDepth+1)-1:0] unused_result_count;
  logic                                 unused_job_last;

  assign weight_job.ready = feed_job_ready && result_job_ready;
  assign unused_job_last  = weight_job.last ^ gram_in.last ^ inv_resp.last ^ fb_weight_job.last ^
      fb_gram_in.last ^ fb_cmd.last;

  zm_fifo #(
      .WIDTH($bits(weight_job_t)),
      .DEPTH(JobDepth)
  ) u_feed_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (weight_job.valid && result_job_ready),
      .in_ready (feed_job_ready),
      .in_data  (weight_job.data),
      .out_valid(feed_job_valid),
      .out_ready(feed_job_pop),
      .out_data (feed_job),
      .count    (unused_feed_count)
  );

  zm_fifo #(
      .WIDTH($bits(weight_job_t)),
      .DEPTH(JobDepth)
  ) u_result_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (weight_job.valid && feed_job_ready),
      .in_ready (result_job_ready),
      .in_data  (weight_job.data),
      .out_valid(result_job_valid),
      .out_ready(result_job_pop),
      .out_data (result_job),
      .count    (unused_result_count)
  );

  // --------------------------------------------------------------------------
  // Inverter results of both contexts
  // --------------------------------------------------------------------------
  zm_stream_if #(
      .payload_t(zm_inv_pkg::inv_resp_t)
  ) fp_resp (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_stream_if #(
      .payload_t(zm_inv_pkg::inv_resp_t)
  ) fb_resp (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic resp_feedback;

  assign resp_feedback  = (inv_resp.data.tag.client == CLIENT_FEEDBACK);
  assign fp_resp.valid  = inv_resp.valid && !resp_feedback;
  assign fp_resp.last   = inv_resp.last;
  assign fp_resp.data   = inv_resp.data;
  assign fb_resp.valid  = inv_resp.valid && resp_feedback;
  assign fb_resp.last   = inv_resp.last;
  assign fb_resp.data   = inv_resp.data;
  assign inv_resp.ready = resp_feedback ? fb_resp.ready : fp_resp.ready;

  // --------------------------------------------------------------------------
  // Inverter feed and weight writer
  // --------------------------------------------------------------------------
  logic [         XBanks-1:0] x_wr_en;
  logic [     XAddrWidth-1:0] x_wr_addr;
  logic [     XWordWidth-1:0] x_wr_data;
  logic                       x_rd_en;
  logic [     XAddrWidth-1:0] x_rd_addr;
  logic [     XWordWidth-1:0] x_rd_data [XBanks];
  logic                       s_wr_en;
  logic [ScalarAddrWidth-1:0] s_wr_addr;
  logic [     SWordWidth-1:0] s_wr_data;
  logic                       s_rd_en;
  logic [ScalarAddrWidth-1:0] s_rd_addr;
  logic [     SWordWidth-1:0] s_rd_data;

  zm_dfe_feed #(
      .NUM_LAYER(NUM_LAYER)
  ) u_feed (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_valid(feed_job_valid),
      .job      (feed_job),
      .job_pop  (feed_job_pop),
      .gram_in  (gram_in),
      .inv_req  (inv_req)
  );

  // The first pass forms no gap and reads no G
  logic                                         unused_g_rd_en;
  logic [$clog2(UnitCount * NUM_LAYER / 8)-1:0] unused_g_rd_addr;
  logic [                       XWordWidth-1:0] unused_g_rd_data [XBanks];

  assign unused_g_rd_data = '{default: '0};

  zm_dfe_weights #(
      .NUM_LAYER(NUM_LAYER)
  ) u_weights (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (result_job_valid),
      .job         (result_job),
      .job_pop     (result_job_pop),
      .inv_resp    (fp_resp),
      .weight_stats(weight_stats),
      .x_wr_en     (x_wr_en),
      .x_wr_addr   (x_wr_addr),
      .x_wr_data   (x_wr_data),
      .s_wr_en     (s_wr_en),
      .s_wr_addr   (s_wr_addr),
      .s_wr_data   (s_wr_data),
      .g_rd_busy   (1'b1),
      .g_rd_en     (unused_g_rd_en),
      .g_rd_addr   (unused_g_rd_addr),
      .g_rd_data   (unused_g_rd_data)
  );

  // --------------------------------------------------------------------------
  // X store and scalar store
  // --------------------------------------------------------------------------
  for (genvar bank = 0; bank < XBanks; bank++) begin : g_x_bank
    zm_ram_1r1w #(
        .DEPTH(XDepth),
        .WIDTH(XWordWidth)
    ) u_x_store (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (x_wr_en[bank]),
        .wr_addr(x_wr_addr),
        .wr_data(x_wr_data),
        .rd_en  (x_rd_en),
        .rd_addr(x_rd_addr),
        .rd_data(x_rd_data[bank])
    );
  end

  zm_ram_1r1w #(
      .DEPTH(2 * UnitCount),
      .WIDTH(SWordWidth)
  ) u_scalar_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (s_wr_en),
      .wr_addr(s_wr_addr),
      .wr_data(s_wr_data),
      .rd_en  (s_rd_en),
      .rd_addr(s_rd_addr),
      .rd_data(s_rd_data)
  );

  // --------------------------------------------------------------------------
  // Commands, one copy each for reads, loads and blocks
  // --------------------------------------------------------------------------
  logic read_ready, load_ready, block_ready;
  logic read_valid, load_valid, block_valid;
  eq_cmd_t read_cmd, load_cmd, block_cmd;
  logic read_pop, load_pop, block_pop;
  logic    cmd_take;
  logic    unused_cmd_last;
  logic [$clog2(CmdDepth+1)-1:0] unused_read_count;
  logic [$clog2(CmdDepth+1)-1:0] unused_load_count;
  logic [$clog2(CmdDepth+1)-1:0] unused_block_count;

  zm_stream_if #(
      .payload_t(eq_cmd_t)
  ) soft_cmd_first (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Non-final commands also go to the soft return, in command order
  assign eq_cmd.ready = read_ready && load_ready && block_ready &&
      (eq_cmd.data.final_pass || soft_cmd_first.ready);
  assign cmd_take = eq_cmd.valid && eq_cmd.ready;
  assign soft_cmd_first.valid = eq_cmd.valid && !eq_cmd.data.final_pass && read_ready &&
      load_ready && block_ready;
  assign soft_cmd_first.last = 1'b1;
  assign soft_cmd_first.data = eq_cmd.data;
  assign unused_cmd_last = eq_cmd.last;

  zm_fifo #(
      .WIDTH($bits(eq_cmd_t)),
      .DEPTH(CmdDepth)
  ) u_read_cmds (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_take),
      .in_ready (read_ready),
      .in_data  (eq_cmd.data),
      .out_valid(read_valid),
      .out_ready(read_pop),
      .out_data (read_cmd),
      .count    (unused_read_count)
  );

  zm_fifo #(
      .WIDTH($bits(eq_cmd_t)),
      .DEPTH(CmdDepth)
  ) u_load_cmds (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_take && !eq_cmd.data.erasure),
      .in_ready (load_ready),
      .in_data  (eq_cmd.data),
      .out_valid(load_valid),
      .out_ready(load_pop),
      .out_data (load_cmd),
      .count    (unused_load_count)
  );

  zm_fifo #(
      .WIDTH($bits(eq_cmd_t)),
      .DEPTH(CmdDepth)
  ) u_block_cmds (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_take),
      .in_ready (block_ready),
      .in_data  (eq_cmd.data),
      .out_valid(block_valid),
      .out_ready(block_pop),
      .out_data (block_cmd),
      .count    (unused_block_count)
  );

  // --------------------------------------------------------------------------
  // Equalizer
  // --------------------------------------------------------------------------
  logic                                                                issue_want;
  logic                                                                fp_allow;
  logic                                                                issue;
  logic                                                                issue_entry;
  mf_word_t                                                            issue_mf;
  logic                                                                issue_last;
  logic        [               1:0][    PairWords-1:0][XWordWidth-1:0] entry_words;
  logic        [               1:0][   SWordWidth-1:0]                 entry_scalars;
  logic        [               1:0][LayerCntWidth-1:0]                 entry_layers;
  logic        [TurnCountWidth-1:0]                                    free_rows;
  logic                                                                claim;
  logic        [TurnCountWidth-1:0]                                    claim_rows;
  logic                                                                row_valid;
  cplx16_t     [     NUM_LAYER-1:0]                                    row_sample;
  ufloat_t     [     NUM_LAYER-1:0]                                    row_weight;
  logic                                                                row_last;
  logic                                                                out_valid;
  logic                                                                out_feedback;
  logic                                                                fb_issue;
  logic                                                                fb_plain;
  cplx16_t     [     NUM_LAYER-1:0]                                    fb_vector;
  exp_t                                                                fb_exp;
  logic        [     PairWords-1:0][   XWordWidth-1:0]                 fb_words;
  logic        [    SWordWidth-1:0]                                    fb_scalars;
  logic        [ LayerCntWidth-1:0]                                    fb_layers;
  logic                                                                fb_last;
  logic                                                                sum_valid;
  logic signed [              31:0]                                    sum_re        [NUM_LAYER];
  logic signed [              31:0]                                    sum_im        [NUM_LAYER];
  logic        [               4:0]                                    sum_shift     [NUM_LAYER];

  zm_dfe_fetch #(
      .NUM_LAYER(NUM_LAYER)
  ) u_fetch (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_cmd_valid(read_valid),
      .read_cmd      (read_cmd),
      .read_cmd_pop  (read_pop),
      .load_cmd_valid(load_valid),
      .load_cmd      (load_cmd),
      .load_cmd_pop  (load_pop),
      .mf_rd         (mf_rd),
      .eq_done       (eq_done),
      .x_rd_en       (x_rd_en),
      .x_rd_addr     (x_rd_addr),
      .x_rd_data     (x_rd_data),
      .s_rd_en       (s_rd_en),
      .s_rd_addr     (s_rd_addr),
      .s_rd_data     (s_rd_data),
      .free_rows     (free_rows),
      .claim         (claim),
      .claim_rows    (claim_rows),
      .issue_want    (issue_want),
      .array_free    (fp_allow),
      .issue         (issue),
      .issue_entry   (issue_entry),
      .issue_mf      (issue_mf),
      .issue_last    (issue_last),
      .entry_words   (entry_words),
      .entry_scalars (entry_scalars),
      .entry_layers  (entry_layers)
  );

  zm_dfe_array #(
      .NUM_LAYER(NUM_LAYER)
  ) u_array (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue),
      .issue_entry  (issue_entry),
      .issue_mf     (issue_mf),
      .issue_last   (issue_last),
      .entry_words  (entry_words),
      .entry_scalars(entry_scalars),
      .entry_layers (entry_layers),
      .fb_issue     (fb_issue),
      .fb_plain     (fb_plain),
      .fb_vector    (fb_vector),
      .fb_exp       (fb_exp),
      .fb_words     (fb_words),
      .fb_scalars   (fb_scalars),
      .fb_layers    (fb_layers),
      .fb_last      (fb_last),
      .sum_valid    (sum_valid),
      .sum_re       (sum_re),
      .sum_im       (sum_im),
      .sum_shift    (sum_shift),
      .out_valid    (out_valid),
      .out_feedback (out_feedback),
      .out_sample   (row_sample),
      .out_weight   (row_weight),
      .out_last     (row_last)
  );

  assign row_valid = out_valid && !out_feedback;

  // --------------------------------------------------------------------------
  // Corner turn and block routing
  // --------------------------------------------------------------------------
  zm_dfe_turn #(
      .NUM_LAYER(NUM_LAYER)
  ) u_turn (
      .clk       (clk),
      .rst_n     (rst_n),
      .row_valid (row_valid),
      .row_sample(row_sample),
      .row_weight(row_weight),
      .row_last  (row_last),
      .claim     (claim),
      .claim_rows(claim_rows),
      .free_rows (free_rows),
      .cmd_valid (block_valid),
      .cmd       (block_cmd),
      .cmd_pop   (block_pop),
      .dft_in    (dft_in),
      .dft_out   (dft_out),
      .demap_out (demap_out)
  );

  // --------------------------------------------------------------------------
  // Feedback context
  // --------------------------------------------------------------------------
  zm_stream_if #(
      .payload_t(eq_cmd_t)
  ) soft_cmd_feedback (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_dfe_fb #(
      .NUM_LAYER(NUM_LAYER),
      .OP_DELAY (OpDelay)
  ) u_fb (
      .clk         (clk),
      .rst_n       (rst_n),
      .weight_job  (fb_weight_job),
      .gram_in     (fb_gram_in),
      .inv_req     (fb_inv_req),
      .inv_resp    (fb_resp),
      .weight_stats(fb_weight_stats),
      .cmd         (fb_cmd),
      .done        (fb_done),
      .soft_cmd    (soft_cmd_feedback),
      .mf_rd       (fb_mf_rd),
      .soft_rd     (soft_rd),
      .dft_in      (fb_dft_in),
      .dft_out     (fb_dft_out),
      .demap_out   (fb_demap_out),
      .fp_want     (issue_want),
      .fp_allow    (fp_allow),
      .fb_issue    (fb_issue),
      .fb_plain    (fb_plain),
      .fb_vector   (fb_vector),
      .fb_exp      (fb_exp),
      .fb_words    (fb_words),
      .fb_scalars  (fb_scalars),
      .fb_layers   (fb_layers),
      .fb_last     (fb_last),
      .sum_valid   (sum_valid),
      .sum_re      (sum_re),
      .sum_im      (sum_im),
      .sum_shift   (sum_shift),
      .out_valid   (out_valid && out_feedback),
      .out_sample  (row_sample),
      .out_weight  (row_weight),
      .out_last    (row_last)
  );

  // --------------------------------------------------------------------------
  // Soft return
  // --------------------------------------------------------------------------
  zm_dfe_soft #(
      .NUM_LAYER(NUM_LAYER)
  ) u_soft (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_in     (soft_in),
      .cmd_lane0   (soft_cmd_first),
      .cmd_lane1   (soft_cmd_feedback),
      .soft_dft_in (soft_dft_in),
      .soft_dft_out(soft_dft_out),
      .soft_wr     (soft_wr),
      .soft_done   (soft_done)
  );

endmodule
