// ============================================================================
// zm_dfe_array.sv : per-RE product X mf with gain and Q4.12 output
// ============================================================================

module zm_dfe_array
  import zm_pkg::*;
  import zm_dfe_pkg::*;
#(
    parameter  int unsigned NUM_LAYER  = 16,
    localparam int unsigned XWordWidth = 32 * NUM_LAYER + 48,
    localparam int unsigned SWordWidth = ScalarWidth * NUM_LAYER,
    localparam int unsigned PairWords  = NUM_LAYER / 2
) (
    input logic clk,
    input logic rst_n,

    input logic                                              issue,
    input logic                                              issue_entry,
    input mf_word_t                                          issue_mf,
    input logic                                              issue_last,
    input logic     [1:0][    PairWords-1:0][XWordWidth-1:0] entry_words,
    input logic     [1:0][   SWordWidth-1:0]                 entry_scalars,
    input logic     [1:0][LayerCntWidth-1:0]                 entry_layers,

    input logic                                        fb_issue,
    input logic                                        fb_plain,
    input cplx16_t [    NUM_LAYER-1:0]                 fb_vector,
    input exp_t                                        fb_exp,
    input logic    [    PairWords-1:0][XWordWidth-1:0] fb_words,
    input logic    [   SWordWidth-1:0]                 fb_scalars,
    input logic    [LayerCntWidth-1:0]                 fb_layers,
    input logic                                        fb_last,

    output logic               sum_valid,
    output logic signed [31:0] sum_re   [NUM_LAYER],
    output logic signed [31:0] sum_im   [NUM_LAYER],
    output logic        [ 4:0] sum_shift[NUM_LAYER],

    output logic                    out_valid,
    output logic                    out_feedback,
    output cplx16_t [NUM_LAYER-1:0] out_sample,
    output ufloat_t [NUM_LAYER-1:0] out_weight,
    output logic                    out_last
);

  localparam int unsigned Levels = $clog2(NUM_LAYER);
  localparam int unsigned Latency = Levels + 8;
  localparam int unsigned SumStage = Levels + 4;

  // Word and lane of x_pq (p <= q) in the pair words
  function automatic int unsigned word_of(int unsigned p);
    word_of = (p < PairWords) ? p : NUM_LAYER - 1 - p;
  endfunction

  function automatic int unsigned lane_of(int unsigned p, int unsigned q);
    if (p < PairWords) lane_of = q;
    else if (q == p) lane_of = NUM_LAYER;
    else lane_of = q - p - 1;
  endfunction

  function automatic int unsigned exp_bit(int unsigned p);
    exp_bit = (p < PairWords) ? 32 * NUM_LAYER + 32 : 32 * NUM_LAYER + 40;
  endfunction

  typedef struct packed {
    logic                      feedback;
    logic                      plain;
    logic                      last;
    exp_t                      mf_exp;
    exp_t                      emax;
    logic [NUM_LAYER-1:0][7:0] exps;
    scalar_t [NUM_LAYER-1:0]   scalars;
  } side_t;

  logic  [Latency-1:0] valid_q;
  side_t               side_q  [Latency];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], issue || fb_issue};
    end
  end

  // --------------------------------------------------------------------------
  // Stage 0: RE and granule operands
  // --------------------------------------------------------------------------
  // A feedback operation brings its own operand words, held here, so the
  // first-pass entries stay where they are
  logic                                        sel0_q;
  logic                                        own0_q;
  logic    [    PairWords-1:0][XWordWidth-1:0] own_words0_q;
  cplx16_t [    NUM_LAYER-1:0]                 mf0_q;
  logic    [    NUM_LAYER-1:0]                 active0_q;
  logic    [LayerCntWidth-1:0]                 layers;
  logic    [LayerCntWidth-1:0]                 fb_count;

  assign layers = (entry_layers[issue_entry] == '0) ? LayerCntWidth'(1) : entry_layers[issue_entry];
  assign fb_count = (fb_layers == '0) ? LayerCntWidth'(1) :
      ((32'(fb_layers) > NUM_LAYER) ? LayerCntWidth'(NUM_LAYER) : fb_layers);

  always_ff @(posedge clk) begin
    if (issue) begin
      sel0_q             <= issue_entry;
      own0_q             <= 1'b0;
      side_q[0].feedback <= 1'b0;
      side_q[0].plain    <= 1'b0;
      side_q[0].last     <= issue_last;
      side_q[0].mf_exp   <= exp_t'(issue_mf.exp);
      side_q[0].emax     <= '0;
      side_q[0].scalars  <= entry_scalars[issue_entry];
      for (int p = 0; p < NUM_LAYER; p++) begin
        side_q[0].exps[p] <= entry_words[issue_entry][word_of(p)][exp_bit(p)+:8];
        active0_q[p]      <= (32'(p) < 32'(layers));
        mf0_q[p]          <= (32'(p) < 32'(layers)) ? issue_mf.layer[p] : '0;
      end
    end else if (fb_issue) begin
      own0_q             <= 1'b1;
      own_words0_q       <= fb_words;
      side_q[0].feedback <= !fb_plain;
      side_q[0].plain    <= fb_plain;
      side_q[0].last     <= fb_last;
      side_q[0].mf_exp   <= fb_exp;
      side_q[0].emax     <= '0;
      side_q[0].scalars  <= fb_scalars;
      for (int p = 0; p < NUM_LAYER; p++) begin
        // A plain product shifts every term by EqShift alone
        side_q[0].exps[p] <= fb_plain ? 8'd0 : fb_words[word_of(p)][exp_bit(p)+:8];
        active0_q[p]      <= (32'(p) < 32'(fb_count));
        mf0_q[p]          <= (32'(p) < 32'(fb_count)) ? fb_vector[p] : '0;
      end
    end
  end

  for (genvar s = 1; s < Latency; s++) begin : g_side
    if (s != 1) begin : g_copy
      always_ff @(posedge clk) begin
        if (valid_q[s-1]) begin
          side_q[s] <= side_q[s-1];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: products and exponent alignment
  // --------------------------------------------------------------------------
  exp_t emax;
  logic [5:0] shift1_q[NUM_LAYER];

  always_comb begin
    emax = -exp_t'(128);
    for (int q = 0; q < NUM_LAYER; q++) begin
      if (active0_q[q] && exp_t'($signed(side_q[0].exps[q])) > emax) begin
        emax = exp_t'($signed(side_q[0].exps[q]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      side_q[1]      <= side_q[0];
      side_q[1].emax <= emax;
      for (int q = 0; q < NUM_LAYER; q++) begin
        if (!active0_q[q]) begin
          shift1_q[q] <= 6'(EqShift);
        end else if (emax - exp_t'($signed(side_q[0].exps[q])) > exp_t'(34 - EqShift)) begin
          shift1_q[q] <= 6'd34;
        end else begin
          shift1_q[q] <= 6'(emax - exp_t'($signed(side_q[0].exps[q])) + exp_t'(EqShift));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stages 1 and 2: complex products, lower triangle conjugated
  // --------------------------------------------------------------------------
  logic signed [32:0] product_re_q[NUM_LAYER] [NUM_LAYER];
  logic signed [32:0] product_im_q[NUM_LAYER] [NUM_LAYER];
  logic        [ 5:0] shift2_q    [NUM_LAYER];

  for (genvar p = 0; p < NUM_LAYER; p++) begin : g_row
    for (genvar q = 0; q < NUM_LAYER; q++) begin : g_col
      localparam int unsigned Low = (q >= p) ? p : q;
      localparam int unsigned High = (q >= p) ? q : p;
      cplx16_t operand;
      assign operand = own0_q ? own_words0_q[word_of(
          Low
      )][32*lane_of(
          Low, High
      )+:32] : entry_words[sel0_q][word_of(
          Low
      )][32*lane_of(
          Low, High
      )+:32];

      logic unused_valid;
      logic unused_tag;

      zm_cmul #(
          .CONJ_A   (q < p),
          .TAG_WIDTH(1)
      ) u_cmul (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (valid_q[0]),
          .in_tag   (1'b0),
          .a        (operand),
          .b        (mf0_q[q]),
          .out_valid(unused_valid),
          .out_tag  (unused_tag),
          .out_re   (product_re_q[p][q]),
          .out_im   (product_im_q[p][q])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      shift2_q <= shift1_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: rounding shift of every term
  // --------------------------------------------------------------------------
  // Shift to one bit below the result, then round, so the add stays 33 bits
  function automatic logic signed [32:0] round_term(logic signed [32:0] value, logic [5:0] shift);
    logic signed [32:0] part;
    part       = value >>> (shift - 6'd1);
    round_term = (part + 33'sd1) >>> 1;
  endfunction

  // Every level of a row's tree packed one after the other, root last
  localparam int unsigned Nodes = 2 * NUM_LAYER - 1;

  function automatic int unsigned level_base(int unsigned level);
    level_base = 2 * NUM_LAYER - ((2 * NUM_LAYER) >> level);
  endfunction

  logic signed [31:0] tree_re_q[NUM_LAYER][Nodes];
  logic signed [31:0] tree_im_q[NUM_LAYER][Nodes];

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int p = 0; p < NUM_LAYER; p++) begin
        for (int q = 0; q < NUM_LAYER; q++) begin
          tree_re_q[p][q] <= 32'(round_term(product_re_q[p][q], shift2_q[q]));
          tree_im_q[p][q] <= 32'(round_term(product_im_q[p][q], shift2_q[q]));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Adder tree, one level per stage
  // --------------------------------------------------------------------------
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned Base = level_base(level);
    localparam int unsigned Below = level_base(level - 1);

    always_ff @(posedge clk) begin
      if (valid_q[level+2]) begin
        for (int p = 0; p < NUM_LAYER; p++) begin
          for (int node = 0; node < (NUM_LAYER >> level); node++) begin
            tree_re_q[p][Base+node] <= tree_re_q[p][Below+2*node] + tree_re_q[p][Below+2*node+1];
            tree_im_q[p][Base+node] <= tree_im_q[p][Below+2*node] + tree_im_q[p][Below+2*node+1];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Normalization to 16 bits and the output shift
  // --------------------------------------------------------------------------
  function automatic logic [5:0] signed_bits32(logic signed [31:0] value);
    logic [31:0] folded;
    folded        = value[31] ? ~value : value;
    signed_bits32 = 6'd1;
    for (int i = 0; i < 32; i++) begin
      if (folded[i]) begin
        signed_bits32 = 6'(i + 2);
      end
    end
  endfunction

  function automatic logic signed [15:0] sat16(logic signed [79:0] value);
    if (value > 80'sd32767) sat16 = 16'sh7fff;
    else if (value < -80'sd32768) sat16 = -16'sh8000;
    else sat16 = 16'(value);
  endfunction

  function automatic logic signed [15:0] round_sat16(logic signed [31:0] value, logic [4:0] shift);
    logic signed [32:0] part;
    logic signed [32:0] rounded;
    if (shift == '0) begin
      round_sat16 = sat16(80'(value));
    end else begin
      part        = 33'(value >>> (shift - 5'd1));
      rounded     = (part + 33'sd1) >>> 1;
      round_sat16 = sat16(80'(rounded));
    end
  endfunction

  logic [4:0] norm_shift[NUM_LAYER];

  always_comb begin
    for (int p = 0; p < NUM_LAYER; p++) begin
      logic [5:0] width_re;
      logic [5:0] width_im;
      logic [5:0] width;
      width_re      = signed_bits32(tree_re_q[p][Nodes-1]);
      width_im      = signed_bits32(tree_im_q[p][Nodes-1]);
      width         = (width_re > width_im) ? width_re : width_im;
      norm_shift[p] = (width > 6'd16) ? 5'(width - 6'd16) : 5'd0;
    end
  end

  logic signed [31:0] sum_re_q   [NUM_LAYER];
  logic signed [31:0] sum_im_q   [NUM_LAYER];
  logic        [ 4:0] sum_shift_q[NUM_LAYER];

  always_ff @(posedge clk) begin
    if (valid_q[SumStage-1]) begin
      sum_shift_q <= norm_shift;
      for (int p = 0; p < NUM_LAYER; p++) begin
        sum_re_q[p] <= tree_re_q[p][Nodes-1];
        sum_im_q[p] <= tree_im_q[p][Nodes-1];
      end
    end
  end

  cplx16_t [NUM_LAYER-1:0] norm_q;
  exp_t                    out_shift_q[NUM_LAYER];

  always_ff @(posedge clk) begin
    if (valid_q[SumStage]) begin
      for (int p = 0; p < NUM_LAYER; p++) begin
        norm_q[p].re <= round_sat16(sum_re_q[p], sum_shift_q[p]);
        norm_q[p].im <= round_sat16(sum_im_q[p], sum_shift_q[p]);
        out_shift_q[p] <= exp_t'(sum_shift_q[p]) + side_q[SumStage].emax + exp_t'($signed(
            side_q[SumStage].exps[p]
        )) + side_q[SumStage].mf_exp + exp_t'(side_q[SumStage].scalars[p].gain.exp) - exp_t'(28);
      end
    end
  end

  logic signed [32:0] gain_re_q   [NUM_LAYER];
  logic signed [32:0] gain_im_q   [NUM_LAYER];
  exp_t               gain_shift_q[NUM_LAYER];

  always_ff @(posedge clk) begin
    if (valid_q[SumStage+1]) begin
      gain_shift_q <= out_shift_q;
      for (int p = 0; p < NUM_LAYER; p++) begin
        gain_re_q[p] <= 33'(norm_q[p].re) * $signed(
            {1'b0, side_q[SumStage+1].scalars[p].gain.mant}
        );
        gain_im_q[p] <= 33'(norm_q[p].im) * $signed(
            {1'b0, side_q[SumStage+1].scalars[p].gain.mant}
        );
      end
    end
  end

  function automatic logic signed [15:0] place(logic signed [32:0] value, exp_t shift);
    logic signed [79:0] wide;
    if (shift >= 0) begin
      if (shift > exp_t'(20)) begin
        place = (value == '0) ? 16'sd0 : (value < 0 ? -16'sh8000 : 16'sh7fff);
      end else begin
        wide  = 80'(value) <<< shift;
        place = sat16(wide);
      end
    end else if (shift < -exp_t'(40)) begin
      place = 16'sd0;
    end else begin
      wide  = 80'(value) >>> (-shift - exp_t'(1));
      place = sat16((wide + 80'sd1) >>> 1);
    end
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[SumStage+2]) begin
      for (int p = 0; p < NUM_LAYER; p++) begin
        out_sample[p].re <= place(gain_re_q[p], gain_shift_q[p]);
        out_sample[p].im <= place(gain_im_q[p], gain_shift_q[p]);
        out_weight[p]    <= side_q[SumStage+2].scalars[p].weight;
      end
      out_last     <= side_q[SumStage+2].last;
      out_feedback <= side_q[SumStage+2].feedback;
    end
  end

  // A plain product ends at the sums and leaves no row
  assign out_valid = valid_q[Latency-1] && !side_q[Latency-1].plain;

  // Sums of a plain product leave before normalization
  assign sum_valid = valid_q[SumStage] && side_q[SumStage].plain;
  assign sum_re    = sum_re_q;
  assign sum_im    = sum_im_q;
  assign sum_shift = sum_shift_q;

endmodule
