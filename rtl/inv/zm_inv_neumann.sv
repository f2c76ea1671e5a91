// ============================================================================
// zm_inv_neumann.sv : truncated Neumann series in product form
// ============================================================================

module zm_inv_neumann
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16,
    parameter int unsigned ENGINES   = 2
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              start,
    input  logic          [  FactorWidth-1:0]                 start_factors,
    input  logic          [LayerCntWidth-1:0]                 start_layers,
    input  logic                                              start_parity,
    input  logic                                              in_valid,
    input  logic          [   LayerWidth-1:0]                 in_row,
    input  logic                                              in_parity,
    input  cplx16_t       [    NUM_LAYER-1:0]                 in_data,
    output logic                                              busy,
    input  logic          [      ENGINES-1:0]                 engine_free,
    output logic          [      ENGINES-1:0]                 load_write,
    output logic          [      ENGINES-1:0][LayerWidth-1:0] load_row,
    output cplx16_t       [      ENGINES-1:0][ NUM_LAYER-1:0] load_a,
    output cplx16_t       [      ENGINES-1:0][ NUM_LAYER-1:0] load_lower,
    output cplx16_t       [      ENGINES-1:0][ NUM_LAYER-1:0] load_b,
    output logic          [      ENGINES-1:0]                 engine_start,
    output product_kind_t [      ENGINES-1:0]                 engine_kind,
    input  logic          [      ENGINES-1:0]                 result_valid,
    input  logic          [      ENGINES-1:0][LayerWidth-1:0] result_row,
    input  product_kind_t [      ENGINES-1:0]                 result_kind,
    input  slot_t         [      ENGINES-1:0][ NUM_LAYER-1:0] result_data,
    output logic                                              out_valid,
    output cplx16_t       [    NUM_LAYER-1:0]                 out_data,
    output logic                                              scale_valid,
    output logic          [    NUM_LAYER-1:0][          15:0] scale_mant,
    output logic          [    NUM_LAYER-1:0][           3:0] scale_gap,
    output logic                                              scale_single,
    output logic signed   [              7:0]                 scale_exp
);

  localparam int unsigned IndexWidth = $clog2(NUM_LAYER);
  localparam int unsigned Levels = $clog2(NUM_LAYER);
  localparam int unsigned RowBits = NUM_LAYER * CplxWidth;
  localparam int unsigned EngineLatency = 6 + Levels;
  localparam int unsigned FormWrite = 6;
  localparam int unsigned CycleWidth = 7;
  // A product reads a row of its producer one cycle after the write, so its
  // load starts this many cycles after the load of the producer
  localparam int unsigned ChainGap = NUM_LAYER + EngineLatency + 2;
  localparam int unsigned AgeWidth = $clog2(ChainGap + 1);
  localparam logic signed [15:0] One = 16'sh4000;

  typedef enum logic [1:0] {
    IDLE,
    INGEST,
    FORM,
    PRODUCT
  } state_e;

  typedef cplx16_t [NUM_LAYER-1:0] row_t;
  typedef logic signed [WideWidth-1:0] prod_t;
  typedef logic signed [WideWidth:0] half_t;

  function automatic row_t conj_row(row_t value);
    for (int q = 0; q < NUM_LAYER; q++) begin
      conj_row[q].re = value[q].re;
      conj_row[q].im = -value[q].im;
    end
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  state_e                     state_q;
  logic   [  FactorWidth-1:0] factors_q;
  logic   [LayerCntWidth-1:0] layers_q;
  logic                       parity_q;
  logic   [LayerCntWidth-1:0] rows_in_q;
  logic   [LayerCntWidth-1:0] scales_in_q;
  logic   [   CycleWidth-1:0] cycle_q;
  logic   [              2:0] step_q;
  logic   [              2:0] last_step;
  logic                       take;
  logic                       form_done;
  logic                       issue;
  logic                       all_issued_q;
  logic                       finish;
  logic                       scale_out_valid;

  assign busy = (state_q != IDLE);
  // Rows of the request before may still leave the forming stage after the
  // start, so rows are matched by the parity of their request
  assign take = in_valid && (in_parity == parity_q) && (state_q == INGEST)
              && (rows_in_q != LayerCntWidth'(NUM_LAYER));
  assign last_step = 3'((factors_q - 1'b1) << 1) - 3'd1;
  assign form_done = (state_q == FORM) && (cycle_q == CycleWidth'(NUM_LAYER - 1 + FormWrite));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= IDLE;
      factors_q    <= FactorWidth'(1);
      layers_q     <= LayerCntWidth'(1);
      parity_q     <= 1'b0;
      rows_in_q    <= '0;
      scales_in_q  <= '0;
      cycle_q      <= '0;
      step_q       <= '0;
      all_issued_q <= 1'b0;
    end else begin
      unique case (state_q)
        IDLE: begin
          if (start) begin
            state_q     <= INGEST;
            factors_q   <= start_factors;
            layers_q    <= start_layers;
            parity_q    <= start_parity;
            rows_in_q   <= '0;
            scales_in_q <= '0;
          end
        end
        INGEST: begin
          if (take) begin
            rows_in_q <= rows_in_q + 1'b1;
          end
          if (scale_out_valid) begin
            scales_in_q <= scales_in_q + 1'b1;
          end
          if (scales_in_q == LayerCntWidth'(NUM_LAYER)) begin
            state_q <= FORM;
            cycle_q <= '0;
          end
        end
        FORM: begin
          cycle_q <= cycle_q + 1'b1;
          if (form_done) begin
            state_q      <= (factors_q == FactorWidth'(1)) ? IDLE : PRODUCT;
            step_q       <= '0;
            all_issued_q <= 1'b0;
          end
        end
        PRODUCT: begin
          if (issue) begin
            step_q       <= step_q + 1'b1;
            all_issued_q <= (step_q == last_step);
          end
          if (finish) begin
            state_q <= IDLE;
          end
        end
        default: state_q <= IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Diagonal scales h_p = rsqrt(m_pp)
  // ==========================================================================
  logic signed [          15:0]      diag;
  logic        [          31:0]      diag_value;
  logic                              ufl_valid;
  logic        [IndexWidth-1:0]      ufl_row;
  ufloat_t                           ufl_value;
  logic        [IndexWidth-1:0]      scale_out_row;
  ufloat_t                           scale_out_value;
  logic        [          15:0]      mant_q          [NUM_LAYER];
  logic signed [          17:0]      neg_mant_q      [NUM_LAYER];
  logic signed [           7:0]      exp_q           [NUM_LAYER];
  logic signed [ NUM_LAYER-1:0][7:0] exp_active;
  logic signed [           7:0]      exp_max;
  logic        [ NUM_LAYER-1:0][3:0] gap;

  assign diag = in_data[in_row[IndexWidth-1:0]].re;
  assign diag_value = (diag > 16'sd0) ? 32'(diag) : 32'd1;

  zm_inv_ufloat #(
      .FRAC     (14),
      .TAG_WIDTH(IndexWidth)
  ) u_diag_ufloat (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take),
      .in_tag   (in_row[IndexWidth-1:0]),
      .in_value (diag_value),
      .out_valid(ufl_valid),
      .out_tag  (ufl_row),
      .out_value(ufl_value)
  );

  zm_rsqrt #(
      .TAG_WIDTH(IndexWidth)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ufl_valid),
      .in_tag   (ufl_row),
      .in_value (ufl_value),
      .out_valid(scale_out_valid),
      .out_tag  (scale_out_row),
      .out_value(scale_out_value),
      .out_zero ()
  );

  always_ff @(posedge clk) begin
    if (scale_out_valid) begin
      mant_q[scale_out_row]     <= scale_out_value.mant;
      neg_mant_q[scale_out_row] <= -$signed({2'b0, scale_out_value.mant});
      exp_q[scale_out_row]      <= scale_out_value.exp;
    end
  end

  for (genvar q = 0; q < NUM_LAYER; q++) begin : g_exp_active
    assign exp_active[q] = (LayerCntWidth'(q) < layers_q) ? exp_q[q] : -8'sd128;
  end

  zm_max_tree #(
      .COUNT (NUM_LAYER),
      .WIDTH (8),
      .SIGNED(1'b1)
  ) u_exp_max (
      .values (exp_active),
      .maximum(exp_max)
  );

  always_comb begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      logic signed [8:0] difference;
      difference = 9'(exp_max) - 9'(exp_q[q]);
      if (difference < 0) begin
        gap[q] = '0;
      end else if (difference > 9'sd15) begin
        gap[q] = 4'd15;
      end else begin
        gap[q] = difference[3:0];
      end
    end
  end

  // ==========================================================================
  // Matrix stores, one copy per engine
  // ==========================================================================
  // Each engine loads from its own copy, so that the loads of the two engines
  // may overlap. Every write goes to all copies.
  logic                                  s_write;
  logic [IndexWidth-1:0]                 s_write_row;
  row_t                                  s_write_data;
  logic                                  t_write;
  logic [IndexWidth-1:0]                 t_write_row;
  row_t                                  t_write_data;
  logic [   ENGINES-1:0]                 read_en;
  logic [   ENGINES-1:0][IndexWidth-1:0] read_row;
  row_t [   ENGINES-1:0]                 s_read_data;
  row_t [   ENGINES-1:0]                 t_read_data;

  for (genvar e = 0; e < ENGINES; e++) begin : g_store
    zm_ram_1r1w #(
        .DEPTH(NUM_LAYER),
        .WIDTH(RowBits)
    ) u_power_store (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (s_write),
        .wr_addr(s_write_row),
        .wr_data(s_write_data),
        .rd_en  (read_en[e]),
        .rd_addr(read_row[e]),
        .rd_data(s_read_data[e])
    );

    zm_ram_1r1w #(
        .DEPTH(NUM_LAYER),
        .WIDTH(RowBits)
    ) u_factor_store (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (t_write),
        .wr_addr(t_write_row),
        .wr_data(t_write_data),
        .rd_en  (read_en[e]),
        .rd_addr(read_row[e]),
        .rd_data(t_read_data[e])
    );
  end

  // Matrix E reads the first copy before any product
  logic                  form_read;
  logic [IndexWidth-1:0] form_read_row;

  assign form_read     = (state_q == FORM) && (cycle_q < CycleWidth'(NUM_LAYER));
  assign form_read_row = IndexWidth'(NUM_LAYER - 1) - cycle_q[IndexWidth-1:0];

  // ==========================================================================
  // Matrix E, two rounded products per entry
  // ==========================================================================
  logic    [  FormWrite:1]                 form_valid_q;
  logic    [  FormWrite:1][IndexWidth-1:0] form_row_q;
  prod_t   [NUM_LAYER-1:0][           1:0] form_prod2_q;
  half_t   [NUM_LAYER-1:0][           1:0] form_half3_q;
  cplx16_t [NUM_LAYER-1:0]                 form_u4_q;
  prod_t   [NUM_LAYER-1:0][           1:0] form_prod5_q;
  half_t   [NUM_LAYER-1:0][           1:0] form_half6_q;
  row_t                                    form_e;
  row_t                                    form_t;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      form_valid_q <= '0;
    end else begin
      form_valid_q <= {form_valid_q[FormWrite-1:1], form_read};
    end
  end

  always_ff @(posedge clk) begin
    form_row_q[1] <= form_read_row;
    for (int s = 2; s <= FormWrite; s++) begin
      form_row_q[s] <= form_row_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      shift_t lane_shift;
      shift_t row_shift;
      lane_shift = shift_t'(exp_q[q]) - shift_t'(15);
      row_shift  = shift_t'(exp_q[form_row_q[5]]) - shift_t'(15);

      form_prod2_q[q][0] <= s_read_data[0][q].re * $signed({1'b0, mant_q[q]});
      form_prod2_q[q][1] <= s_read_data[0][q].im * $signed({1'b0, mant_q[q]});

      form_half3_q[q][0] <= scale_step(form_prod2_q[q][0], lane_shift);
      form_half3_q[q][1] <= scale_step(form_prod2_q[q][1], lane_shift);

      form_u4_q[q].re <= round_sat16(form_half3_q[q][0]);
      form_u4_q[q].im <= round_sat16(form_half3_q[q][1]);

      form_prod5_q[q][0] <= form_u4_q[q].re * neg_mant_q[form_row_q[4]];
      form_prod5_q[q][1] <= form_u4_q[q].im * neg_mant_q[form_row_q[4]];

      form_half6_q[q][0] <= scale_step(form_prod5_q[q][0], row_shift);
      form_half6_q[q][1] <= scale_step(form_prod5_q[q][1], row_shift);
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      form_e[q] = '0;
      if (IndexWidth'(q) > form_row_q[FormWrite]) begin
        form_e[q].re = round_sat16(form_half6_q[q][0]);
        form_e[q].im = round_sat16(form_half6_q[q][1]);
      end
      form_t[q] = form_e[q];
      if (IndexWidth'(q) == form_row_q[FormWrite]) begin
        form_t[q].re = One;
      end
    end
  end

  // ==========================================================================
  // Product issue
  // ==========================================================================
  // Products issue in the order S_1, T_1, S_2, T_2 and so on. A square needs
  // the square before it, a factor the square just issued, so both wait for
  // the chain gap after the last square.
  localparam int unsigned PhaseWidth = $clog2(2 * NUM_LAYER);
  localparam int unsigned LoadEnd = NUM_LAYER;
  localparam int unsigned StartPhase = NUM_LAYER + 1;
  localparam int unsigned LastPhase = 2 * NUM_LAYER - 1;

  logic          [AgeWidth-1:0]                 square_age_q;
  logic                                         chain_ready;
  logic          [ ENGINES-1:0]                 engine_open;
  logic          [ ENGINES-1:0]                 pick;
  logic          [ ENGINES-1:0][PhaseWidth-1:0] phase_q;
  product_kind_t [ ENGINES-1:0]                 kind_q;
  product_kind_t                                next_kind;

  assign chain_ready = (square_age_q == AgeWidth'(ChainGap));
  assign next_kind   = '{factor: step_q[0], first: (step_q == 3'd1), last: (step_q == last_step)};

  for (genvar e = 0; e < ENGINES; e++) begin : g_open
    assign engine_open[e] = engine_free[e] && (phase_q[e] == '0);
  end

  always_comb begin
    pick = '0;
    for (int e = ENGINES - 1; e >= 0; e--) begin
      if (engine_open[e]) begin
        pick    = '0;
        pick[e] = 1'b1;
      end
    end
    if (!((state_q == PRODUCT) && !all_issued_q && chain_ready)) begin
      pick = '0;
    end
  end

  assign issue = |pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_age_q <= '0;
    end else if (form_done) begin
      square_age_q <= AgeWidth'(ChainGap);
    end else if (issue && !next_kind.factor) begin
      square_age_q <= AgeWidth'(1);
    end else if (!chain_ready) begin
      square_age_q <= square_age_q + 1'b1;
    end
  end

  // ==========================================================================
  // Operand loads
  // ==========================================================================
  // An engine reads the rows of its product from the stores in phases 1 to
  // NUM_LAYER, writes them into its series arrays one cycle later and starts
  // the product in the cycle of the last write. The next product may take
  // the engine 2 NUM_LAYER cycles after this one, when its first write
  // follows the last operand read of this run.
  logic [ENGINES-1:0]                 load_valid_q;
  logic [ENGINES-1:0][IndexWidth-1:0] load_row_q;

  for (genvar e = 0; e < ENGINES; e++) begin : g_load
    logic reading;

    assign reading = (phase_q[e] != '0) && (phase_q[e] <= PhaseWidth'(LoadEnd));
    assign read_en[e] = reading || ((e == 0) && form_read);
    assign read_row[e] = ((e == 0) && form_read) ? form_read_row
                                                 : IndexWidth'(NUM_LAYER - phase_q[e]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        phase_q[e]      <= '0;
        load_valid_q[e] <= 1'b0;
      end else begin
        load_valid_q[e] <= reading;
        if (pick[e]) begin
          phase_q[e] <= PhaseWidth'(1);
        end else if (phase_q[e] == PhaseWidth'(LastPhase)) begin
          phase_q[e] <= '0;
        end else if (phase_q[e] != '0) begin
          phase_q[e] <= phase_q[e] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      load_row_q[e] <= read_row[e];
      if (pick[e]) begin
        kind_q[e] <= next_kind;
      end
    end

    logic signed [16:0] raised;
    row_t               operand_a;
    row_t               operand_b;

    assign raised = 17'(s_read_data[e][load_row_q[e]].re) + 17'(One);

    always_comb begin
      operand_a = kind_q[e].factor ? t_read_data[e] : s_read_data[e];
      operand_b = s_read_data[e];
      if (kind_q[e].factor) begin
        operand_b[load_row_q[e]].re = (raised > 17'sd32767) ? 16'sh7fff : raised[15:0];
      end
    end

    assign load_write[e]   = load_valid_q[e];
    assign load_row[e]     = LayerWidth'(load_row_q[e]);
    assign load_a[e]       = operand_a;
    assign load_lower[e]   = conj_row(operand_a);
    assign load_b[e]       = operand_b;
    assign engine_start[e] = (phase_q[e] == PhaseWidth'(StartPhase));
    assign engine_kind[e]  = kind_q[e];
  end

  // ==========================================================================
  // Product results
  // ==========================================================================
  logic          [ENGINES-1:0]                      half_valid_q;
  logic          [ENGINES-1:0][IndexWidth-1:0]      half_row_q;
  product_kind_t [ENGINES-1:0]                      half_kind_q;
  half_t         [ENGINES-1:0][ NUM_LAYER-1:0][1:0] half_q;
  row_t          [ENGINES-1:0]                      result;

  for (genvar e = 0; e < ENGINES; e++) begin : g_result
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        half_valid_q[e] <= 1'b0;
      end else begin
        half_valid_q[e] <= result_valid[e];
      end
    end

    always_ff @(posedge clk) begin
      shift_t result_shift;
      result_shift = (result_kind[e].factor && result_kind[e].first) ? -shift_t'(12)
                                                                      : -shift_t'(10);
      half_row_q[e]  <= result_row[e][IndexWidth-1:0];
      half_kind_q[e] <= result_kind[e];
      for (int q = 0; q < NUM_LAYER; q++) begin
        half_q[e][q][0] <= scale_step(wide_t'(result_data[e][q].re), result_shift);
        half_q[e][q][1] <= scale_step(wide_t'(result_data[e][q].im), result_shift);
      end
    end

    always_comb begin
      for (int q = 0; q < NUM_LAYER; q++) begin
        result[e][q] = '0;
        if (IndexWidth'(q) >= half_row_q[e]) begin
          result[e][q].re = round_sat16(half_q[e][q][0]);
          result[e][q].im = (IndexWidth'(q) == half_row_q[e]) ? '0 : round_sat16(half_q[e][q][1]);
        end
      end
    end
  end

  // Results by destination, at most one product of each kind in its rows
  logic                  square_valid;
  logic [IndexWidth-1:0] square_row;
  row_t                  square_data;
  logic                  factor_valid;
  logic                  factor_last;
  logic [IndexWidth-1:0] factor_row;
  row_t                  factor_data;

  always_comb begin
    square_valid = 1'b0;
    square_row   = half_row_q[0];
    square_data  = result[0];
    factor_valid = 1'b0;
    factor_last  = 1'b0;
    factor_row   = half_row_q[0];
    factor_data  = result[0];
    for (int e = 0; e < ENGINES; e++) begin
      if (half_valid_q[e] && !half_kind_q[e].factor) begin
        square_valid = 1'b1;
        square_row   = half_row_q[e];
        square_data  = result[e];
      end
      if (half_valid_q[e] && half_kind_q[e].factor) begin
        factor_valid = 1'b1;
        factor_last  = half_kind_q[e].last;
        factor_row   = half_row_q[e];
        factor_data  = result[e];
      end
    end
  end

  assign finish = (state_q == PRODUCT) && factor_valid && factor_last && (factor_row == '0);

  // Store writes
  logic form_write;

  assign form_write = form_valid_q[FormWrite];

  always_comb begin
    s_write      = take;
    s_write_row  = in_row[IndexWidth-1:0];
    s_write_data = in_data;
    if (form_write) begin
      s_write      = 1'b1;
      s_write_row  = form_row_q[FormWrite];
      s_write_data = form_e;
    end else if (square_valid) begin
      s_write      = 1'b1;
      s_write_row  = square_row;
      s_write_data = square_data;
    end
  end

  always_comb begin
    t_write      = 1'b0;
    t_write_row  = form_row_q[FormWrite];
    t_write_data = form_t;
    if (form_write) begin
      t_write = (factors_q != FactorWidth'(1));
    end else if (factor_valid) begin
      t_write      = !factor_last;
      t_write_row  = factor_row;
      t_write_data = factor_data;
    end
  end

  // ==========================================================================
  // Result rows and row scales
  // ==========================================================================
  logic single;

  assign single = (factors_q == FactorWidth'(1));

  always_comb begin
    out_valid = 1'b0;
    out_data  = form_t;
    if (form_write && single) begin
      out_valid = 1'b1;
    end else if (factor_valid && factor_last) begin
      out_valid = 1'b1;
      out_data  = factor_data;
    end
  end

  assign scale_valid  = (form_done && single) || finish;
  assign scale_single = single;
  assign scale_exp    = exp_max + 8'sd1;
  assign scale_gap    = gap;

  for (genvar q = 0; q < NUM_LAYER; q++) begin : g_scale_mant
    assign scale_mant[q] = mant_q[q];
  end

endmodule
