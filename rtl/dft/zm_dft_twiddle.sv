// ============================================================================
// zm_dft_twiddle.sv : twiddle factor from three root tables
// ============================================================================

module zm_dft_twiddle (
    input  logic             clk,
    input  logic             rst_n,
    input  zm_dft_pkg::crt_t exponent,
    input  logic             inverse,
    output zm_pkg::cplx16_t  twiddle
);

  import zm_pkg::*;
  import zm_dft_pkg::*;
  import zm_dft_table_pkg::*;

  localparam int unsigned CmulLatency = 3;

  cplx16_t pow2_q;
  cplx16_t pow3_q;
  cplx16_t pow5_q;
  logic    inverse_q;
  cplx16_t partial;
  cplx16_t full;
  cplx16_t pow5_late;
  logic    inverse_late;

  // Table reads
  function automatic cplx16_t pow2_root(input logic [9:0] index);
    cplx16_t base;
    cplx16_t result;
    base = Pow2Root[index[7:0]];
    case (index[9:8])
      2'd0: result = base;
      2'd1: begin
        result.re = base.im;
        result.im = -base.re;
      end
      2'd2: begin
        result.re = -base.re;
        result.im = -base.im;
      end
      default: begin
        result.re = -base.im;
        result.im = base.re;
      end
    endcase
    return result;
  endfunction

  function automatic cplx16_t pow3_root(input logic [9:0] index);
    logic [8:0] mirror;
    mirror = 9'(10'd729 - index);
    if (index <= 10'd364) return Pow3Root[index[8:0]];
    return conjugate(Pow3Root[mirror[8:0]]);
  endfunction

  function automatic cplx16_t pow5_root(input logic [6:0] index);
    logic [5:0] mirror;
    mirror = 6'(7'd125 - index);
    if (index <= 7'd62) return Pow5Root[index[5:0]];
    return conjugate(Pow5Root[mirror[5:0]]);
  endfunction

  always_ff @(posedge clk) begin
    pow2_q    <= pow2_root(exponent.pow2);
    pow3_q    <= pow3_root(exponent.pow3);
    pow5_q    <= pow5_root(exponent.pow5);
    inverse_q <= inverse;
  end

  // Products
  zm_dft_cmul u_first (
      .clk    (clk),
      .a      (pow2_q),
      .b      (pow3_q),
      .product(partial)
  );

  zm_dft_delay #(
      .WIDTH(CplxWidth + 1),
      .DEPTH(CmulLatency)
  ) u_pow5_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data ({inverse_q, pow5_q}),
      .out_data({inverse_late, pow5_late})
  );

  zm_dft_cmul u_second (
      .clk    (clk),
      .a      (partial),
      .b      (pow5_late),
      .product(full)
  );

  logic inverse_final;

  zm_dft_delay #(
      .WIDTH(1),
      .DEPTH(CmulLatency)
  ) u_inverse_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (inverse_late),
      .out_data(inverse_final)
  );

  // Direction
  always_ff @(posedge clk) begin
    twiddle <= inverse_final ? conjugate(full) : full;
  end

endmodule
