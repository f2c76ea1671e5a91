// ============================================================================
// zm_ram_sp_checker.sv : single-port RAM address and control assertions
// ============================================================================

module zm_ram_sp_checker #(
    parameter int unsigned DEPTH = 256
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en))
  else $error("zm_ram_sp: unknown enable");

  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown({we, addr}))
  else $error("zm_ram_sp: unknown write flag or address");

  assert property (@(posedge clk) disable iff (!rst_n) en |-> 32'(addr) < DEPTH)
  else $error("zm_ram_sp: address %0d outside depth %0d", addr, DEPTH);

endmodule

bind zm_ram_sp zm_ram_sp_checker #(
    .DEPTH(DEPTH)
) u_zm_ram_sp_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (en),
    .we   (we),
    .addr (addr)
);
