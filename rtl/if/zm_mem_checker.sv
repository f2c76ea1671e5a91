// ============================================================================
// zm_mem_checker.sv : request and return rules of every RAM port
// ============================================================================

interface zm_mem_checker #(
  parameter int unsigned ADDR_WIDTH = 1
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  req,
  input logic                  gnt,
  input logic                  write,
  input logic [ADDR_WIDTH-1:0] addr,
  input logic                  rvalid
);

  localparam int unsigned CountWidth = 16;

  logic [CountWidth-1:0] pending_reads;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_reads <= '0;
    end else begin
      pending_reads <= pending_reads + CountWidth'(req && gnt && !write) - CountWidth'(rvalid);
    end
  end

  // Control known out of reset
  a_req_known: assert property (
    @(posedge clk) disable iff (!rst_n) !$isunknown(req) && !$isunknown(rvalid)
  );

  a_request_known: assert property (
    @(posedge clk) disable iff (!rst_n) req |-> !$isunknown(write) && !$isunknown(addr)
  );

  // Read data only for granted reads. A responder may hold gnt high while
  // idle, as a ready, so only a granted request counts.
  a_rvalid_requested: assert property (
    @(posedge clk) disable iff (!rst_n) rvalid |-> pending_reads != '0 || (req && gnt && !write)
  );

endinterface

bind zm_mem_if zm_mem_checker #(
  .ADDR_WIDTH($bits(addr))
) u_mem_checker (
  .clk   (clk),
  .rst_n (rst_n),
  .req   (req),
  .gnt   (gnt),
  .write (write),
  .addr  (addr),
  .rvalid(rvalid)
);
