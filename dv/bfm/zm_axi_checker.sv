// ============================================================================
// zm_axi_checker.sv : AXI4 channel handshake and burst assertions
// ============================================================================

module zm_axi_checker #(
    parameter int unsigned ADDR_WIDTH = 64,
    parameter int unsigned DATA_WIDTH = 512,
    parameter int unsigned ID_WIDTH   = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                    awvalid,
    input logic                    awready,
    input logic [    ID_WIDTH-1:0] awid,
    input logic [  ADDR_WIDTH-1:0] awaddr,
    input logic [             7:0] awlen,
    input logic [             2:0] awsize,
    input logic [             1:0] awburst,
    input logic                    wvalid,
    input logic                    wready,
    input logic [  DATA_WIDTH-1:0] wdata,
    input logic [DATA_WIDTH/8-1:0] wstrb,
    input logic                    wlast,
    input logic                    bvalid,
    input logic                    bready,
    input logic [    ID_WIDTH-1:0] bid,
    input logic [             1:0] bresp,

    input logic                  arvalid,
    input logic                  arready,
    input logic [  ID_WIDTH-1:0] arid,
    input logic [ADDR_WIDTH-1:0] araddr,
    input logic [           7:0] arlen,
    input logic [           2:0] arsize,
    input logic [           1:0] arburst,
    input logic                  rvalid,
    input logic                  rready,
    input logic [  ID_WIDTH-1:0] rid,
    input logic [DATA_WIDTH-1:0] rdata,
    input logic [           1:0] rresp,
    input logic                  rlast
);

  localparam int unsigned MaxSize = $clog2(DATA_WIDTH / 8);

  // --------------------------------------------------------------------------
  // Burst geometry
  // --------------------------------------------------------------------------
  function automatic logic crosses_4k(input logic [ADDR_WIDTH-1:0] addr, input logic [7:0] len,
                                      input logic [2:0] size);
    logic [ADDR_WIDTH:0] first;
    logic [ADDR_WIDTH:0] last;
    first = {1'b0, addr} >> size << size;
    last  = first + (({{ADDR_WIDTH - 7{1'b0}}, len} + 1) << size) - 1;
    return (first >> 12) != (last >> 12);
  endfunction

  // --------------------------------------------------------------------------
  // Valid held until ready, payload stable while stalled
  // --------------------------------------------------------------------------
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("%m: AW changed while stalled");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("%m: W changed while stalled");

  b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else $error("%m: B changed while stalled");

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("%m: AR changed while stalled");

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("%m: R changed while stalled");

  // --------------------------------------------------------------------------
  // Control known and bursts legal
  // --------------------------------------------------------------------------
  valids_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, bready, arvalid, rready, awready, wready, bvalid, arready, rvalid}
  ))
  else $error("%m: handshake signal unknown");

  aw_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awburst != 2'b11 && awsize <= 3'(MaxSize)
                && !(awburst == 2'b01 && crosses_4k(
      awaddr, awlen, awsize
  )))
  else $error("%m: illegal AW burst");

  ar_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> arburst != 2'b11 && arsize <= 3'(MaxSize)
                && !(arburst == 2'b01 && crosses_4k(
      araddr, arlen, arsize
  )))
  else $error("%m: illegal AR burst");

endmodule
