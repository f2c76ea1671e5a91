// ============================================================================
// zm_inv.sv : exact and Neumann matrix inverter with residual check
// ============================================================================

module zm_inv
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16,
    parameter int unsigned CREDITS    = 16,
    parameter int unsigned DL_CREDITS = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic               [ 3:0] dl_share,
    input logic                      feedback_burst,
    input logic               [15:0] pivot_min,
    input ufloat_t                   resid_bound,
          zm_stream_if.sink          feedback_req,
          zm_stream_if.sink          firstpass_req,
          zm_stream_if.sink          downlink_req,
          zm_stream_if.source        ul_result,
          zm_stream_if.source        dl_result
);

  localparam int unsigned NumClient = 3;
  localparam int unsigned Cooldown = NUM_LAYER;
  localparam int unsigned NeumannCooldown = 3 * NUM_LAYER;
  localparam int unsigned NeumannMatrices = CREDITS / 2;
  localparam int unsigned IssueDelay = 2 * NUM_LAYER - NeumannIssueLatency - 1;
  localparam int unsigned CreditWidth = $clog2(CREDITS + 1);
  localparam int unsigned Ul = 0;
  localparam int unsigned Dl = 1;
  localparam int unsigned CoolWidth = $clog2(NeumannCooldown + 1);
  localparam int unsigned RowDepth = CREDITS * NUM_LAYER;
  localparam int unsigned GuardBits = GuardShift;
  localparam int unsigned IndexWidth = $clog2(NUM_LAYER);
  localparam int unsigned Levels = $clog2(NUM_LAYER);
  localparam int unsigned Engines = 2;
  // Cycles from the last beat of a request to the start of its inverse
  // product and of its residual. The checker asserts both.
  localparam int unsigned InverseLead = 22 * NUM_LAYER + 31;
  localparam int unsigned ResidualLead = InverseLead + NUM_LAYER + Levels + 8;
  localparam int unsigned SeriesLead = ResidualLead + 2 * NUM_LAYER;
  localparam int unsigned AheadDepth = SeriesLead;

  typedef logic signed [NUM_LAYER-1:0][7:0] layer_exp_t;
  typedef logic signed [NUM_LAYER-1:0][5:0] layer_norm_t;

  typedef struct packed {
    inv_tag_t   tag;
    logic       neumann;
    layer_exp_t shift;
  } meta_t;

  // Kind of a result in the output queue and the residual
  typedef struct packed {
    logic neumann;
    logic series;
  } kind_t;

  typedef struct packed {
    inv_tag_t                 tag;
    logic [LayerCntWidth-1:0] singular;
    logic signed [7:0]        exp;
    logic [LayerCntWidth-1:0] layers;
    layer_norm_t              norm;
    logic                     series;
  } resid_info_t;

  typedef struct packed {
    logic [LayerCntWidth-1:0] singular;
    logic                     ill_conditioned;
    ufloat_t                  residual;
  } exact_flags_t;

  typedef struct packed {
    inv_tag_t     tag;
    logic         neumann;
    logic         fallback;
    exact_flags_t exact;
    ufloat_t      series_residual;
  } flags_t;

  typedef struct packed {
    logic [LayerWidth-1:0]   row;
    logic signed [7:0]       row_exp;
    ufloat_t                 diag;
    cplx16_t [NUM_LAYER-1:0] x_row;
  } out_row_t;

  // ==========================================================================
  // Request arbitration and admission
  // ==========================================================================
  logic     [  NumClient-1:0] client_valid;
  logic     [  NumClient-1:0] client_ready;
  inv_req_t                   client_data       [NumClient];
  logic     [  NumClient-1:0] request;
  logic     [  NumClient-1:0] offer;
  logic     [  NumClient-1:0] grant;
  logic     [  NumClient-1:0] select;
  logic                       advance;
  logic                       in_request_q;
  logic     [  NumClient-1:0] locked_q;
  logic     [ LayerWidth-1:0] beat_q;
  logic     [  CoolWidth-1:0] cool_q;
  logic     [CreditWidth-1:0] in_flight_q       [        2];
  logic     [            1:0] result_done;
  logic                       can_start;
  logic                       beat_valid;
  logic                       beat_last;
  logic                       parity_q;
  inv_req_t                   beat_req;
  inv_tag_t                   request_tag_q;
  logic                       request_neumann_q;
  logic                       granted_downlink;
  logic     [CreditWidth-1:0] credit_need;
  logic                       neumann_busy;
  logic                       neumann_start;
  logic     [FactorWidth-1:0] beat_factors;

  assign client_valid = {downlink_req.valid, firstpass_req.valid, feedback_req.valid};
  assign client_data[0] = feedback_req.data;
  assign client_data[1] = firstpass_req.data;
  assign client_data[2] = downlink_req.data;

  assign feedback_req.ready = client_ready[0];
  assign firstpass_req.ready = client_ready[1];
  assign downlink_req.ready = client_ready[2];

  // A request is offered only when it can start: its direction holds the
  // credits of its results, and a Neumann request finds the Neumann unit free
  for (genvar c = 0; c < NumClient; c++) begin : g_offer
    localparam int unsigned Direction = (c == NumClient - 1) ? Dl : Ul;

    logic                 neumann;
    logic [CreditWidth:0] need;
    logic [CreditWidth:0] held;
    logic [CreditWidth:0] limit;

    assign neumann = client_data[c].inv_mode == INV_NEUMANN;
    assign need = neumann ? (CreditWidth + 1)'(2) : (CreditWidth + 1)'(1);
    assign held = (CreditWidth + 1)'(in_flight_q[Direction]);
    assign limit = (c == NumClient - 1) ? (CreditWidth + 1)'(DL_CREDITS)
                                        : (CreditWidth + 1)'(CREDITS);
    assign offer[c] = client_valid[c] && (held + need <= limit) && !(neumann && neumann_busy);
  end

  assign granted_downlink = grant[NumClient-1];
  assign credit_need = (beat_req.inv_mode == INV_NEUMANN) ? CreditWidth'(2) : CreditWidth'(1);
  assign can_start = rst_n && !in_request_q && (cool_q == '0);
  // The arbiter counts the grants passed over while the downlink request is
  // valid, and grants only offered requests
  assign request = client_valid;
  assign select = in_request_q ? locked_q : (can_start ? grant : '0);

  assign client_ready = rst_n ? select : '0;
  assign beat_valid = |(client_valid & client_ready);
  assign advance = can_start && beat_valid;
  assign beat_last = beat_valid && (beat_q == LayerWidth'(NUM_LAYER - 1));

  always_comb begin
    beat_req = client_data[0];
    for (int c = 1; c < NumClient; c++) begin
      if (select[c]) begin
        beat_req = client_data[c];
      end
    end
    if ((beat_req.num_layers == '0) || (beat_req.num_layers > LayerCntWidth'(NUM_LAYER))) begin
      beat_req.num_layers = (beat_req.num_layers == '0) ? LayerCntWidth'(1)
                                                        : LayerCntWidth'(NUM_LAYER);
    end
  end

  always_comb begin
    beat_factors = beat_req.neumann_factors;
    if (beat_factors == '0) begin
      beat_factors = FactorWidth'(1);
    end else if (beat_factors > FactorWidth'(MaxFactors)) begin
      beat_factors = FactorWidth'(MaxFactors);
    end
  end

  assign neumann_start = advance && (beat_req.inv_mode == INV_NEUMANN);

  zm_inv_arb #(
      .NUM_REQ    (NumClient),
      .SHARE_WIDTH(4)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .offer  (offer),
      .advance(advance),
      .share  (dl_share),
      .suspend(feedback_burst),
      .grant  (grant)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_request_q <= 1'b0;
      locked_q     <= '0;
      beat_q       <= '0;
      cool_q       <= '0;
      parity_q     <= 1'b0;
    end else begin
      if (advance) begin
        locked_q <= grant;
        parity_q <= !parity_q;
      end
      if (beat_last) begin
        in_request_q <= 1'b0;
        beat_q       <= '0;
        cool_q       <= request_neumann_q ? CoolWidth'(NeumannCooldown) : CoolWidth'(Cooldown);
      end else begin
        if (beat_valid) begin
          in_request_q <= 1'b1;
          beat_q       <= beat_q + 1'b1;
        end
        if (cool_q != '0) begin
          cool_q <= cool_q - 1'b1;
        end
      end
    end
  end

  // A Neumann request holds two places in its direction's queue, one for each
  // of its results
  for (genvar d = 0; d < 2; d++) begin : g_credit
    logic taken;

    assign taken = advance && (granted_downlink == (d == Dl));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_flight_q[d] <= '0;
      end else begin
        in_flight_q[d] <= in_flight_q[d] + (taken ? credit_need : '0)
                        - CreditWidth'(result_done[d]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_neumann_q <= 1'b0;
    end else if (advance) begin
      request_neumann_q <= (beat_req.inv_mode == INV_NEUMANN);
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      request_tag_q <= beat_req.tag;
    end
  end

  // ==========================================================================
  // Engine slots
  // ==========================================================================
  // A Neumann product taken in cycle t runs from t + NUM_LAYER + 1 to
  // t + 2 NUM_LAYER + 1, so it needs an engine on which no exact run starts
  // from t + 2 to t + 2 NUM_LAYER. Exact runs follow the last request beat at
  // fixed delays and are forecast from it.
  logic [AheadDepth:1] ahead_q;
  logic [AheadDepth:1] ahead_neumann_q;
  logic [ Engines-1:0] engine_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_q         <= '0;
      ahead_neumann_q <= '0;
    end else begin
      ahead_q         <= {ahead_q[AheadDepth-1:1], beat_last};
      ahead_neumann_q <= {ahead_neumann_q[AheadDepth-1:1], beat_last && request_neumann_q};
    end
  end

  // The residual of a Neumann result runs 2 NUM_LAYER cycles after that of
  // its exact result
  assign engine_free[0] = (ahead_q[InverseLead-2:InverseLead-2*NUM_LAYER] == '0);
  assign engine_free[1] = (ahead_q[ResidualLead-2:ResidualLead-2*NUM_LAYER] == '0)
                        && (ahead_neumann_q[SeriesLead-2:SeriesLead-2*NUM_LAYER] == '0);

  // ==========================================================================
  // Forming
  // ==========================================================================
  logic                           form_param_valid;
  layer_exp_t                     form_param_shift;
  logic                           form_valid;
  logic       [   LayerWidth-1:0] form_row;
  logic                           form_parity;
  logic       [LayerCntWidth-1:0] form_layers;
  slot_t      [    NUM_LAYER-1:0] form_slot;

  zm_inv_form #(
      .NUM_LAYER(NUM_LAYER)
  ) u_form (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (beat_valid),
      .in_row     (beat_q),
      .in_parity  (advance ? !parity_q : parity_q),
      .in_layers  (beat_req.num_layers),
      .in_gram_exp(beat_req.gram_exp),
      .in_load    (beat_req.diag_load),
      .in_scale   (beat_req.layer_scale),
      .in_gram    (beat_req.gram_row[NUM_LAYER-1:0]),
      .param_valid(form_param_valid),
      .param_shift(form_param_shift),
      .out_valid  (form_valid),
      .out_row    (form_row),
      .out_parity (form_parity),
      .out_layers (form_layers),
      .out_slot   (form_slot)
  );

  // Tag and layer shifts per matrix
  meta_t meta_in;
  meta_t meta_out;
  logic  meta_in_ready;
  logic  meta_out_valid;
  logic  meta_pop;

  assign meta_in = '{tag: request_tag_q, neumann: request_neumann_q, shift: form_param_shift};

  zm_fifo #(
      .WIDTH($bits(meta_t)),
      .DEPTH(CREDITS)
  ) u_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (form_param_valid),
      .in_ready (meta_in_ready),
      .in_data  (meta_in),
      .out_valid(meta_out_valid),
      .out_ready(meta_pop),
      .out_data (meta_out),
      .count    ()
  );

  // M' rows kept for the residual, Q2.14
  cplx16_t [NUM_LAYER-1:0] formed_row;
  cplx16_t [NUM_LAYER-1:0] kept_row;
  cplx16_t [NUM_LAYER-1:0] kept_lower;
  logic    [NUM_LAYER-1:0] formed_carry;
  logic    [NUM_LAYER-1:0] kept_carry;
  logic                    kept_in_ready;
  logic                    kept_valid;
  logic                    kept_pop;

  // Lower entries are rounded from the conjugate, which at a rounding tie is one
  // above the negated upper entry. The carry bit of each lane keeps that difference.
  always_comb begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      logic signed [15:0] conj_im;
      formed_row[q].re = round_sat16(scale_step(wide_t'(form_slot[q].re), -shift_t'(2)));
      formed_row[q].im = round_sat16(scale_step(wide_t'(form_slot[q].im), -shift_t'(2)));
      conj_im          = round_sat16(scale_step(-wide_t'(form_slot[q].im), -shift_t'(2)));
      formed_carry[q]  = (conj_im != -formed_row[q].im);
    end
  end

  zm_fifo #(
      .WIDTH(NUM_LAYER * (CplxWidth + 1)),
      .DEPTH(RowDepth)
  ) u_kept_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (form_valid),
      .in_ready (kept_in_ready),
      .in_data  ({formed_carry, formed_row}),
      .out_valid(kept_valid),
      .out_ready(kept_pop),
      .out_data ({kept_carry, kept_row}),
      .count    ()
  );

  always_comb begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      kept_lower[q].re = kept_row[q].re;
      kept_lower[q].im = -kept_row[q].im + 16'(kept_carry[q]);
    end
  end

  // ==========================================================================
  // Neumann series
  // ==========================================================================
  logic                                           series_valid;
  cplx16_t       [ NUM_LAYER-1:0]                 series_data;
  logic                                           series_scale_valid;
  logic          [ NUM_LAYER-1:0][          15:0] series_scale_mant;
  logic          [ NUM_LAYER-1:0][           3:0] series_scale_gap;
  logic                                           series_scale_single;
  logic signed   [           7:0]                 series_scale_exp;
  logic                                           series_waiting;
  logic                                           series_issue;
  logic                                           issue_valid;
  logic          [LayerWidth-1:0]                 issue_row;
  slot_t         [ NUM_LAYER-1:0]                 issue_data;
  logic signed   [           7:0]                 issue_exp;

  // Series operand loads and results of the two engines, the inverse
  // product first and the residual second
  logic          [   Engines-1:0]                 load_write;
  logic          [   Engines-1:0][LayerWidth-1:0] load_row;
  cplx16_t       [   Engines-1:0][ NUM_LAYER-1:0] load_a;
  cplx16_t       [   Engines-1:0][ NUM_LAYER-1:0] load_lower;
  cplx16_t       [   Engines-1:0][ NUM_LAYER-1:0] load_b;
  logic          [   Engines-1:0]                 series_start;
  product_kind_t [   Engines-1:0]                 series_kind;
  logic          [   Engines-1:0]                 engine_valid;
  logic          [   Engines-1:0][LayerWidth-1:0] engine_row;
  logic          [   Engines-1:0]                 engine_series;
  product_kind_t [   Engines-1:0]                 engine_kind;
  slot_t         [   Engines-1:0][ NUM_LAYER-1:0] engine_data;
  logic          [   Engines-1:0]                 series_valid_rows;

  for (genvar e = 0; e < Engines; e++) begin : g_series_rows
    assign series_valid_rows[e] = engine_valid[e] && engine_series[e];
  end

  zm_inv_neumann #(
      .NUM_LAYER(NUM_LAYER),
      .ENGINES  (Engines)
  ) u_neumann (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (neumann_start),
      .start_factors(beat_factors),
      .start_layers (beat_req.num_layers),
      .start_parity (!parity_q),
      .in_valid     (form_valid),
      .in_row       (form_row),
      .in_parity    (form_parity),
      .in_data      (formed_row),
      .busy         (neumann_busy),
      .engine_free  (engine_free),
      .load_write   (load_write),
      .load_row     (load_row),
      .load_a       (load_a),
      .load_lower   (load_lower),
      .load_b       (load_b),
      .engine_start (series_start),
      .engine_kind  (series_kind),
      .result_valid (series_valid_rows),
      .result_row   (engine_row),
      .result_kind  (engine_kind),
      .result_data  (engine_data),
      .out_valid    (series_valid),
      .out_data     (series_data),
      .scale_valid  (series_scale_valid),
      .scale_mant   (series_scale_mant),
      .scale_gap    (series_scale_gap),
      .scale_single (series_scale_single),
      .scale_exp    (series_scale_exp)
  );

  zm_inv_nscale #(
      .NUM_LAYER(NUM_LAYER),
      .MATRICES (NeumannMatrices)
  ) u_nscale (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (series_valid),
      .in_data     (series_data),
      .in_ready    (),
      .scale_valid (series_scale_valid),
      .scale_mant  (series_scale_mant),
      .scale_gap   (series_scale_gap),
      .scale_single(series_scale_single),
      .scale_exp   (series_scale_exp),
      .scale_ready (),
      .waiting     (series_waiting),
      .issue       (series_issue),
      .out_valid   (issue_valid),
      .out_row     (issue_row),
      .out_data    (issue_data),
      .out_exp     (issue_exp)
  );

  // ==========================================================================
  // LDL^H array
  // ==========================================================================
  logic                      array_valid   [NUM_LAYER+1];
  logic  [   LayerWidth-1:0] array_row     [NUM_LAYER+1];
  logic                      array_parity  [NUM_LAYER+1];
  logic                      array_singular[NUM_LAYER+1];
  logic  [LayerCntWidth-1:0] array_layers  [NUM_LAYER+1];
  slot_t [    NUM_LAYER-1:0] array_slot    [NUM_LAYER+1];

  assign array_valid[0]    = form_valid;
  assign array_row[0]      = form_row;
  assign array_parity[0]   = form_parity;
  assign array_singular[0] = 1'b0;
  assign array_layers[0]   = form_layers;
  assign array_slot[0]     = form_slot;

  for (genvar k = 0; k < NUM_LAYER; k++) begin : g_stage
    zm_inv_ldl_stage #(
        .NUM_LAYER(NUM_LAYER),
        .STAGE    (k)
    ) u_stage (
        .clk         (clk),
        .rst_n       (rst_n),
        .pivot_min   (pivot_min),
        .in_valid    (array_valid[k]),
        .in_row      (array_row[k]),
        .in_parity   (array_parity[k]),
        .in_singular (array_singular[k]),
        .in_layers   (array_layers[k]),
        .in_slot     (array_slot[k]),
        .out_valid   (array_valid[k+1]),
        .out_row     (array_row[k+1]),
        .out_parity  (array_parity[k+1]),
        .out_singular(array_singular[k+1]),
        .out_layers  (array_layers[k+1]),
        .out_slot    (array_slot[k+1])
    );
  end

  // ==========================================================================
  // Y rows and X = Y^H Y
  // ==========================================================================
  logic                            y_valid;
  logic        [   LayerWidth-1:0] y_row;
  logic                            y_singular;
  logic        [LayerCntWidth-1:0] y_layers;
  logic signed [              7:0] y_exp;
  cplx16_t     [    NUM_LAYER-1:0] y_data;

  zm_inv_yscale #(
      .NUM_LAYER(NUM_LAYER)
  ) u_yscale (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (array_valid[NUM_LAYER]),
      .in_row      (array_row[NUM_LAYER]),
      .in_singular (array_singular[NUM_LAYER]),
      .in_layers   (array_layers[NUM_LAYER]),
      .in_slot     (array_slot[NUM_LAYER]),
      .out_valid   (y_valid),
      .out_row     (y_row),
      .out_singular(y_singular),
      .out_layers  (y_layers),
      .out_exp     (y_exp),
      .out_y       (y_data)
  );

  logic signed [              7:0]      y_exp_q          [NUM_LAYER];
  logic        [LayerCntWidth-1:0]      y_layers_q;
  logic        [LayerCntWidth-1:0]      singular_count_q;
  logic                                 x_start;
  logic                                 x_start_q;
  logic signed [              7:0]      y_exp_max;
  logic        [    NUM_LAYER-1:0][5:0] x_shift;
  logic signed [              7:0]      x_exp_q;
  logic        [LayerCntWidth-1:0]      x_layers_q;
  logic        [LayerCntWidth-1:0]      x_singular_q;

  assign x_start = y_valid && (y_row == LayerWidth'(NUM_LAYER - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_start_q <= 1'b0;
    end else begin
      x_start_q <= x_start;
    end
  end

  always_ff @(posedge clk) begin
    if (y_valid) begin
      y_exp_q[y_row[IndexWidth-1:0]] <= y_exp;
      y_layers_q                     <= y_layers;
      if (y_row == '0) begin
        singular_count_q <= LayerCntWidth'(y_singular);
      end else begin
        singular_count_q <= singular_count_q + LayerCntWidth'(y_singular);
      end
    end
  end

  // Terms of layers with a small Y row are aligned to the largest active one
  layer_exp_t y_exp_active;

  for (genvar k = 0; k < NUM_LAYER; k++) begin : g_y_exp_active
    assign y_exp_active[k] = (LayerCntWidth'(k) < y_layers_q) ? y_exp_q[k] : -8'sd128;
  end

  zm_max_tree #(
      .COUNT (NUM_LAYER),
      .WIDTH (8),
      .SIGNED(1'b1)
  ) u_y_exp_max (
      .values (y_exp_active),
      .maximum(y_exp_max)
  );

  always_comb begin
    for (int k = 0; k < NUM_LAYER; k++) begin
      logic signed [9:0] gap;
      gap = (LayerCntWidth'(k) < y_layers_q) ? 10'(y_exp_max) - 10'(y_exp_q[k]) : '0;
      if (gap > 10'sd29) begin
        x_shift[k] = 6'd63;
      end else begin
        x_shift[k] = 6'(GuardBits) + 6'(gap <<< 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (x_start_q) begin
      x_exp_q      <= y_exp_max;
      x_layers_q   <= y_layers_q;
      x_singular_q <= singular_count_q;
    end
  end

  logic                   x_valid;
  logic  [LayerWidth-1:0] x_row;
  slot_t [ NUM_LAYER-1:0] x_data;

  zm_inv_product #(
      .NUM_LAYER (NUM_LAYER),
      .A_MODE    (1),
      .B_MODE    (0),
      .DESCENDING(1'b1)
  ) u_inverse (
      .clk           (clk),
      .rst_n         (rst_n),
      .a_write       (y_valid),
      .a_row         (y_row),
      .a_data        (y_data),
      .a_lower       ('0),
      .b_write       (y_valid),
      .b_row         (y_row),
      .b_data        (y_data),
      .series_write  (load_write[0]),
      .series_row    (load_row[0]),
      .series_a      (load_a[0]),
      .series_a_lower(load_lower[0]),
      .series_b      (load_b[0]),
      .start         (x_start || series_start[0]),
      .start_shift   (x_shift),
      .start_series  (series_start[0]),
      .start_kind    (series_kind[0]),
      .busy          (),
      .out_valid     (engine_valid[0]),
      .out_row       (engine_row[0]),
      .out_series    (engine_series[0]),
      .out_kind      (engine_kind[0]),
      .out_data      (engine_data[0])
  );

  assign x_valid = engine_valid[0] && !engine_series[0];
  assign x_row   = engine_row[0];
  assign x_data  = engine_data[0];

  // ==========================================================================
  // Neumann result issue
  // ==========================================================================
  // The Neumann result follows the exact rows of its request by 2 NUM_LAYER
  // cycles, the spacing that the residual engine needs between two results
  localparam int unsigned TimerWidth = $clog2(IssueDelay + 1);

  logic                  exact_first;
  logic                  issue_pending_q;
  logic [TimerWidth-1:0] issue_timer_q;

  assign exact_first  = x_valid && (x_row == LayerWidth'(NUM_LAYER - 1));
  assign series_issue = issue_pending_q && (issue_timer_q == '0) && series_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_pending_q <= 1'b0;
      issue_timer_q   <= '0;
    end else begin
      if (exact_first && meta_out.neumann) begin
        issue_pending_q <= 1'b1;
        issue_timer_q   <= TimerWidth'(IssueDelay);
      end else begin
        if (series_issue) begin
          issue_pending_q <= 1'b0;
        end
        if (issue_timer_q != '0) begin
          issue_timer_q <= issue_timer_q - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Output format
  // ==========================================================================
  logic                            format_valid;
  logic        [   LayerWidth-1:0] format_row;
  slot_t       [    NUM_LAYER-1:0] format_data;
  logic signed [              7:0] format_exp;
  kind_t                           fmt_kind_q;
  logic                            fmt_first;
  logic                            fmt_valid;
  logic        [   LayerWidth-1:0] fmt_row;
  cplx16_t     [    NUM_LAYER-1:0] fmt_x;
  logic signed [              7:0] fmt_exp;
  ufloat_t                         fmt_diag;
  logic signed [              5:0] fmt_norm;
  layer_norm_t                     fmt_norm_all;
  inv_tag_t                        fmt_tag_q;
  logic        [LayerCntWidth-1:0] fmt_singular_q;
  logic signed [              7:0] fmt_exp_q;
  logic        [LayerCntWidth-1:0] fmt_layers_q;

  assign format_valid = x_valid || issue_valid;
  assign format_row   = issue_valid ? issue_row : x_row;
  assign format_data  = issue_valid ? issue_data : x_data;
  assign format_exp   = issue_valid ? issue_exp : x_exp_q;

  zm_inv_xformat #(
      .NUM_LAYER(NUM_LAYER)
  ) u_xformat (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (format_valid),
      .in_row       (format_row),
      .in_data      (format_data),
      .matrix_exp   (format_exp),
      .matrix_layers(x_layers_q),
      .matrix_shift (meta_out.shift),
      .first        (fmt_first),
      .out_valid    (fmt_valid),
      .out_row      (fmt_row),
      .out_x        (fmt_x),
      .out_exp      (fmt_exp),
      .out_diag     (fmt_diag),
      .out_norm     (fmt_norm),
      .out_norm_all (fmt_norm_all)
  );

  // The shifts of a Neumann request stay at the head for its second result
  assign meta_pop = fmt_first && (issue_valid || !meta_out.neumann);

  always_ff @(posedge clk) begin
    if (fmt_first) begin
      fmt_tag_q      <= meta_out.tag;
      fmt_singular_q <= x_singular_q;
      fmt_exp_q      <= format_exp;
      fmt_layers_q   <= x_layers_q;
      fmt_kind_q     <= '{neumann: meta_out.neumann, series: issue_valid};
    end
  end

  // Direction of the formatted rows, taken with the matrix values at the
  // first row and carried along the three format stages
  logic       row_downlink_hold_q;
  logic       row_downlink_in;
  logic [2:0] row_downlink_q;

  assign row_downlink_in = fmt_first ? (meta_out.tag.client == CLIENT_DOWNLINK)
                                     : row_downlink_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_downlink_hold_q <= 1'b0;
      row_downlink_q      <= '0;
    end else begin
      row_downlink_hold_q <= row_downlink_in;
      row_downlink_q      <= {row_downlink_q[1:0], row_downlink_in};
    end
  end

  out_row_t out_in;

  assign out_in = '{row: fmt_row, row_exp: fmt_exp, diag: fmt_diag, x_row: fmt_x};

  // ==========================================================================
  // Residual R = I - M' X'
  // ==========================================================================
  logic                              fmt_last;
  logic        [LayerWidth-1:0]      kept_row_q;
  logic signed [           5:0]      norm_q      [NUM_LAYER];
  logic        [ NUM_LAYER-1:0][5:0] resid_shift;
  logic signed [           5:0]      norm_max;

  // The residual engine keeps M' from the exact result for the Neumann one
  assign fmt_last = fmt_valid && (fmt_row == '0);
  assign kept_pop = fmt_valid && !fmt_kind_q.series;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_row_q <= '0;
    end else begin
      if (kept_pop) begin
        kept_row_q <= (kept_row_q == LayerWidth'(NUM_LAYER - 1)) ? '0 : kept_row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fmt_valid) begin
      norm_q[fmt_row[IndexWidth-1:0]] <= fmt_norm;
    end
  end

  layer_norm_t norm_active;

  for (genvar k = 0; k < NUM_LAYER; k++) begin : g_norm_active
    assign norm_active[k] = (LayerCntWidth'(k) < fmt_layers_q) ? norm_q[k] : -6'sd32;
  end

  zm_max_tree #(
      .COUNT (NUM_LAYER),
      .WIDTH (6),
      .SIGNED(1'b1)
  ) u_norm_max (
      .values (norm_active),
      .maximum(norm_max)
  );

  always_comb begin
    for (int k = 0; k < NUM_LAYER; k++) begin
      resid_shift[k] = 6'(GuardBits);
      if (LayerCntWidth'(k) < fmt_layers_q) begin
        resid_shift[k] = 6'(GuardBits) + 6'(norm_max - norm_q[k]);
      end
    end
  end

  logic                   resid_valid;
  logic  [LayerWidth-1:0] resid_row;
  slot_t [ NUM_LAYER-1:0] resid_data;

  zm_inv_product #(
      .NUM_LAYER (NUM_LAYER),
      .A_MODE    (2),
      .B_MODE    (2),
      .DESCENDING(1'b0)
  ) u_residual (
      .clk           (clk),
      .rst_n         (rst_n),
      .a_write       (kept_pop),
      .a_row         (kept_row_q),
      .a_data        (kept_row),
      .a_lower       (kept_lower),
      .b_write       (fmt_valid),
      .b_row         (fmt_row),
      .b_data        (fmt_x),
      .series_write  (load_write[1]),
      .series_row    (load_row[1]),
      .series_a      (load_a[1]),
      .series_a_lower(load_lower[1]),
      .series_b      (load_b[1]),
      .start         (fmt_last || series_start[1]),
      .start_shift   (resid_shift),
      .start_series  (series_start[1]),
      .start_kind    (series_kind[1]),
      .busy          (),
      .out_valid     (engine_valid[1]),
      .out_row       (engine_row[1]),
      .out_series    (engine_series[1]),
      .out_kind      (engine_kind[1]),
      .out_data      (engine_data[1])
  );

  assign resid_valid = engine_valid[1] && !engine_series[1];
  assign resid_row   = engine_row[1];
  assign resid_data  = engine_data[1];

  // Matrix values for the residual tail
  resid_info_t info_in;
  resid_info_t info_out;
  logic        info_in_ready;
  logic        info_out_valid;
  logic        resid_first;

  assign info_in = '{
          tag: fmt_tag_q,
          singular: fmt_singular_q,
          exp: fmt_exp_q,
          layers: fmt_layers_q,
          norm: fmt_norm_all,
          series: fmt_kind_q.series
      };

  zm_fifo #(
      .WIDTH($bits(resid_info_t)),
      .DEPTH(4)
  ) u_info_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fmt_last),
      .in_ready (info_in_ready),
      .in_data  (info_in),
      .out_valid(info_out_valid),
      .out_ready(resid_first),
      .out_data (info_out),
      .count    ()
  );

  logic                         resid_done;
  inv_tag_t                     resid_tag;
  logic     [LayerCntWidth-1:0] resid_singular;
  logic                         resid_ill;
  ufloat_t                      resid_value;

  zm_inv_resid #(
      .NUM_LAYER(NUM_LAYER)
  ) u_resid (
      .clk            (clk),
      .rst_n          (rst_n),
      .resid_bound    (resid_bound),
      .in_valid       (resid_valid),
      .in_row         (resid_row),
      .in_data        (resid_data),
      .matrix_exp     (info_out.exp),
      .matrix_layers  (info_out.layers),
      .matrix_norm    (info_out.norm),
      .matrix_series  (info_out.series),
      .matrix_tag     (info_out.tag),
      .matrix_singular(info_out.singular),
      .first          (resid_first),
      .done           (resid_done),
      .done_tag       (resid_tag),
      .done_singular  (resid_singular),
      .ill_conditioned(resid_ill),
      .residual       (resid_value)
  );

  // Kind of every result in the residual, in order
  kind_t kind_head;
  logic  kind_in_ready;
  logic  kind_valid;

  zm_fifo #(
      .WIDTH($bits(kind_t)),
      .DEPTH(4)
  ) u_kind_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fmt_last),
      .in_ready (kind_in_ready),
      .in_data  (fmt_kind_q),
      .out_valid(kind_valid),
      .out_ready(resid_done),
      .out_data (kind_head),
      .count    ()
  );

  // ==========================================================================
  // Result choice
  // ==========================================================================
  // The flags of the exact result of a Neumann request wait for the residual
  // of its Neumann result, which decides the result to deliver
  exact_flags_t resid_exact;
  exact_flags_t held_exact_q;
  flags_t       flags_in;
  logic         flags_push;

  assign resid_exact = '{
          singular: resid_singular,
          ill_conditioned: resid_ill,
          residual: resid_value
      };
  assign flags_push = resid_done && !(kind_head.neumann && !kind_head.series);

  always_ff @(posedge clk) begin
    if (resid_done && kind_head.neumann && !kind_head.series) begin
      held_exact_q <= resid_exact;
    end
  end

  always_comb begin
    flags_in                 = '0;
    flags_in.tag             = resid_tag;
    flags_in.neumann         = kind_head.neumann;
    flags_in.exact           = resid_exact;
    flags_in.series_residual = resid_value;
    if (kind_head.neumann) begin
      flags_in.fallback = resid_ill;
      flags_in.exact    = held_exact_q;
    end
  end

  // ==========================================================================
  // Output queues per direction
  // ==========================================================================
  logic     [1:0] out_row_room;
  logic     [1:0] out_flags_room;
  logic     [1:0] head_valid;
  logic     [1:0] head_ready;
  logic     [1:0] head_last;
  out_row_t       head_row       [2];
  flags_t         head_flags     [2];

  zm_inv_outq #(
      .NUM_LAYER  (NUM_LAYER),
      .UL_RESULTS (CREDITS),
      .DL_RESULTS (DL_CREDITS),
      .ROW_WIDTH  ($bits(out_row_t)),
      .FLAGS_WIDTH($bits(flags_t))
  ) u_outq (
      .clk           (clk),
      .rst_n         (rst_n),
      .row_valid     (fmt_valid),
      .row_downlink  (row_downlink_q[2]),
      .row_last      (fmt_row == '0),
      .row_data      (out_in),
      .row_room      (out_row_room),
      .flags_valid   (flags_push),
      .flags_downlink(resid_tag.client == CLIENT_DOWNLINK),
      .flags_neumann (flags_in.neumann),
      .flags_fallback(flags_in.fallback),
      .flags_data    (flags_in),
      .flags_room    (out_flags_room),
      .head_valid    (head_valid),
      .head_ready    (head_ready),
      .head_last     (head_last),
      .head_row      (head_row),
      .head_flags    (head_flags),
      .result_done   (result_done)
  );

  // ==========================================================================
  // Result streams
  // ==========================================================================
  function automatic inv_resp_t result_of(input out_row_t row, input flags_t flags);
    inv_resp_t resp;
    resp                      = '0;
    resp.tag                  = flags.tag;
    resp.row                  = row.row;
    resp.row_exp              = row.row_exp;
    resp.diag                 = row.diag;
    resp.singular_count       = flags.exact.singular;
    resp.ill_conditioned      = flags.exact.ill_conditioned;
    resp.fallback             = flags.fallback;
    resp.residual             = flags.exact.residual;
    resp.x_row[NUM_LAYER-1:0] = row.x_row;
    if (flags.neumann && !flags.fallback) begin
      resp.ill_conditioned = 1'b0;
      resp.residual        = flags.series_residual;
    end
    return resp;
  endfunction

  assign ul_result.valid = head_valid[Ul];
  assign ul_result.last  = head_last[Ul];
  assign ul_result.data  = result_of(head_row[Ul], head_flags[Ul]);
  assign dl_result.valid = head_valid[Dl];
  assign dl_result.last  = head_last[Dl];
  assign dl_result.data  = result_of(head_row[Dl], head_flags[Dl]);
  assign head_ready      = {dl_result.ready, ul_result.ready};

endmodule
