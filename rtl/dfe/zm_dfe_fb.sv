// ============================================================================
// zm_dfe_fb.sv : feedback context of the uplink equalizer
// ============================================================================

module zm_dfe_fb
  import zm_pkg::*;
  import zm_dfe_pkg::*;
#(
    parameter  int unsigned NUM_LAYER  = 16,
    parameter  int unsigned OP_DELAY   = 17,
    localparam int unsigned XWordWidth = 32 * NUM_LAYER + 48,
    localparam int unsigned PairWords  = NUM_LAYER / 2
) (
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink   weight_job,
    zm_stream_if.sink   gram_in,
    zm_stream_if.source inv_req,
    zm_stream_if.sink   inv_resp,
    zm_stream_if.source weight_stats,

    zm_stream_if.sink   cmd,
    zm_stream_if.source done,
    zm_stream_if.source soft_cmd,
    zm_mem_if.requester mf_rd,
    zm_mem_if.requester soft_rd,

    zm_stream_if.source dft_in,
    zm_stream_if.sink   dft_out,
    zm_stream_if.source demap_out,

    input  logic fp_want,
    output logic fp_allow,

    output logic                                                fb_issue,
    output logic                                                fb_plain,
    output cplx16_t [            NUM_LAYER-1:0]                 fb_vector,
    output exp_t                                                fb_exp,
    output logic    [            PairWords-1:0][XWordWidth-1:0] fb_words,
    output logic    [ScalarWidth*NUM_LAYER-1:0]                 fb_scalars,
    output logic    [        LayerCntWidth-1:0]                 fb_layers,
    output logic                                                fb_last,

    input logic               sum_valid,
    input logic signed [31:0] sum_re   [NUM_LAYER],
    input logic signed [31:0] sum_im   [NUM_LAYER],
    input logic        [ 4:0] sum_shift[NUM_LAYER],

    input logic                    out_valid,
    input cplx16_t [NUM_LAYER-1:0] out_sample,
    input ufloat_t [NUM_LAYER-1:0] out_weight,
    input logic                    out_last
);

  localparam int unsigned GDepth = UnitCount * NUM_LAYER / 8;
  localparam int unsigned GAddrWidth = $clog2(GDepth);
  localparam int unsigned XAddrWidth = $clog2(2 * UnitCount * NUM_LAYER / 8);
  localparam int unsigned SWordWidth = (ScalarWidth + 16) * NUM_LAYER;
  localparam int unsigned ScalarBits = ScalarWidth * NUM_LAYER;
  localparam int unsigned ScaleBits = 16 * NUM_LAYER;
  localparam int unsigned SAddrWidth = $clog2(UnitCount);
  localparam int unsigned JobDepth = 4;
  localparam int unsigned CmdDepth = 4;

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

  assign weight_job.ready = feed_job_ready && result_job_ready;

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
  // Feedback feed and G bank
  // --------------------------------------------------------------------------
  logic [    XBanks-1:0] g_wr_en;
  logic [GAddrWidth-1:0] g_wr_addr;
  logic [XWordWidth-1:0] g_wr_data     [XBanks];
  logic                  feed_rd_en;
  logic [GAddrWidth-1:0] feed_rd_addr;
  logic                  g_rd_en;
  logic [GAddrWidth-1:0] g_rd_addr;
  logic [XWordWidth-1:0] g_rd_data     [XBanks];
  logic                  load_rd_en;
  logic [GAddrWidth-1:0] load_rd_addr;
  logic                  gap_rd_en;
  logic [GAddrWidth-1:0] gap_rd_addr;
  logic                  loads_pending;

  zm_dfe_fbfeed #(
      .NUM_LAYER(NUM_LAYER)
  ) u_feed (
      .clk      (clk),
      .rst_n    (rst_n),
      .hold     (loads_pending),
      .g_rd_busy(load_rd_en || gap_rd_en),
      .job_valid(feed_job_valid),
      .job      (feed_job),
      .job_pop  (feed_job_pop),
      .gram_in  (gram_in),
      .inv_req  (inv_req),
      .g_wr_en  (g_wr_en),
      .g_wr_addr(g_wr_addr),
      .g_wr_data(g_wr_data),
      .g_rd_en  (feed_rd_en),
      .g_rd_addr(feed_rd_addr),
      .g_rd_data(g_rd_data)
  );

  // The equalizer's loads take the read port first, the gap reads second
  assign g_rd_en   = load_rd_en || gap_rd_en || feed_rd_en;
  assign g_rd_addr = load_rd_en ? load_rd_addr : (gap_rd_en ? gap_rd_addr : feed_rd_addr);

  for (genvar bank = 0; bank < XBanks; bank++) begin : g_g_bank
    zm_ram_1r1w #(
        .DEPTH(GDepth),
        .WIDTH(XWordWidth)
    ) u_g_bank (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (g_wr_en[bank]),
        .wr_addr(g_wr_addr),
        .wr_data(g_wr_data[bank]),
        .rd_en  (g_rd_en),
        .rd_addr(g_rd_addr),
        .rd_data(g_rd_data[bank])
    );
  end

  // --------------------------------------------------------------------------
  // Feedback weights, X bank and scalar store
  // --------------------------------------------------------------------------
  logic [         XBanks-1:0] x_wr_en;
  logic [     XAddrWidth-1:0] x_wr_addr;
  logic [     XWordWidth-1:0] x_wr_data;
  logic                       x_rd_en;
  logic [     GAddrWidth-1:0] x_rd_addr;
  logic [     XWordWidth-1:0] x_rd_data        [XBanks];
  logic                       s_wr_en;
  logic [ScalarAddrWidth-1:0] s_wr_addr;
  logic [     SWordWidth-1:0] s_wr_data;
  logic                       s_rd_en;
  logic [     SAddrWidth-1:0] s_rd_addr;
  logic [     ScalarBits-1:0] s_rd_data;
  logic                       k_rd_en;
  logic [     SAddrWidth-1:0] k_rd_addr;
  logic [      ScaleBits-1:0] k_rd_data;
  logic                       unused_addr_high;

  // Feedback stores have no slot-buffer half
  assign unused_addr_high = ^{x_wr_addr[XAddrWidth-1:GAddrWidth],
                              s_wr_addr[ScalarAddrWidth-1:SAddrWidth]};

  zm_dfe_weights #(
      .NUM_LAYER(NUM_LAYER),
      .FEEDBACK (1'b1)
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
      .s_wr_data   (s_wr_data),
      .g_rd_busy   (load_rd_en),
      .g_rd_en     (gap_rd_en),
      .g_rd_addr   (gap_rd_addr),
      .g_rd_data   (g_rd_data)
  );

  for (genvar bank = 0; bank < XBanks; bank++) begin : g_x_bank
    zm_ram_1r1w #(
        .DEPTH(GDepth),
        .WIDTH(XWordWidth)
    ) u_x_bank (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (x_wr_en[bank]),
        .wr_addr(x_wr_addr[GAddrWidth-1:0]),
        .wr_data(x_wr_data),
        .rd_en  (x_rd_en),
        .rd_addr(x_rd_addr),
        .rd_data(x_rd_data[bank])
    );
  end

  // The layer scales are read with G and the gains and weights with X, so
  // the scalar word is kept in two stores at the same address
  zm_ram_1r1w #(
      .DEPTH(UnitCount),
      .WIDTH(ScalarBits)
  ) u_scalar_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (s_wr_en),
      .wr_addr(s_wr_addr[SAddrWidth-1:0]),
      .wr_data(s_wr_data[ScalarBits-1:0]),
      .rd_en  (s_rd_en),
      .rd_addr(s_rd_addr),
      .rd_data(s_rd_data)
  );

  zm_ram_1r1w #(
      .DEPTH(UnitCount),
      .WIDTH(ScaleBits)
  ) u_scale_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (s_wr_en),
      .wr_addr(s_wr_addr[SAddrWidth-1:0]),
      .wr_data(s_wr_data[SWordWidth-1:ScalarBits]),
      .rd_en  (k_rd_en),
      .rd_addr(k_rd_addr),
      .rd_data(k_rd_data)
  );

  // --------------------------------------------------------------------------
  // Commands, one copy each for reads, loads and blocks
  // --------------------------------------------------------------------------
  logic read_ready, load_ready, block_ready;
  logic read_valid, load_valid, block_valid;
  eq_cmd_t read_cmd, load_cmd, block_cmd;
  logic read_pop, load_pop, block_pop;
  logic    cmd_take;
  logic    cmd_room;
  logic [$clog2(CmdDepth+1)-1:0] unused_read_count;
  logic [$clog2(CmdDepth+1)-1:0] unused_load_count;
  logic [$clog2(CmdDepth+1)-1:0] unused_block_count;

  // Non-final commands also go to the soft return, in command order
  assign cmd_room       = read_ready && load_ready && block_ready;
  assign cmd.ready      = cmd_room && (cmd.data.final_pass || soft_cmd.ready);
  assign cmd_take       = cmd.valid && cmd.ready;
  assign soft_cmd.valid = cmd.valid && !cmd.data.final_pass && cmd_room;
  assign soft_cmd.last  = 1'b1;
  assign soft_cmd.data  = cmd.data;

  zm_fifo #(
      .WIDTH($bits(eq_cmd_t)),
      .DEPTH(CmdDepth)
  ) u_read_cmds (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_take),
      .in_ready (read_ready),
      .in_data  (cmd.data),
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
      .in_valid (cmd_take && !cmd.data.erasure),
      .in_ready (load_ready),
      .in_data  (cmd.data),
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
      .in_data  (cmd.data),
      .out_valid(block_valid),
      .out_ready(block_pop),
      .out_data (block_cmd),
      .count    (unused_block_count)
  );

  // --------------------------------------------------------------------------
  // Feedback equalizer
  // --------------------------------------------------------------------------
  logic        [TurnCountWidth-1:0]       free_rows;
  logic                                   claim;
  logic        [TurnCountWidth-1:0]       claim_rows;
  logic                                   loading;
  logic                                   first_op;
  mf_word_t                               first_mf;
  soft_word_t                             first_soft;
  logic        [     NUM_LAYER-1:0][15:0] first_scale;
  logic signed [               7:0]       first_gram_exp;
  logic                                   second_valid;
  cplx16_t     [     NUM_LAYER-1:0]       second_vector;
  exp_t                                   second_exp;
  logic                                   second_slot;
  logic                                   row_valid;
  cplx16_t     [     NUM_LAYER-1:0]       row_sample;
  ufloat_t     [     NUM_LAYER-1:0]       row_weight;
  logic                                   row_last;
  logic                                   unused_slots;

  // The checker compares the two, which must always agree
  assign unused_slots  = second_valid ^ second_slot;

  assign loads_pending = loading || load_valid;

  zm_dfe_fbfetch #(
      .NUM_LAYER(NUM_LAYER),
      .OP_DELAY (OP_DELAY)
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
      .soft_rd       (soft_rd),
      .fb_done       (done),
      .loading       (loading),
      .g_rd_en       (load_rd_en),
      .g_rd_addr     (load_rd_addr),
      .g_rd_data     (g_rd_data),
      .k_rd_en       (k_rd_en),
      .k_rd_addr     (k_rd_addr),
      .k_rd_data     (k_rd_data),
      .x_rd_en       (x_rd_en),
      .x_rd_addr     (x_rd_addr),
      .x_rd_data     (x_rd_data),
      .s_rd_en       (s_rd_en),
      .s_rd_addr     (s_rd_addr),
      .s_rd_data     (s_rd_data),
      .free_rows     (free_rows),
      .claim         (claim),
      .claim_rows    (claim_rows),
      .fp_want       (fp_want),
      .fp_allow      (fp_allow),
      .first_op      (first_op),
      .first_mf      (first_mf),
      .first_soft    (first_soft),
      .first_scale   (first_scale),
      .first_gram_exp(first_gram_exp),
      .second_vector (second_vector),
      .second_exp    (second_exp),
      .fb_issue      (fb_issue),
      .fb_plain      (fb_plain),
      .fb_vector     (fb_vector),
      .fb_exp        (fb_exp),
      .fb_words      (fb_words),
      .fb_scalars    (fb_scalars),
      .fb_layers     (fb_layers),
      .fb_last       (fb_last),
      .second_slot   (second_slot)
  );

  zm_dfe_resid #(
      .NUM_LAYER(NUM_LAYER)
  ) u_resid (
      .clk           (clk),
      .rst_n         (rst_n),
      .first_op      (first_op),
      .first_mf      (first_mf),
      .first_soft    (first_soft),
      .first_scale   (first_scale),
      .first_gram_exp(first_gram_exp),
      .first_layers  (fb_layers),
      .sum_valid     (sum_valid),
      .sum_re        (sum_re),
      .sum_im        (sum_im),
      .sum_shift     (sum_shift),
      .second_valid  (second_valid),
      .second_vector (second_vector),
      .second_exp    (second_exp),
      .out_valid     (out_valid),
      .out_sample    (out_sample),
      .out_weight    (out_weight),
      .out_last      (out_last),
      .row_valid     (row_valid),
      .row_sample    (row_sample),
      .row_weight    (row_weight),
      .row_last      (row_last)
  );

  // --------------------------------------------------------------------------
  // Feedback corner turn, zm_dft #2 and demapper lane 1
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
