// ============================================================================
// zm_sched_delta.sv : Delta table and layer scales
// ============================================================================

module zm_sched_delta
  import zm_pkg::*;
  import zm_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Delta record of one layer
    input logic                     take_valid,
    input logic    [  JobWidth-1:0] take_job,
    input logic    [LayerWidth-1:0] take_layer,
    input ufloat_t                  take_delta,

    // Table entry written
    output logic                  write_valid,
    output logic [  JobWidth-1:0] write_job,
    output logic [LayerWidth-1:0] write_layer,

    // Layer scale and record field of one layer
    input  logic                          read_valid,
    input  logic         [  JobWidth-1:0] read_job,
    input  logic         [LayerWidth-1:0] read_layer,
    output scale_entry_t                  read_data
);

  localparam int unsigned TableDepth = NumJob * MaxLayer;
  localparam int unsigned EntryBits = $bits(scale_entry_t);

  typedef struct packed {
    logic [JobWidth-1:0]   job;
    logic [LayerWidth-1:0] layer;
    ufloat_t               delta;
    logic                  unit;
    logic [15:0]           field;
  } carry_t;

  localparam int unsigned CarryWidth = $bits(carry_t);

  // --------------------------------------------------------------------------
  // 1: record field and unit test
  // --------------------------------------------------------------------------
  // The field is rnd(m, -(e + 1)) limited to 65,535, so Delta_p = 1 gives
  // 65,535 as the first pass reports
  logic s1_valid;
  carry_t s1;
  logic [4:0] field_shift;
  logic [16:0] field_sum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      s1.job   <= take_job;
      s1.layer <= take_layer;
      s1.delta <= take_delta;
      s1.unit  <= !take_delta.exp[7];
      s1.field <= '0;
    end
  end

  assign field_shift = $signed(s1.delta.exp) < -8'sd17 ? 5'd17 : 5'(-$signed(s1.delta.exp) - 8'sd1);
  assign field_sum   = {1'b0, s1.delta.mant} + (field_shift == '0 ? 17'd0 :
                                                 17'(17'd1 << (field_shift - 1'b1)));

  carry_t s1_out;

  always_comb begin
    s1_out = s1;
    if (s1.unit) s1_out.field = s1.delta.mant == '0 ? 16'd0 : 16'hffff;
    else if (field_shift >= 5'd17) s1_out.field = '0;
    else s1_out.field = 16'(field_sum >> field_shift);
  end

  // --------------------------------------------------------------------------
  // 2 to 15: inverse square root
  // --------------------------------------------------------------------------
  logic                     root_valid;
  logic    [CarryWidth-1:0] root_bits;
  carry_t                   root_carry;
  ufloat_t                  root;
  logic                     root_zero;

  zm_rsqrt #(
      .TAG_WIDTH(CarryWidth)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s1_valid),
      .in_tag   (s1_out),
      .in_value (s1.delta),
      .out_valid(root_valid),
      .out_tag  (root_bits),
      .out_value(root),
      .out_zero (root_zero)
  );

  assign root_carry = carry_t'(root_bits);

  // --------------------------------------------------------------------------
  // 16: product of Delta and its inverse square root
  // --------------------------------------------------------------------------
  logic               m_valid;
  carry_t             m_carry;
  logic        [31:0] m_product;
  logic signed [ 9:0] m_exp;
  logic               m_zero;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= root_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (root_valid) begin
      m_carry   <= root_carry;
      m_product <= root_carry.delta.mant * root.mant;
      m_exp     <= 10'($signed(root_carry.delta.exp)) + 10'($signed(root.exp));
      m_zero    <= root_zero || root_carry.delta.mant == '0 || root.mant == '0;
    end
  end

  // --------------------------------------------------------------------------
  // 17: fmul rounding
  // --------------------------------------------------------------------------
  logic               n_valid;
  carry_t             n_carry;
  logic        [15:0] n_mant;
  logic signed [ 9:0] n_exp;
  logic        [16:0] round_mant;
  logic signed [ 9:0] round_exp;

  always_comb begin
    if (m_product[31]) begin
      round_mant = 17'((33'(m_product) + 33'h8000) >> 16);
      round_exp  = m_exp + 10'sd1;
    end else begin
      round_mant = 17'((33'(m_product) + 33'h4000) >> 15);
      round_exp  = m_exp;
    end
    if (round_mant[16]) begin
      round_mant = 17'h08000;
      round_exp  = round_exp + 10'sd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      n_valid <= 1'b0;
    end else begin
      n_valid <= m_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_valid) begin
      n_carry <= m_carry;
      if (m_zero || round_exp < -10'sd128) begin
        n_mant <= '0;
        n_exp  <= '0;
      end else if (round_exp > 10'sd127) begin
        n_mant <= 16'hffff;
        n_exp  <= 10'sd127;
      end else begin
        n_mant <= round_mant[15:0];
        n_exp  <= round_exp;
      end
    end
  end

  // --------------------------------------------------------------------------
  // 18: fix to unsigned Q1.15 and table write
  // --------------------------------------------------------------------------
  logic [15:0] scale;
  logic [ 4:0] scale_shift;
  logic [16:0] scale_sum;

  assign scale_shift = n_exp < -10'sd17 ? 5'd17 : 5'(-n_exp);
  assign scale_sum   = {1'b0, n_mant} + (scale_shift == '0 ? 17'd0 :
                                         17'(17'd1 << (scale_shift - 1'b1)));

  always_comb begin
    if (n_carry.unit) scale = UnitScale;
    else if (n_exp > 10'sd0 || (n_exp == 10'sd0 && n_mant[15])) scale = 16'h7fff;
    else if (scale_shift >= 5'd17) scale = '0;
    else if (scale_sum >> scale_shift > 17'h07fff) scale = 16'h7fff;
    else scale = 16'(scale_sum >> scale_shift);
  end

  scale_entry_t write_data;
  logic [EntryBits-1:0] read_bits;

  assign write_data.scale = scale;
  assign write_data.field = n_carry.field;
  assign write_valid      = n_valid;
  assign write_job        = n_carry.job;
  assign write_layer      = n_carry.layer;

  zm_ram_1r1w #(
      .DEPTH(TableDepth),
      .WIDTH(EntryBits)
  ) u_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (n_valid),
      .wr_addr({n_carry.job, n_carry.layer}),
      .wr_data(write_data),
      .rd_en  (read_valid),
      .rd_addr({read_job, read_layer}),
      .rd_data(read_bits)
  );

  assign read_data = scale_entry_t'(read_bits);

  logic unused_carry;
  assign unused_carry = ^n_carry.delta;

endmodule
