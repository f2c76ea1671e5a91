// ============================================================================
// zm_mf_array.sv : matched filter multiply-accumulate array
// ============================================================================

module zm_mf_array #(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16,
    parameter int unsigned NUM_BANK  = 2
) (
    input logic clk,
    input logic rst_n,

    // Queue heads
    input  logic                                               chan_valid,
    input  logic                 [zm_gram_pkg::StoreWidth-1:0] chan_data,
    output logic                                               chan_pop,
    input  logic                 [                        3:0] sample_valid,
    input  logic                 [   zm_pkg::AxiDataWidth-1:0] sample_data [4],
    output logic                                               sample_pop,
    input  logic                                               exp_valid,
    input  logic                 [   zm_pkg::ExpWordWidth-1:0] exp_data,
    output logic                                               exp_pop,
    input  logic                                               group_valid,
    input  zm_mf_pkg::mf_group_t                               group_data,
    output logic                                               group_pop,

    // Completed groups of four resource elements
    input  logic                        bank_release,
    output logic                        result_valid,
    output logic                 [31:0] result_re     [4][NUM_LAYER],
    output logic                 [31:0] result_im     [4][NUM_LAYER],
    output zm_mf_pkg::mf_group_t        result_group,
    output logic                 [ 3:0] result_exp_max
);

  import zm_pkg::*;
  import zm_gram_pkg::*;
  import zm_mf_pkg::*;

  localparam int unsigned Words = NUM_ANT / RowsPerWord;
  localparam int unsigned WordWidth = $clog2(Words);
  localparam int unsigned Lanes = RePerGroup * RowsPerWord * NUM_LAYER;
  localparam int unsigned ProdWidth = 2 * IqWidth + 1;
  localparam int unsigned TruncWidth = ProdWidth - 6;
  localparam int unsigned TermWidth = ProdWidth - 7;
  localparam int unsigned AccWidth = 32;
  localparam int unsigned CreditWidth = $clog2(NUM_BANK + 1);
  localparam int unsigned Depth = 7;

  typedef struct packed {
    logic                        first;
    logic                        last;
    logic [RowsPerWord-1:0][3:0] shift;
    mf_group_t                   group;
    logic [3:0]                  exp_max;
  } token_t;

  // Pipeline arrays are packed so that synthesis keeps them as flops. Unpacked
  // arrays of this size are inferred as memories and refused.
  typedef logic signed [TruncWidth-1:0] trunc_t;
  typedef logic signed [TermWidth-1:0] term_t;
  typedef logic signed [TermWidth:0] pair_t;
  typedef logic signed [TermWidth+1:0] sum_t;
  typedef logic signed [AccWidth-1:0] acc_t;

  // Lane index of antenna i of element r for layer p
  function automatic int unsigned lane(input int unsigned r, input int unsigned i,
                                       input int unsigned p);
    return (r * RowsPerWord + i) * NUM_LAYER + p;
  endfunction

  // --------------------------------------------------------------------------
  // Antenna alignment shifts per PRB
  // --------------------------------------------------------------------------
  logic                    next_valid;
  logic [        3:0]      next_max;
  logic [NUM_ANT-1:0][3:0] next_shift;
  logic [        3:0]      current_max;
  logic [NUM_ANT-1:0][3:0] current_shift;
  logic [        3:0]      exp_max_comb;

  zm_max_tree #(
      .COUNT(NUM_ANT),
      .WIDTH(4)
  ) u_exp_max (
      .values (exp_data[4*NUM_ANT-1:0]),
      .maximum(exp_max_comb)
  );

  assign exp_pop = exp_valid && !next_valid;

  // --------------------------------------------------------------------------
  // Issue one channel store word per cycle
  // --------------------------------------------------------------------------
  logic [  WordWidth-1:0] word;
  logic [CreditWidth-1:0] bank_credit;
  logic                   issue;
  logic                   group_start;
  logic                   group_end;
  logic                   take_table;

  assign group_start = word == '0;
  assign group_end = word == WordWidth'(Words - 1);
  assign issue = chan_valid && (&sample_valid) && group_valid
              && (!group_start || ((!group_data.new_prb || next_valid) && bank_credit != '0));
  assign take_table = issue && group_start && group_data.new_prb;

  assign chan_pop = issue;
  assign sample_pop = issue && word[1:0] == 2'd3;
  assign group_pop = issue && group_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word        <= '0;
      next_valid  <= 1'b0;
      bank_credit <= CreditWidth'(NUM_BANK);
    end else begin
      if (issue) begin
        word <= group_end ? '0 : word + 1'b1;
      end
      if (exp_pop) begin
        next_valid <= 1'b1;
      end else if (take_table) begin
        next_valid <= 1'b0;
      end
      bank_credit <= bank_credit - CreditWidth'(issue && group_start) + CreditWidth'(bank_release);
    end
  end

  always_ff @(posedge clk) begin
    if (exp_pop) begin
      next_max <= exp_max_comb;
      for (int a = 0; a < NUM_ANT; a++) begin
        next_shift[a] <= exp_max_comb - exp_data[4*a+:4];
      end
    end
    if (take_table) begin
      current_max   <= next_max;
      current_shift <= next_shift;
    end
  end

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  cplx16_t [  Lanes-1:0]      operand_a;
  cplx16_t [  Lanes-1:0]      operand_b;
  token_t  [  Depth-1:0]      token;
  logic    [  Depth-1:0]      token_valid;
  logic    [NUM_ANT-1:0][3:0] shift_table;

  assign shift_table = take_table ? next_shift : current_shift;

  always_ff @(posedge clk) begin
    for (int r = 0; r < RePerGroup; r++) begin
      for (int i = 0; i < RowsPerWord; i++) begin
        for (int p = 0; p < NUM_LAYER; p++) begin
          operand_a[lane(r, i, p)] <= chan_data[i*RowWidth+p*CplxWidth+:CplxWidth];
          operand_b[lane(
              r, i, p
          )] <= sample_data[r][(int'(word[1:0])*RowsPerWord+i)*CplxWidth+:CplxWidth];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_valid <= '0;
    end else begin
      token_valid <= {token_valid[Depth-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    token[0].first   <= group_start;
    token[0].last    <= group_end;
    token[0].group   <= group_data;
    token[0].exp_max <= take_table ? next_max : current_max;
    for (int i = 0; i < RowsPerWord; i++) begin
      token[0].shift[i] <= shift_table[int'(word)*RowsPerWord+i];
    end
    for (int s = 1; s < Depth; s++) begin
      token[s] <= token[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Complex multipliers, conj(channel) times sample
  // --------------------------------------------------------------------------
  logic signed [ProdWidth-1:0] product_re[Lanes];
  logic signed [ProdWidth-1:0] product_im[Lanes];

  for (genvar k = 0; k < Lanes; k++) begin : g_lane
    logic unused_valid;
    logic unused_tag;

    zm_cmul #(
        .CONJ_A   (1),
        .TAG_WIDTH(1)
    ) u_cmul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (token_valid[0]),
        .in_tag   (1'b0),
        .a        (operand_a[k]),
        .b        (operand_b[k]),
        .out_valid(unused_valid),
        .out_tag  (unused_tag),
        .out_re   (product_re[k]),
        .out_im   (product_im[k])
    );
  end

  // --------------------------------------------------------------------------
  // Exponent alignment and rounding, in two stages
  // --------------------------------------------------------------------------
  trunc_t [Lanes-1:0] trunc_re;
  trunc_t [Lanes-1:0] trunc_im;
  term_t  [Lanes-1:0] term_re;
  term_t  [Lanes-1:0] term_im;

  always_ff @(posedge clk) begin
    for (int r = 0; r < RePerGroup; r++) begin
      for (int i = 0; i < RowsPerWord; i++) begin
        for (int p = 0; p < NUM_LAYER; p++) begin
          trunc_re[lane(
              r, i, p
          )] <= TruncWidth'(product_re[lane(
              r, i, p
          )] >>> ({1'b0, token[2].shift[i]} + 5'd6));
          trunc_im[lane(
              r, i, p
          )] <= TruncWidth'(product_im[lane(
              r, i, p
          )] >>> ({1'b0, token[2].shift[i]} + 5'd6));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      term_re[k] <= TermWidth'((trunc_re[k] + TruncWidth'(1)) >>> 1);
      term_im[k] <= TermWidth'((trunc_im[k] + TruncWidth'(1)) >>> 1);
    end
  end

  // --------------------------------------------------------------------------
  // Four-antenna adder tree
  // --------------------------------------------------------------------------
  pair_t [RePerGroup-1:0][1:0][NUM_LAYER-1:0] pair_re;
  pair_t [RePerGroup-1:0][1:0][NUM_LAYER-1:0] pair_im;
  sum_t [RePerGroup-1:0][NUM_LAYER-1:0] sum_re;
  sum_t [RePerGroup-1:0][NUM_LAYER-1:0] sum_im;

  always_ff @(posedge clk) begin
    for (int r = 0; r < RePerGroup; r++) begin
      for (int h = 0; h < 2; h++) begin
        for (int p = 0; p < NUM_LAYER; p++) begin
          pair_re[r][h][p] <= (TermWidth + 1)'(term_re[lane(
              r, 2*h, p
          )]) + (TermWidth + 1)'(term_re[lane(
              r, 2*h+1, p
          )]);
          pair_im[r][h][p] <= (TermWidth + 1)'(term_im[lane(
              r, 2*h, p
          )]) + (TermWidth + 1)'(term_im[lane(
              r, 2*h+1, p
          )]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < RePerGroup; r++) begin
      for (int p = 0; p < NUM_LAYER; p++) begin
        sum_re[r][p] <= (TermWidth + 2)'(pair_re[r][0][p]) + (TermWidth + 2)'(pair_re[r][1][p]);
        sum_im[r][p] <= (TermWidth + 2)'(pair_im[r][0][p]) + (TermWidth + 2)'(pair_im[r][1][p]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Accumulate over the words of a group
  // --------------------------------------------------------------------------
  acc_t [RePerGroup-1:0][NUM_LAYER-1:0] acc_re;
  acc_t [RePerGroup-1:0][NUM_LAYER-1:0] acc_im;

  always_ff @(posedge clk) begin
    if (token_valid[6]) begin
      for (int r = 0; r < RePerGroup; r++) begin
        for (int p = 0; p < NUM_LAYER; p++) begin
          acc_re[r][p] <= (token[6].first ? '0 : acc_re[r][p]) + AccWidth'(sum_re[r][p]);
          acc_im[r][p] <= (token[6].first ? '0 : acc_im[r][p]) + AccWidth'(sum_im[r][p]);
        end
      end
    end
  end

  logic            finished;
  mf_group_t       finished_group;
  logic      [3:0] finished_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished <= 1'b0;
    end else begin
      finished <= token_valid[6] && token[6].last;
    end
  end

  always_ff @(posedge clk) begin
    finished_group <= token[6].group;
    finished_max   <= token[6].exp_max;
  end

  always_comb begin
    for (int r = 0; r < RePerGroup; r++) begin
      for (int p = 0; p < NUM_LAYER; p++) begin
        result_re[r][p] = acc_re[r][p];
        result_im[r][p] = acc_im[r][p];
      end
    end
  end

  assign result_valid   = finished;
  assign result_group   = finished_group;
  assign result_exp_max = finished_max;

endmodule
