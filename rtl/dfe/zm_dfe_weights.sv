// ============================================================================
// zm_dfe_weights.sv : inverse results to weight stores and job figures
// ============================================================================

module zm_dfe_weights
  import zm_pkg::*;
  import zm_inv_pkg::*;
  import zm_dfe_pkg::*;
#(
    parameter  int unsigned NUM_LAYER  = 16,
    parameter  bit          FEEDBACK   = 1'b0,
    localparam int unsigned XWordWidth = 32 * NUM_LAYER + 48,
    localparam int unsigned XAddrWidth = $clog2(2 * UnitCount * NUM_LAYER / 8),
    localparam int unsigned SWordWidth = (ScalarWidth + (FEEDBACK ? 16 : 0)) * NUM_LAYER,
    localparam int unsigned GAddrWidth = $clog2(UnitCount * NUM_LAYER / 8)
) (
    input logic clk,
    input logic rst_n,

    input  logic        job_valid,
    input  weight_job_t job,
    output logic        job_pop,

    zm_stream_if.sink   inv_resp,
    zm_stream_if.source weight_stats,

    output logic [         XBanks-1:0] x_wr_en,
    output logic [     XAddrWidth-1:0] x_wr_addr,
    output logic [     XWordWidth-1:0] x_wr_data,
    output logic                       s_wr_en,
    output logic [ScalarAddrWidth-1:0] s_wr_addr,
    output logic [     SWordWidth-1:0] s_wr_data,

    input  logic                  g_rd_busy,
    output logic                  g_rd_en,
    output logic [GAddrWidth-1:0] g_rd_addr,
    input  logic [XWordWidth-1:0] g_rd_data[XBanks]
);

  localparam int unsigned Half = NUM_LAYER / 2;
  localparam int unsigned RowWidth = $clog2(NUM_LAYER);
  localparam int unsigned StatsDepth = 2;
  localparam int unsigned XWordsPerUnit = NUM_LAYER / 8;
  localparam client_e Client = FEEDBACK ? CLIENT_FEEDBACK : CLIENT_FIRSTPASS;

  // Layer scale s_p, s_p as ufloat_t and 1 / s_p^2 of a feedback row
  typedef struct packed {
    logic [15:0] scale;
    ufloat_t     root;
    ufloat_t     inverse;
  } layer_scale_t;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    logic                buffer;
    logic [1:0]          pass;
    waveform_e           waveform;
    logic [PrbWidth-1:0] prb_start;
    logic [15:0]         singular_count;
    logic [15:0]         residual_count;
    logic [15:0]         fallback_count;
  } job_info_t;

  typedef struct packed {
    logic [RowWidth-1:0]        row;
    logic                       first;
    logic                       last;
    logic                       ofdm;
    logic                       active;
    logic [ScalarAddrWidth-1:0] scalar_addr;
    logic [GranuleWidth-1:0]    granules;
    layer_scale_t               scale;
  } row_side_t;

  typedef struct packed {
    row_side_t   side;
    logic [31:0] gap;
    ufloat_t     gap_float;
    ufloat_t     delta_diag;
  } recip_side_t;

  typedef struct packed {
    logic [RowWidth-1:0] row;
    logic                active;
    ufloat_t             gap_sum;
    ufloat_t             nu_sum;
    layer_scale_t        scale;
  } job_side_t;

  typedef struct packed {
    logic [RowWidth-1:0] row;
    logic                active;
    ufloat_t             gain;
    layer_scale_t        scale;
  } gain_side_t;

  inv_resp_t                    resp;
  logic                         resp_firstpass;
  logic                         take;
  logic                         first_row;
  logic                         final_row;
  logic                         last_granule;
  logic                         need_credit;
  logic                         credit_ok;
  logic      [GranuleWidth-1:0] job_granules;
  logic      [    RowWidth-1:0] count_q;
  logic      [GranuleWidth-1:0] granule_q;
  logic      [            15:0] singular_q;
  logic      [            15:0] residual_q;
  logic      [            15:0] fallback_q;
  logic      [            15:0] singular_next;
  logic      [            15:0] residual_next;
  logic      [            15:0] fallback_next;
  logic      [             1:0] credits_q;
  logic                         stats_push;
  logic                         stats_pop;

  assign resp = inv_resp.data;
  assign resp_firstpass = (resp.tag.client == Client);
  assign first_row = (count_q == '0);
  assign final_row = (count_q == RowWidth'(NUM_LAYER - 1));
  assign job_granules   = (job.granule == 4'd12) ? GranuleWidth'(job.prb_count) :
      GranuleWidth'(3 * job.prb_count);
  assign last_granule = (granule_q == job_granules - GranuleWidth'(1));
  assign need_credit = first_row && last_granule;
  assign credit_ok = (credits_q < 2'(StatsDepth));

  // --------------------------------------------------------------------------
  // Result intake
  // --------------------------------------------------------------------------
  // A feedback row waits for the G words of its granule
  logic g_full;

  assign inv_resp.ready = rst_n && (!resp_firstpass || (job_valid && g_full &&
      (!need_credit || credit_ok)));
  assign take = inv_resp.valid && inv_resp.ready && resp_firstpass;
  assign job_pop = take && final_row && last_granule;

  assign singular_next = (granule_q == '0) ? 16'(resp.singular_count) :
      ((singular_q > 16'hffff - 16'(resp.singular_count)) ? 16'hffff :
      singular_q + 16'(resp.singular_count));
  assign residual_next = (granule_q == '0) ? 16'(resp.ill_conditioned) :
      ((residual_q == 16'hffff) ? residual_q : residual_q + 16'(resp.ill_conditioned));
  assign fallback_next = (granule_q == '0) ? 16'(resp.fallback) :
      ((fallback_q == 16'hffff) ? fallback_q : fallback_q + 16'(resp.fallback));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q   <= '0;
      granule_q <= '0;
      credits_q <= '0;
    end else begin
      if (take) begin
        count_q <= final_row ? '0 : count_q + RowWidth'(1);
        if (final_row) begin
          granule_q <= last_granule ? '0 : granule_q + GranuleWidth'(1);
        end
      end
      credits_q <= credits_q + 2'(take && need_credit) - 2'(stats_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (take && final_row) begin
      singular_q <= singular_next;
      residual_q <= residual_next;
      fallback_q <= fallback_next;
    end
  end

  // --------------------------------------------------------------------------
  // Job information for the stats record
  // --------------------------------------------------------------------------
  job_info_t       info_in;
  job_info_t       info_head;
  logic            unused_info_valid;
  logic            info_pop;
  logic            unused_info_ready;
  logic      [1:0] unused_info_count;

  always_comb begin
    info_in                = '0;
    info_in.tag            = job.tag;
    info_in.buffer         = job.buffer;
    info_in.pass           = job.pass;
    info_in.waveform       = job.waveform;
    info_in.prb_start      = job.prb_start;
    info_in.singular_count = singular_next;
    info_in.residual_count = residual_next;
    info_in.fallback_count = fallback_next;
  end

  zm_fifo #(
      .WIDTH($bits(job_info_t)),
      .DEPTH(StatsDepth)
  ) u_info (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_pop),
      .in_ready (unused_info_ready),
      .in_data  (info_in),
      .out_valid(unused_info_valid),
      .out_ready(info_pop),
      .out_data (info_head),
      .count    (unused_info_count)
  );

  // --------------------------------------------------------------------------
  // X store writes
  // --------------------------------------------------------------------------
  // Rows L-1 down to L/2 wait here for the row that shares their word
  cplx16_t     [      NUM_LAYER-1:0] hold_row  [Half];
  logic signed [                7:0] hold_exp  [Half];
  logic        [       RowWidth-1:0] row;
  logic        [       RowWidth-2:0] partner;
  logic        [     XWordWidth-1:0] word;
  logic        [ScalarAddrWidth-1:0] unit_addr;

  assign row     = RowWidth'(resp.row);
  assign partner = (RowWidth - 1)'(RowWidth'(NUM_LAYER - 1) - row);
  // The store address follows from the job and the result count, so it does
  // not depend on how the granule index in the tag was counted
  logic [UnitWidth-1:0] unit;

  assign unit      = (job.granule == 4'd12) ?
      UnitWidth'(3 * (32'(job.prb_start) + 32'(granule_q))) :
      UnitWidth'(3 * 32'(job.prb_start) + 32'(granule_q));
  assign unit_addr = ((job.buffer && !FEEDBACK) ? ScalarAddrWidth'(UnitCount) : '0) +
      ScalarAddrWidth'(unit);

  always_ff @(posedge clk) begin
    if (take && row >= RowWidth'(Half)) begin
      hold_row[partner] <= resp.x_row[NUM_LAYER-1:0];
      hold_exp[partner] <= resp.row_exp;
    end
  end

  always_comb begin
    word = '0;
    for (int j = 0; j < NUM_LAYER; j++) begin
      if (j < int'(row)) begin
        word[32*j+:32] = hold_row[row[RowWidth-2:0]][NUM_LAYER-int'(row)+j];
      end else begin
        word[32*j+:32] = resp.x_row[j];
      end
    end
    word[32*NUM_LAYER+:32]   = hold_row[row[RowWidth-2:0]][NUM_LAYER-1-int'(row)];
    word[32*NUM_LAYER+32+:8] = resp.row_exp;
    word[32*NUM_LAYER+40+:8] = hold_exp[row[RowWidth-2:0]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_wr_en <= '0;
    end else begin
      x_wr_en <= '0;
      if (take && row < RowWidth'(Half)) begin
        x_wr_en[row[1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && row < RowWidth'(Half)) begin
      x_wr_addr <= XAddrWidth'(unit_addr) * XAddrWidth'(XWordsPerUnit) + XAddrWidth'(row >> 2);
      x_wr_data <= word;
    end
  end

  // --------------------------------------------------------------------------
  // Row scalars: 1 - X_pp, gain, weight and nu
  // --------------------------------------------------------------------------
  logic valid1_q, valid2_q, valid3_q;
  row_side_t side1_q, side2_q, side3_q;
  ufloat_t diag1_q, diag2_q, diag3_q;
  logic        [31:0] fixed2_q;
  logic        [31:0] gap3_q;
  logic               recip_valid;
  recip_side_t        recip_tag_in;
  recip_side_t        recip_tag_out;
  ufloat_t            gain_raw;
  ufloat_t            inv_diag;
  logic               unused_gain_zero;
  logic               unused_diag_valid;
  logic               unused_diag_tag;
  logic               unused_diag_zero;

  row_side_t          side_in;
  logic               row_in_valid;
  row_side_t          row_in_side;
  ufloat_t            row_in_diag;
  ufloat_t            row_in_gap;
  logic               row_in_use;
  ufloat_t            row_in_delta_diag;
  logic use1_q, use2_q;
  ufloat_t gap1_q, gap2_q;
  ufloat_t delta_diag1_q, delta_diag2_q, delta_diag3_q;
  logic    use3_q;
  ufloat_t gap3_float_q;

  always_comb begin
    side_in             = '0;
    side_in.row         = row;
    side_in.first       = (granule_q == '0);
    side_in.last        = last_granule;
    side_in.ofdm        = (job.waveform == WAVE_OFDM);
    side_in.active      = (32'(row) < 32'(job.num_layers)) || (row == '0);
    side_in.scalar_addr = unit_addr;
    side_in.granules    = job_granules;
    side_in.scale.scale = FEEDBACK ? job.layer_scale[row] : '0;
  end

  // A feedback row enters once its granule's gap is complete. The G words are
  // read once the result is offered, because in pass 1 the feed writes them
  // only while it sends the request.
  if (FEEDBACK) begin : g_gap
    zm_dfe_gap #(
        .NUM_LAYER(NUM_LAYER),
        .TAG_WIDTH($bits(row_side_t))
    ) u_gap (
        .clk           (clk),
        .rst_n         (rst_n),
        .load_want     (job_valid && inv_resp.valid && resp_firstpass),
        .load_unit     (unit),
        .g_full        (g_full),
        .g_rd_busy     (g_rd_busy),
        .g_rd_en       (g_rd_en),
        .g_rd_addr     (g_rd_addr),
        .g_rd_data     (g_rd_data),
        .row_take      (take),
        .row           (row),
        .x_row         (resp.x_row[NUM_LAYER-1:0]),
        .row_exp       (resp.row_exp),
        .diag          (resp.diag),
        .layers        (job.num_layers),
        .scale         (job.layer_scale[NUM_LAYER-1:0]),
        .tag           (side_in),
        .out_valid     (row_in_valid),
        .out_tag       (row_in_side),
        .out_gap       (row_in_gap),
        .out_use       (row_in_use),
        .out_diag      (row_in_diag),
        .out_delta_diag(row_in_delta_diag)
    );
  end else begin : g_no_gap
    logic unused_g;
    assign unused_g          = ^{g_rd_busy, g_rd_data[0]};
    assign g_full            = 1'b1;
    assign g_rd_en           = 1'b0;
    assign g_rd_addr         = '0;
    assign row_in_valid      = take;
    assign row_in_side       = side_in;
    assign row_in_diag       = resp.diag;
    assign row_in_gap        = '0;
    assign row_in_use        = 1'b0;
    assign row_in_delta_diag = resp.diag;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
    end else begin
      valid1_q <= row_in_valid;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (row_in_valid) begin
      side1_q       <= row_in_side;
      diag1_q       <= row_in_diag;
      gap1_q        <= row_in_gap;
      use1_q        <= row_in_use;
      delta_diag1_q <= row_in_delta_diag;
    end
  end

  // X_pp and the feedback gap in Q0.31, at most 1.0
  function automatic logic [31:0] to_q31(ufloat_t value);
    exp_t shift;
    shift = exp_t'(value.exp) + exp_t'(16);
    if (shift > exp_t'(31)) begin
      to_q31 = (value.mant == '0) ? 32'd0 : 32'h8000_0000;
    end else if (shift >= 0) begin
      to_q31 = ((48'(value.mant) << shift) > 48'h8000_0000) ? 32'h8000_0000 :
          32'(48'(value.mant) << shift);
    end else begin
      to_q31 = 32'(value.mant) >> (-shift);
    end
  endfunction

  logic [31:0] square2_q;
  logic [31:0] gap_fixed2_q;

  always_ff @(posedge clk) begin
    if (valid1_q) begin
      side2_q       <= side1_q;
      diag2_q       <= diag1_q;
      square2_q     <= 32'(side1_q.scale.scale) * 32'(side1_q.scale.scale);
      fixed2_q      <= to_q31(diag1_q);
      gap_fixed2_q  <= to_q31(gap1_q);
      gap2_q        <= gap1_q;
      use2_q        <= use1_q;
      delta_diag2_q <= delta_diag1_q;
    end
  end

  ufloat_t delta3_q;

  always_ff @(posedge clk) begin
    if (valid2_q) begin
      side3_q            <= side2_q;
      side3_q.scale.root <= to_ufloat(64'(side2_q.scale.scale), 7'd15);
      diag3_q            <= diag2_q;
      gap3_q             <= use2_q ? gap_fixed2_q : 32'h8000_0000 - fixed2_q;
      gap3_float_q       <= gap2_q;
      use3_q             <= use2_q;
      delta_diag3_q      <= delta_diag2_q;
      delta3_q           <= to_ufloat(64'(square2_q), 7'd30);
    end
  end

  assign recip_valid             = valid3_q;
  assign recip_tag_in.side       = side3_q;
  assign recip_tag_in.gap        = gap3_q;
  assign recip_tag_in.gap_float  = use3_q ? gap3_float_q : to_ufloat(64'(gap3_q), 7'd31);
  assign recip_tag_in.delta_diag = delta_diag3_q;

  logic recip_out_valid;

  zm_recip #(
      .TAG_WIDTH($bits(recip_side_t))
  ) u_gain_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_valid),
      .in_tag   (recip_tag_in),
      .in_value (recip_tag_in.gap_float),
      .out_valid(recip_out_valid),
      .out_tag  (recip_tag_out),
      .out_value(gain_raw),
      .out_zero (unused_gain_zero)
  );

  zm_recip #(
      .TAG_WIDTH(1)
  ) u_diag_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_valid),
      .in_tag   (1'b0),
      .in_value (diag3_q),
      .out_valid(unused_diag_valid),
      .out_tag  (unused_diag_tag),
      .out_value(inv_diag),
      .out_zero (unused_diag_zero)
  );

  // 1 / Delta_p of a feedback row
  ufloat_t inv_delta;

  if (FEEDBACK) begin : g_delta_recip
    logic unused_delta_valid;
    logic unused_delta_tag;
    logic unused_delta_zero;

    zm_recip #(
        .TAG_WIDTH(1)
    ) u_delta_recip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (recip_valid),
        .in_tag   (1'b0),
        .in_value (delta3_q),
        .out_valid(unused_delta_valid),
        .out_tag  (unused_delta_tag),
        .out_value(inv_delta),
        .out_zero (unused_delta_zero)
    );
  end else begin : g_no_delta
    logic unused_delta;
    assign unused_delta = ^delta3_q;
    assign inv_delta    = '0;
  end

  // Products nu = X_pp kr and w = (1 - X_pp) / X_pp
  logic valid5_q, valid6_q, valid7_q;
  row_side_t side5_q, side6_q, side7_q;
  logic [31:0] gap5_q, gap6_q, gap7_q;
  ufloat_t gain5_q, gain6_q;
  logic [17:0] nu_product5_q, weight_product5_q;
  exp_t nu_exp5_q, weight_exp5_q;
  logic nu_zero5_q, weight_zero5_q;
  ufloat_t nu6_q, weight6_q;
  logic [63:0] nu_fixed7_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid5_q <= 1'b0;
      valid6_q <= 1'b0;
      valid7_q <= 1'b0;
    end else begin
      valid5_q <= recip_out_valid;
      valid6_q <= valid5_q;
      valid7_q <= valid6_q;
    end
  end

  always_ff @(posedge clk) begin
    if (recip_out_valid) begin
      side5_q               <= recip_tag_out.side;
      side5_q.scale.inverse <= inv_delta;
      gap5_q                <= recip_tag_out.gap;
      gain5_q               <= gain_raw;
      nu_product5_q         <= 18'((32'(recip_tag_out.delta_diag.mant) * 32'(gain_raw.mant)) >> 14);
      nu_exp5_q             <= exp_t'(recip_tag_out.delta_diag.exp) + exp_t'(gain_raw.exp);
      nu_zero5_q            <= (recip_tag_out.delta_diag.mant == '0) || (gain_raw.mant == '0);
      weight_product5_q     <= 18'((32'(recip_tag_out.gap_float.mant) * 32'(inv_diag.mant)) >> 14);
      weight_exp5_q         <= exp_t'(recip_tag_out.gap_float.exp) + exp_t'(inv_diag.exp);
      weight_zero5_q        <= (recip_tag_out.gap_float.mant == '0) || (inv_diag.mant == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (valid5_q) begin
      side6_q   <= side5_q;
      gap6_q    <= gap5_q;
      gain6_q   <= gain5_q;
      nu6_q     <= product_round(nu_product5_q, nu_exp5_q, nu_zero5_q);
      weight6_q <= product_round(weight_product5_q, weight_exp5_q, weight_zero5_q);
    end
  end

  // nu in Q14.40
  exp_t nu_shift;

  assign nu_shift = exp_t'(nu6_q.exp) + exp_t'(25);

  always_ff @(posedge clk) begin
    if (valid6_q) begin
      side7_q <= side6_q;
      gap7_q  <= gap6_q;
      if (nu_shift > exp_t'(54)) begin
        nu_fixed7_q <= (nu6_q.mant == '0) ? 64'd0 : 64'h003f_ffff_ffff_ffff;
      end else if (nu_shift >= 0) begin
        nu_fixed7_q <= ((72'(nu6_q.mant) << nu_shift) > 72'h003f_ffff_ffff_ffff) ?
            64'h003f_ffff_ffff_ffff : 64'(72'(nu6_q.mant) << nu_shift);
      end else begin
        nu_fixed7_q <= 64'(nu6_q.mant) >> (-nu_shift);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Feedback gain s_p / (1 - X_pp) and weight (1 - X_pp) / (Delta_p X_pp)
  // --------------------------------------------------------------------------
  logic      word_valid;
  row_side_t word_side;
  ufloat_t   word_gain;
  ufloat_t   word_weight;

  if (FEEDBACK) begin : g_row_scale
    logic scale_valid1_q, scale_valid2_q;
    row_side_t scale_side1_q, scale_side2_q;
    logic [17:0] gain_product_q, weight_product_q;
    exp_t gain_exp_q, weight_exp_q;
    logic gain_zero_q, weight_zero_q;
    ufloat_t scaled_gain_q, scaled_weight_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        scale_valid1_q <= 1'b0;
        scale_valid2_q <= 1'b0;
      end else begin
        scale_valid1_q <= valid6_q;
        scale_valid2_q <= scale_valid1_q;
      end
    end

    always_ff @(posedge clk) begin
      if (valid6_q) begin
        scale_side1_q    <= side6_q;
        gain_product_q   <= 18'((32'(gain6_q.mant) * 32'(side6_q.scale.root.mant)) >> 14);
        gain_exp_q       <= exp_t'(gain6_q.exp) + exp_t'(side6_q.scale.root.exp);
        gain_zero_q      <= (gain6_q.mant == '0) || (side6_q.scale.root.mant == '0);
        weight_product_q <= 18'((32'(weight6_q.mant) * 32'(side6_q.scale.inverse.mant)) >> 14);
        weight_exp_q     <= exp_t'(weight6_q.exp) + exp_t'(side6_q.scale.inverse.exp);
        weight_zero_q    <= (weight6_q.mant == '0) || (side6_q.scale.inverse.mant == '0);
      end
    end

    always_ff @(posedge clk) begin
      if (scale_valid1_q) begin
        scale_side2_q   <= scale_side1_q;
        scaled_gain_q   <= product_round(gain_product_q, gain_exp_q, gain_zero_q);
        scaled_weight_q <= product_round(weight_product_q, weight_exp_q, weight_zero_q);
      end
    end

    assign word_valid  = scale_valid2_q;
    assign word_side   = scale_side2_q;
    assign word_gain   = scaled_gain_q;
    assign word_weight = scaled_weight_q;
  end else begin : g_row_plain
    assign word_valid  = valid6_q;
    assign word_side   = side6_q;
    assign word_gain   = gain6_q;
    assign word_weight = weight6_q;
  end

  // --------------------------------------------------------------------------
  // Granule scalar words of OFDM jobs
  // --------------------------------------------------------------------------
  scalar_t [      NUM_LAYER-1:0]       granule_word_q;
  scalar_t [      NUM_LAYER-1:0]       granule_word;
  logic    [      NUM_LAYER-1:0][15:0] granule_scale_q;
  logic    [      NUM_LAYER-1:0][15:0] granule_scale;
  logic                                pending_q;
  logic    [ScalarAddrWidth-1:0]       pending_addr_q;
  logic    [     SWordWidth-1:0]       pending_data_q;
  logic                                job_write;
  logic    [ScalarAddrWidth-1:0]       job_write_addr;
  logic    [     SWordWidth-1:0]       job_write_data;

  always_comb begin
    granule_word = granule_word_q;
    granule_scale = granule_scale_q;
    granule_word[word_side.row] = '{weight: word_weight, gain: word_gain};
    granule_scale[word_side.row] = word_side.scale.scale;
  end

  always_ff @(posedge clk) begin
    if (word_valid) begin
      granule_word_q  <= granule_word;
      granule_scale_q <= granule_scale;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (word_valid && word_side.ofdm && word_side.row == '0) begin
      pending_q <= 1'b1;
    end else if (!job_write) begin
      pending_q <= 1'b0;
    end
  end

  // The layer scales sit above the scalars in a feedback word
  always_ff @(posedge clk) begin
    if (word_valid && word_side.ofdm && word_side.row == '0) begin
      pending_addr_q <= word_side.scalar_addr;
      pending_data_q <= SWordWidth'({granule_scale, granule_word});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_wr_en <= 1'b0;
    end else begin
      s_wr_en <= job_write || pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (job_write) begin
      s_wr_addr <= job_write_addr;
      s_wr_data <= job_write_data;
    end else if (pending_q) begin
      s_wr_addr <= pending_addr_q;
      s_wr_data <= pending_data_q;
    end
  end

  // --------------------------------------------------------------------------
  // Job sums, split into two 32-bit steps
  // --------------------------------------------------------------------------
  logic      [31:0] gap_low_q    [NUM_LAYER];
  logic      [ 9:0] gap_high_q   [NUM_LAYER];
  logic      [31:0] nu_low_q     [NUM_LAYER];
  logic      [31:0] nu_high_q    [NUM_LAYER];
  logic             valid8_q;
  row_side_t        side8_q;
  logic             gap_carry8_q;
  logic             nu_carry8_q;
  logic      [31:0] nu_upper8_q;
  logic      [32:0] gap_low_sum;
  logic      [32:0] nu_low_sum;
  logic      [ 9:0] gap_high_sum;
  logic      [31:0] nu_high_sum;

  assign gap_low_sum = 33'(side7_q.first ? 32'd0 : gap_low_q[side7_q.row]) + 33'(gap7_q);
  assign nu_low_sum  = 33'(side7_q.first ? 32'd0 : nu_low_q[side7_q.row]) + 33'(nu_fixed7_q[31:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid8_q <= 1'b0;
    end else begin
      valid8_q <= valid7_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid7_q) begin
      gap_low_q[side7_q.row] <= gap_low_sum[31:0];
      nu_low_q[side7_q.row]  <= nu_low_sum[31:0];
      side8_q                <= side7_q;
      gap_carry8_q           <= gap_low_sum[32];
      nu_carry8_q            <= nu_low_sum[32];
      nu_upper8_q            <= nu_fixed7_q[63:32];
    end
  end

  assign gap_high_sum = (side8_q.first ? 10'd0 : gap_high_q[side8_q.row]) + 10'(gap_carry8_q);
  assign nu_high_sum  = (side8_q.first ? 32'd0 : nu_high_q[side8_q.row]) + nu_upper8_q +
      32'(nu_carry8_q);

  always_ff @(posedge clk) begin
    if (valid8_q) begin
      gap_high_q[side8_q.row] <= gap_high_sum;
      nu_high_q[side8_q.row]  <= nu_high_sum;
    end
  end

  // --------------------------------------------------------------------------
  // Job figures
  // --------------------------------------------------------------------------
  logic                            job0_q;
  logic         [    RowWidth-1:0] job_row0_q;
  logic                            job_active0_q;
  logic         [            41:0] gap_sum0_q;
  logic         [            63:0] nu_sum0_q;
  logic         [GranuleWidth-1:0] granules0_q;
  layer_scale_t                    scale0_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job0_q <= 1'b0;
    end else begin
      job0_q <= valid8_q && side8_q.last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid8_q && side8_q.last) begin
      job_row0_q    <= side8_q.row;
      job_active0_q <= side8_q.active;
      scale0_q      <= side8_q.scale;
      gap_sum0_q    <= {gap_high_sum, gap_low_q[side8_q.row]};
      nu_sum0_q     <= {nu_high_sum, nu_low_q[side8_q.row]};
      granules0_q   <= side8_q.granules;
    end
  end

  // Mean over K by the reciprocal of K
  job_side_t count_tag_out;
  logic      count_valid;
  ufloat_t   count_inverse;
  logic      unused_count_zero;
  logic      job1_q;
  job_side_t job1_side_q;
  ufloat_t   count1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job1_q <= 1'b0;
    end else begin
      job1_q <= job0_q;
    end
  end

  always_ff @(posedge clk) begin
    if (job0_q) begin
      job1_side_q.row     <= job_row0_q;
      job1_side_q.active  <= job_active0_q;
      job1_side_q.scale   <= scale0_q;
      job1_side_q.gap_sum <= to_ufloat(64'(gap_sum0_q), 7'd31);
      job1_side_q.nu_sum  <= to_ufloat(nu_sum0_q, 7'd40);
      count1_q            <= to_ufloat(64'(granules0_q), 7'd0);
    end
  end

  zm_recip #(
      .TAG_WIDTH($bits(job_side_t))
  ) u_count_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job1_q),
      .in_tag   (job1_side_q),
      .in_value (count1_q),
      .out_valid(count_valid),
      .out_tag  (count_tag_out),
      .out_value(count_inverse),
      .out_zero (unused_count_zero)
  );

  logic job2_q, job3_q;
  logic         [RowWidth-1:0] job2_row_q;
  logic                        job2_active_q;
  layer_scale_t                job2_scale_q;
  logic [17:0] gap_product2_q, nu_product2_q;
  exp_t gap_exp2_q, nu_exp2_q;
  logic gap_zero2_q, nu_zero2_q;
  gain_side_t job3_side_q;
  ufloat_t    nu_mean3_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job2_q <= 1'b0;
      job3_q <= 1'b0;
    end else begin
      job2_q <= count_valid;
      job3_q <= job2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (count_valid) begin
      job2_row_q     <= count_tag_out.row;
      job2_active_q  <= count_tag_out.active;
      job2_scale_q   <= count_tag_out.scale;
      gap_product2_q <= 18'((32'(count_tag_out.gap_sum.mant) * 32'(count_inverse.mant)) >> 14);
      gap_exp2_q     <= exp_t'(count_tag_out.gap_sum.exp) + exp_t'(count_inverse.exp);
      gap_zero2_q    <= (count_tag_out.gap_sum.mant == '0);
      nu_product2_q  <= 18'((32'(count_tag_out.nu_sum.mant) * 32'(count_inverse.mant)) >> 14);
      nu_exp2_q      <= exp_t'(count_tag_out.nu_sum.exp) + exp_t'(count_inverse.exp);
      nu_zero2_q     <= (count_tag_out.nu_sum.mant == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (job2_q) begin
      job3_side_q.row    <= job2_row_q;
      job3_side_q.active <= job2_active_q;
      job3_side_q.scale  <= job2_scale_q;
      job3_side_q.gain   <= product_round(gap_product2_q, gap_exp2_q, gap_zero2_q);
      nu_mean3_q         <= product_round(nu_product2_q, nu_exp2_q, nu_zero2_q);
    end
  end

  // kappa = 1 / g and w = 1 / nu
  gain_side_t kappa_tag_out;
  logic       kappa_valid;
  ufloat_t    kappa_raw;
  ufloat_t    weight_raw;
  logic       unused_kappa_zero;
  logic       unused_weight_valid;
  logic       unused_weight_tag;
  logic       unused_weight_zero;

  zm_recip #(
      .TAG_WIDTH($bits(gain_side_t))
  ) u_kappa_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job3_q),
      .in_tag   (job3_side_q),
      .in_value (job3_side_q.gain),
      .out_valid(kappa_valid),
      .out_tag  (kappa_tag_out),
      .out_value(kappa_raw),
      .out_zero (unused_kappa_zero)
  );

  zm_recip #(
      .TAG_WIDTH(1)
  ) u_weight_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job3_q),
      .in_tag   (1'b0),
      .in_value (nu_mean3_q),
      .out_valid(unused_weight_valid),
      .out_tag  (unused_weight_tag),
      .out_value(weight_raw),
      .out_zero (unused_weight_zero)
  );

  // gamma = kappa g, and the report fields
  logic job4_q, job5_q, job6_q;
  logic [RowWidth-1:0] row4_q, row5_q, row6_q;
  logic active4_q, active5_q, active6_q;
  ufloat_t kappa4_q, kappa5_q, kappa6_q;
  ufloat_t job_weight4_q, job_weight5_q, job_weight6_q;
  logic [17:0] gamma_product4_q;
  exp_t        gamma_exp4_q;
  logic        gamma_zero4_q;
  logic [15:0] kappa_field4_q, kappa_field5_q, kappa_field6_q;
  logic [15:0] sinr_field4_q, sinr_field5_q, sinr_field6_q;
  ufloat_t        gamma5_q;
  logic    [15:0] gamma_field6_q;
  logic    [ 7:0] log_value;
  logic [15:0] scale4_q, scale5_q, scale6_q;
  logic    [17:0] fb_gain_product4_q;
  exp_t           fb_gain_exp4_q;
  logic           fb_gain_zero4_q;
  ufloat_t        fb_gain5_q;

  zm_dfe_log_table u_log (
      .index(weight_raw.mant[14:9]),
      .value(log_value)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job4_q <= 1'b0;
      job5_q <= 1'b0;
      job6_q <= 1'b0;
    end else begin
      job4_q <= kappa_valid;
      job5_q <= job4_q;
      job6_q <= job5_q;
    end
  end

  always_ff @(posedge clk) begin
    if (kappa_valid) begin
      row4_q <= kappa_tag_out.row;
      active4_q <= kappa_tag_out.active;
      kappa4_q <= kappa_raw;
      job_weight4_q <= weight_raw;
      scale4_q <= kappa_tag_out.scale.scale;
      fb_gain_product4_q <= 18'((32'(kappa_raw.mant) * 32'(kappa_tag_out.scale.root.mant)) >> 14);
      fb_gain_exp4_q <= exp_t'(kappa_raw.exp) + exp_t'(kappa_tag_out.scale.root.exp);
      fb_gain_zero4_q <= (kappa_raw.mant == '0) || (kappa_tag_out.scale.root.mant == '0);
      gamma_product4_q <= 18'((32'(kappa_raw.mant) * 32'(kappa_tag_out.gain.mant)) >> 14);
      gamma_exp4_q <= exp_t'(kappa_raw.exp) + exp_t'(kappa_tag_out.gain.exp);
      gamma_zero4_q <= (kappa_raw.mant == '0) || (kappa_tag_out.gain.mant == '0);
      kappa_field4_q <= kappa_field(kappa_raw);
      sinr_field4_q <= {weight_raw.exp, log_value};
    end
  end

  always_ff @(posedge clk) begin
    if (job4_q) begin
      row5_q         <= row4_q;
      active5_q      <= active4_q;
      kappa5_q       <= kappa4_q;
      job_weight5_q  <= job_weight4_q;
      scale5_q       <= scale4_q;
      fb_gain5_q     <= product_round(fb_gain_product4_q, fb_gain_exp4_q, fb_gain_zero4_q);
      kappa_field5_q <= kappa_field4_q;
      sinr_field5_q  <= sinr_field4_q;
      gamma5_q       <= product_round(gamma_product4_q, gamma_exp4_q, gamma_zero4_q);
    end
  end

  always_ff @(posedge clk) begin
    if (job5_q) begin
      row6_q         <= row5_q;
      active6_q      <= active5_q;
      kappa6_q       <= FEEDBACK ? fb_gain5_q : kappa5_q;
      job_weight6_q  <= job_weight5_q;
      scale6_q       <= scale5_q;
      kappa_field6_q <= kappa_field5_q;
      sinr_field6_q  <= sinr_field5_q;
      gamma_field6_q <= to_fixed(gamma5_q, 7'd14);
    end
  end

  // --------------------------------------------------------------------------
  // Stats record and the DFT-spread job word
  // --------------------------------------------------------------------------
  logic [NUM_LAYER-1:0][15:0] kappa_q, gamma_q, sinr_q;
  logic [NUM_LAYER-1:0][15:0] kappa_all, gamma_all, sinr_all;
  scalar_t       [NUM_LAYER-1:0]       job_word_q;
  scalar_t       [NUM_LAYER-1:0]       job_word;
  logic          [NUM_LAYER-1:0][15:0] job_scale_q;
  logic          [NUM_LAYER-1:0][15:0] job_scale;
  weight_stats_t                       record;
  logic                                record_done;
  logic                                unused_stats_ready;
  logic          [          1:0]       unused_stats_count;

  always_comb begin
    kappa_all = kappa_q;
    gamma_all = gamma_q;
    sinr_all = sinr_q;
    job_word = job_word_q;
    job_scale = job_scale_q;
    job_scale[row6_q] = scale6_q;
    kappa_all[row6_q] = active6_q ? kappa_field6_q : '0;
    gamma_all[row6_q] = active6_q ? gamma_field6_q : '0;
    sinr_all[row6_q] = active6_q ? sinr_field6_q : '0;
    job_word[row6_q] = '{weight: job_weight6_q, gain: kappa6_q};
  end

  always_ff @(posedge clk) begin
    if (job6_q) begin
      kappa_q     <= kappa_all;
      gamma_q     <= gamma_all;
      sinr_q      <= sinr_all;
      job_word_q  <= job_word;
      job_scale_q <= job_scale;
    end
  end

  assign record_done = job6_q && (row6_q == '0);
  assign info_pop    = record_done;

  always_comb begin
    record                = '0;
    record.tag            = info_head.tag;
    record.buffer         = info_head.buffer;
    record.pass           = info_head.pass;
    record.singular_count = info_head.singular_count;
    record.residual_count = info_head.residual_count;
    record.fallback_count = info_head.fallback_count;
    record.kappa          = (16 * MaxLayer)'(kappa_all);
    record.gamma          = (16 * MaxLayer)'(gamma_all);
    record.sinr_log2      = (16 * MaxLayer)'(sinr_all);
  end

  assign job_write = record_done && (info_head.waveform == WAVE_DFTS);
  assign job_write_addr = ((info_head.buffer && !FEEDBACK) ? ScalarAddrWidth'(UnitCount) : '0) +
      ScalarAddrWidth'(3 * info_head.prb_start);
  assign job_write_data = SWordWidth'({job_scale, job_word});
  assign stats_push = record_done;

  zm_fifo #(
      .WIDTH($bits(weight_stats_t)),
      .DEPTH(StatsDepth)
  ) u_stats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stats_push),
      .in_ready (unused_stats_ready),
      .in_data  (record),
      .out_valid(weight_stats.valid),
      .out_ready(weight_stats.ready),
      .out_data (weight_stats.data),
      .count    (unused_stats_count)
  );

  assign weight_stats.last = 1'b1;
  assign stats_pop         = weight_stats.valid && weight_stats.ready;

  // Fields that this part of the unit does not read
  logic unused_fields;
  assign unused_fields = ^{job.layer_scale, job.inv_mode, job.neumann_factors, resp.residual,
                           side8_q.ofdm, side8_q.scalar_addr, word_side};

endmodule
