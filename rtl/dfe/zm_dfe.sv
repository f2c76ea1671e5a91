// ============================================================================
// zm_dfe.sv : uplink weight store, equalizer and corner turn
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
    zm_stream_if.source demap_out
);

  import zm_pkg::*;
  import zm_dfe_pkg::*;

  localparam int unsigned XWordWidth = 32 * NUM_LAYER + 48;
  localparam int unsigned XDepth     = 2 * UnitCount * NUM_LAYER / 8;
  localparam int unsigned XAddrWidth = $clog2(XDepth);
  localparam int unsigned SWordWidth = ScalarWidth * NUM_LAYER;
  localparam int unsigned PairWords  = NUM_LAYER / 2;
  localparam int unsigned JobDepth   = 4;
  localparam int unsigned CmdDepth   = 4;

  if (!(NUM_ANT == 64 && NUM_LAYER == 16) && !(NUM_ANT == 32 && NUM_LAYER == 8)) begin : g_build_check
    $error("zm_dfe: only the 64/16 and 32/8 builds are supported");
  end

  // --------------------------------------------------------------------------
  // Job records, one copy for the feed and one for the results
  // --------------------------------------------------------------------------
  logic        feed_job_ready;
  logic        feed_job_valid;
  weight_job_t feed_job;
  logic        feed_job_pop;
  logic        result_job_ready;
  logic        result_job_valid;
  weight_job_t result_job;
  logic        result_job_pop;
  logic [$clog2(JobDepth+1)-1:0] unused_feed_count;
  logic [$clog2(JobDepth+1)-1:0] unused_result_count;
  logic        unused_job_last;

  assign weight_job.ready = feed_job_ready && result_job_ready;
  assign unused_job_last  = weight_job.last ^ gram_in.last ^ inv_resp.last;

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
  // Inverter feed and weight writer
  // --------------------------------------------------------------------------
  logic [XBanks-1:0]          x_wr_en;
  logic [XAddrWidth-1:0]      x_wr_addr;
  logic [XWordWidth-1:0]      x_wr_data;
  logic                       x_rd_en;
  logic [XAddrWidth-1:0]      x_rd_addr;
  logic [XWordWidth-1:0]      x_rd_data [XBanks];
  logic                       s_wr_en;
  logic [ScalarAddrWidth-1:0] s_wr_addr;
  logic [SWordWidth-1:0]      s_wr_data;
  logic                       s_rd_en;
  logic [ScalarAddrWidth-1:0] s_rd_addr;
  logic [SWordWidth-1:0]      s_rd_data;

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

  zm_dfe_weights #(
      .NUM_LAYER(NUM_LAYER)
  ) u_weights (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (result_job_valid),
      .job         (result_job),
      .job_pop     (result_job_pop),
      .inv_resp    (inv_resp),
      .weight_stats(weight_stats),
      .x_wr_en     (x_wr_en),
      .x_wr_addr   (x_wr_addr),
      .x_wr_data   (x_wr_data),
      .s_wr_en     (s_wr_en),
      .s_wr_addr   (s_wr_addr),
      .s_wr_data   (s_wr_data)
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
  logic    read_ready, load_ready, block_ready;
  logic    read_valid, load_valid, block_valid;
  eq_cmd_t read_cmd, load_cmd, block_cmd;
  logic    read_pop, load_pop, block_pop;
  logic    cmd_take;
  logic    unused_cmd_last;
  logic [$clog2(CmdDepth+1)-1:0] unused_read_count;
  logic [$clog2(CmdDepth+1)-1:0] unused_load_count;
  logic [$clog2(CmdDepth+1)-1:0] unused_block_count;

  assign eq_cmd.ready    = read_ready && load_ready && block_ready;
  assign cmd_take        = eq_cmd.valid && eq_cmd.ready;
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
  logic                                      issue;
  logic                                      issue_entry;
  mf_word_t                                  issue_mf;
  logic                                      issue_last;
  logic [1:0][PairWords-1:0][XWordWidth-1:0] entry_words;
  logic [1:0][SWordWidth-1:0]                entry_scalars;
  logic [1:0][LayerCntWidth-1:0]             entry_layers;
  logic [TurnCountWidth-1:0]                 free_rows;
  logic                                      claim;
  logic [TurnCountWidth-1:0]                 claim_rows;
  logic                                      row_valid;
  cplx16_t [NUM_LAYER-1:0]                   row_sample;
  ufloat_t [NUM_LAYER-1:0]                   row_weight;
  logic                                      row_last;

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
      .out_valid    (row_valid),
      .out_sample   (row_sample),
      .out_weight   (row_weight),
      .out_last     (row_last)
  );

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

endmodule
