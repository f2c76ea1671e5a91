// ============================================================================
// zm_gram_noise.sv : per-antenna noise weights for one job
// ============================================================================

module zm_gram_noise #(
    parameter int unsigned NUM_ANT = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                                  start,
    input logic                                  start_table,
    input logic                                  in_valid,
    input logic                                  in_table,
    input logic            [$clog2(NUM_ANT)-1:0] in_antenna,
    input zm_pkg::ufloat_t [                3:0] in_variance,

    output logic        [1:0] done,
    output logic signed [7:0] exp_max[2],

    input  logic                              lookup_table,
    input  logic        [$clog2(NUM_ANT)-1:0] lookup_antenna,
    output logic        [               15:0] lookup_mant,
    output logic signed [                7:0] lookup_exp,
    output logic                              lookup_zero
);

  import zm_pkg::*;

  localparam int unsigned AntIdxWidth = $clog2(NUM_ANT);
  localparam int unsigned CountWidth = $clog2(NUM_ANT + 1);
  localparam int unsigned Lanes = 4;

  logic        [      Lanes-1:0] recip_valid;
  logic        [AntIdxWidth-1:0] recip_antenna[Lanes];
  logic        [      Lanes-1:0] recip_table;
  ufloat_t                       recip_value  [Lanes];
  logic        [      Lanes-1:0] recip_zero;

  logic        [           15:0] weight_mant  [    2] [NUM_ANT];
  logic signed [            7:0] weight_exp   [    2] [NUM_ANT];
  logic        [    NUM_ANT-1:0] weight_zero  [    2];
  logic        [ CountWidth-1:0] result_count [    2];

  // --------------------------------------------------------------------------
  // Reciprocal of each variance, four antennas per cycle
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < Lanes; i++) begin : g_recip
    zm_recip #(
        .TAG_WIDTH(AntIdxWidth + 1)
    ) u_recip (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_tag   ({in_table, in_antenna + AntIdxWidth'(i)}),
        .in_value (in_variance[i]),
        .out_valid(recip_valid[i]),
        .out_tag  ({recip_table[i], recip_antenna[i]}),
        .out_value(recip_value[i]),
        .out_zero (recip_zero[i])
    );
  end

  // --------------------------------------------------------------------------
  // Weight tables, one per uplink job entry
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int i = 0; i < Lanes; i++) begin
      if (recip_valid[i]) begin
        weight_mant[recip_table[i]][recip_antenna[i]] <= recip_value[i].mant;
        weight_exp[recip_table[i]][recip_antenna[i]]  <= recip_value[i].exp;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_zero[0] <= '1;
      weight_zero[1] <= '1;
    end else begin
      for (int i = 0; i < Lanes; i++) begin
        if (recip_valid[i]) begin
          weight_zero[recip_table[i]][recip_antenna[i]] <= recip_zero[i];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Largest exponent and completion
  // --------------------------------------------------------------------------
  // The four lanes of one cycle always belong to the same table
  logic signed [7:0] lane_max;
  logic              lane_any;
  logic              lane_table;

  assign lane_table = recip_table[0];

  always_comb begin
    lane_max = -8'sd128;
    lane_any = 1'b0;
    for (int i = 0; i < Lanes; i++) begin
      if (recip_valid[i] && !recip_zero[i] && (!lane_any || recip_value[i].exp > lane_max)) begin
        lane_max = recip_value[i].exp;
        lane_any = 1'b1;
      end
    end
  end

  for (genvar t = 0; t < 2; t++) begin : g_table
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        exp_max[t]      <= -8'sd128;
        result_count[t] <= '0;
      end else if (start && start_table == 1'(t)) begin
        exp_max[t]      <= -8'sd128;
        result_count[t] <= '0;
      end else if (|recip_valid && lane_table == 1'(t)) begin
        result_count[t] <= result_count[t] + CountWidth'(Lanes);
        if (lane_any && lane_max > exp_max[t]) begin
          exp_max[t] <= lane_max;
        end
      end
    end

    assign done[t] = (result_count[t] == CountWidth'(NUM_ANT));
  end

  // --------------------------------------------------------------------------
  // Lookup by table and antenna
  // --------------------------------------------------------------------------
  assign lookup_mant = weight_mant[lookup_table][lookup_antenna];
  assign lookup_exp  = weight_exp[lookup_table][lookup_antenna];
  assign lookup_zero = weight_zero[lookup_table][lookup_antenna];

endmodule
