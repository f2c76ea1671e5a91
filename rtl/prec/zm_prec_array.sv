// ============================================================================
// zm_prec_array.sv : precoding multiply-accumulate array
// ============================================================================

module zm_prec_array
  import zm_pkg::*;
  import zm_prec_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                                        in_valid,
    input prec_token_t                                 in_token,
    input cplx16_t     [AntPerBeat-1:0][NUM_LAYER-1:0] in_weight,
    input cplx16_t     [ NUM_LAYER-1:0]                in_symbol,

    output logic       out_valid,
    output dliq_beat_t out_beat,
    output logic       out_last
);

  localparam int unsigned Levels = $clog2(NUM_LAYER);
  localparam int unsigned ProdWidth = 2 * IqWidth + 1;
  localparam int unsigned DropBits = 6;
  localparam int unsigned TermWidth = ProdWidth - DropBits;
  localparam int unsigned SumWidth = TermWidth + Levels;
  localparam int unsigned RoundWidth = 32;
  localparam int unsigned RoundBase = 8;
  localparam int unsigned Latency = 5 + Levels;

  // --------------------------------------------------------------------------
  // Token delay line
  // --------------------------------------------------------------------------
  logic        [Latency-1:0] stage_valid;
  prec_token_t               stage_token [Latency];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[Latency-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_token[0] <= in_token;
    for (int s = 1; s < Latency; s++) begin
      stage_token[s] <= stage_token[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Operand registers
  // --------------------------------------------------------------------------
  cplx16_t operand_weight[AntPerBeat] [NUM_LAYER];
  cplx16_t operand_symbol[ NUM_LAYER];

  always_ff @(posedge clk) begin
    for (int a = 0; a < AntPerBeat; a++) begin
      for (int l = 0; l < NUM_LAYER; l++) begin
        operand_weight[a][l] <= in_weight[a][l];
      end
    end
    for (int l = 0; l < NUM_LAYER; l++) begin
      operand_symbol[l] <= in_symbol[l];
    end
  end

  // --------------------------------------------------------------------------
  // Complex products, weight times symbol
  // --------------------------------------------------------------------------
  logic signed [ProdWidth-1:0] product_re[AntPerBeat][NUM_LAYER];
  logic signed [ProdWidth-1:0] product_im[AntPerBeat][NUM_LAYER];

  for (genvar a = 0; a < AntPerBeat; a++) begin : g_antenna
    for (genvar l = 0; l < NUM_LAYER; l++) begin : g_layer
      logic unused_valid;
      logic unused_tag;

      zm_cmul #(
          .CONJ_A   (1'b0),
          .TAG_WIDTH(1)
      ) u_cmul (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (stage_valid[0]),
          .in_tag   (1'b0),
          .a        (operand_weight[a][l]),
          .b        (operand_symbol[l]),
          .out_valid(unused_valid),
          .out_tag  (unused_tag),
          .out_re   (product_re[a][l]),
          .out_im   (product_im[a][l])
      );
    end
  end

  // --------------------------------------------------------------------------
  // Layer adder tree, one level per stage
  // --------------------------------------------------------------------------
  // The low product bits are dropped before the tree so that no add is wider than 32 bits
  logic signed [SumWidth-1:0] tree_re[Levels][AntPerBeat][NUM_LAYER];
  logic signed [SumWidth-1:0] tree_im[Levels][AntPerBeat][NUM_LAYER];

  logic signed [SumWidth-1:0] tree_re_d[Levels][AntPerBeat][NUM_LAYER];
  logic signed [SumWidth-1:0] tree_im_d[Levels][AntPerBeat][NUM_LAYER];

  // Next values by continuous assignment and one process for the whole tree,
  // which keeps elaboration linear in the tree size
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    for (genvar a = 0; a < AntPerBeat; a++) begin : g_antenna
      for (genvar l = 0; l < NUM_LAYER; l++) begin : g_node
        if (level == 1 && 2 * l + 1 < NUM_LAYER) begin : g_leaf
          assign tree_re_d[0][a][l] = SumWidth'(product_re[a][2*l] >>> DropBits)
                                    + SumWidth'(product_re[a][2*l+1] >>> DropBits);
          assign tree_im_d[0][a][l] = SumWidth'(product_im[a][2*l] >>> DropBits)
                                    + SumWidth'(product_im[a][2*l+1] >>> DropBits);
        end else if (level > 1 && l < (NUM_LAYER >> level)) begin : g_sum
          assign tree_re_d[level-1][a][l] = tree_re[level-2][a][2*l] + tree_re[level-2][a][2*l+1];
          assign tree_im_d[level-1][a][l] = tree_im[level-2][a][2*l] + tree_im[level-2][a][2*l+1];
        end else begin : g_zero
          assign tree_re_d[level-1][a][l] = '0;
          assign tree_im_d[level-1][a][l] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    tree_re <= tree_re_d;
    tree_im <= tree_im_d;
  end

  // --------------------------------------------------------------------------
  // Round half up at the PRB exponent
  // --------------------------------------------------------------------------
  localparam int unsigned TokenAtRound = 3 + Levels;

  logic signed [RoundWidth-1:0] rounded_re[AntPerBeat];
  logic signed [RoundWidth-1:0] rounded_im[AntPerBeat];
  logic signed [RoundWidth-1:0] half;

  assign half = RoundWidth'(1) <<< (RoundBase + 32'(stage_token[TokenAtRound-1].exponent));

  always_ff @(posedge clk) begin
    for (int a = 0; a < AntPerBeat; a++) begin
      rounded_re[a] <= RoundWidth'(tree_re[Levels-1][a][0]) + half;
      rounded_im[a] <= RoundWidth'(tree_im[Levels-1][a][0]) + half;
    end
  end

  // --------------------------------------------------------------------------
  // Shift and saturate
  // --------------------------------------------------------------------------
  function automatic logic signed [IqWidth-1:0] saturate(input logic signed [RoundWidth-1:0] value,
                                                         input logic [WeightExpWidth-1:0] exponent);
    logic signed [RoundWidth-1:0] shifted;
    shifted = value >>> (RoundBase + 1 + 32'(exponent));
    if (shifted > RoundWidth'(32767)) return 16'sh7fff;
    if (shifted < -RoundWidth'(32768)) return 16'sh8000;
    return shifted[IqWidth-1:0];
  endfunction

  cplx16_t     [AntPerBeat-1:0] result;
  prec_token_t                  result_token;
  logic                         result_valid;

  always_ff @(posedge clk) begin
    for (int a = 0; a < AntPerBeat; a++) begin
      result[a].re <= stage_token[TokenAtRound].zero ? '0 : saturate(
          rounded_re[a], stage_token[TokenAtRound].exponent
      );
      result[a].im <= stage_token[TokenAtRound].zero ? '0 : saturate(
          rounded_im[a], stage_token[TokenAtRound].exponent
      );
    end
  end

  assign result_valid             = stage_valid[Latency-1];
  assign result_token             = stage_token[Latency-1];

  // --------------------------------------------------------------------------
  // Output beat
  // --------------------------------------------------------------------------
  assign out_valid                = result_valid;
  assign out_beat.data            = result;
  assign out_beat.user.reserved   = '0;
  assign out_beat.user.error      = result_token.error;
  assign out_beat.user.slot_start = result_token.slot_start;
  assign out_beat.user.slot_num   = result_token.slot_num;
  assign out_last                 = result_token.last;

  logic unused_token;

  assign unused_token = ^{result_token.zero, result_token.exponent};

endmodule
