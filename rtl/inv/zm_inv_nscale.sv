// ============================================================================
// zm_inv_nscale.sv : waiting Neumann results and their row scaling
// ============================================================================

module zm_inv_nscale
  import zm_pkg::*;
  import zm_inv_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16,
    parameter int unsigned MATRICES  = 8
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  cplx16_t     [ NUM_LAYER-1:0]       in_data,
    output logic                               in_ready,
    input  logic                               scale_valid,
    input  logic        [ NUM_LAYER-1:0][15:0] scale_mant,
    input  logic        [ NUM_LAYER-1:0][ 3:0] scale_gap,
    input  logic                               scale_single,
    input  logic signed [           7:0]       scale_exp,
    output logic                               scale_ready,
    output logic                               waiting,
    input  logic                               issue,
    output logic                               out_valid,
    output logic        [LayerWidth-1:0]       out_row,
    output slot_t       [ NUM_LAYER-1:0]       out_data,
    output logic signed [           7:0]       out_exp
);

  localparam int unsigned IndexWidth = $clog2(NUM_LAYER);
  localparam int unsigned RowBits = NUM_LAYER * CplxWidth;
  localparam int unsigned CountWidth = $clog2(NUM_LAYER + 1);

  typedef logic signed [WideWidth-1:0] prod_t;
  typedef logic signed [WideWidth:0] half_t;

  typedef struct packed {
    logic [NUM_LAYER-1:0][15:0] mant;
    logic [NUM_LAYER-1:0][3:0]  gap;
    logic                       single;
    logic signed [7:0]          exp;
  } scales_t;

  // ==========================================================================
  // Queues
  // ==========================================================================
  cplx16_t [NUM_LAYER-1:0] head_row;
  logic                    head_valid;
  logic                    row_pop;
  scales_t                 scales_in;
  scales_t                 scales_head;
  logic                    scales_valid;

  zm_fifo #(
      .WIDTH(RowBits),
      .DEPTH(MATRICES * NUM_LAYER)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(head_valid),
      .out_ready(row_pop),
      .out_data (head_row),
      .count    ()
  );

  assign scales_in = '{mant: scale_mant, gap: scale_gap, single: scale_single, exp: scale_exp};

  zm_fifo #(
      .WIDTH($bits(scales_t)),
      .DEPTH(MATRICES)
  ) u_scales_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale_valid),
      .in_ready (scale_ready),
      .in_data  (scales_in),
      .out_valid(scales_valid),
      .out_ready(issue),
      .out_data (scales_head),
      .count    ()
  );

  // ==========================================================================
  // Issue
  // ==========================================================================
  logic    [CountWidth-1:0] remaining_q;
  logic    [IndexWidth-1:0] next_row_q;
  scales_t                  scales_q;

  assign waiting = scales_valid && (remaining_q == '0);
  assign row_pop = (remaining_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remaining_q <= '0;
    end else if (issue) begin
      remaining_q <= CountWidth'(NUM_LAYER);
    end else if (row_pop) begin
      remaining_q <= remaining_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      scales_q   <= scales_head;
      next_row_q <= IndexWidth'(NUM_LAYER - 1);
    end else if (row_pop) begin
      next_row_q <= next_row_q - 1'b1;
    end
  end

  // ==========================================================================
  // w_pq = t_pq hm_q 2^-(16 + d_q), then C_pq = w_pq hm_p 2^-(d_p + F - 10)
  // ==========================================================================
  localparam int unsigned Stages = 6;

  logic    [     Stages:1]                 valid_q;
  logic    [     Stages:1][IndexWidth-1:0] row_q;
  prod_t   [NUM_LAYER-1:0][           1:0] prod1_q;
  half_t   [NUM_LAYER-1:0][           1:0] half2_q;
  cplx16_t [NUM_LAYER-1:0]                 w3_q;
  prod_t   [NUM_LAYER-1:0][           1:0] prod4_q;
  half_t   [NUM_LAYER-1:0][           1:0] half5_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], row_pop};
    end
  end

  always_ff @(posedge clk) begin
    row_q[1] <= next_row_q;
    for (int s = 2; s <= Stages; s++) begin
      row_q[s] <= row_q[s-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      shift_t lane_shift;
      shift_t row_shift;
      lane_shift = -(shift_t'(16) + shift_t'(scales_q.gap[q]));
      row_shift  = -(shift_t'(scales_q.gap[row_q[4]]) + (scales_q.single ? shift_t'(4)
                                                                          : shift_t'(2)));

      prod1_q[q][0] <= head_row[q].re * $signed({1'b0, scales_q.mant[q]});
      prod1_q[q][1] <= head_row[q].im * $signed({1'b0, scales_q.mant[q]});

      half2_q[q][0] <= scale_step(prod1_q[q][0], lane_shift);
      half2_q[q][1] <= scale_step(prod1_q[q][1], lane_shift);

      w3_q[q].re <= round_sat16(half2_q[q][0]);
      w3_q[q].im <= round_sat16(half2_q[q][1]);

      prod4_q[q][0] <= w3_q[q].re * $signed({1'b0, scales_q.mant[row_q[3]]});
      prod4_q[q][1] <= w3_q[q].im * $signed({1'b0, scales_q.mant[row_q[3]]});

      half5_q[q][0] <= scale_step(prod4_q[q][0], row_shift);
      half5_q[q][1] <= scale_step(prod4_q[q][1], row_shift);
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < NUM_LAYER; q++) begin
      out_data[q] <= '0;
      if (IndexWidth'(q) >= row_q[5]) begin
        out_data[q].re <= round_sat32(half5_q[q][0]);
        out_data[q].im <= round_sat32(half5_q[q][1]);
      end
    end
    out_row <= LayerWidth'(row_q[5]);
  end

  assign out_valid = valid_q[Stages];
  assign out_exp   = scales_q.exp;

endmodule
