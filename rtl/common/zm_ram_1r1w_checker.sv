// ============================================================================
// zm_ram_1r1w_checker.sv : 1R1W RAM address and control assertions
// ============================================================================

module zm_ram_1r1w_checker #(
    parameter int unsigned DEPTH = 256
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({wr_en, rd_en}))
  else $error("zm_ram_1r1w: unknown enable");

  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("zm_ram_1r1w: write address %0d outside depth %0d", wr_addr, DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("zm_ram_1r1w: read address %0d outside depth %0d", rd_addr, DEPTH);

endmodule

bind zm_ram_1r1w zm_ram_1r1w_checker #(
    .DEPTH(DEPTH)
) u_zm_ram_1r1w_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
