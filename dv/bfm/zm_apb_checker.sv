// ============================================================================
// zm_apb_checker.sv : APB4 transfer assertions
// ============================================================================

module zm_apb_checker #(
    parameter int unsigned ADDR_WIDTH = 12,
    parameter int unsigned DATA_WIDTH = 32
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  ADDR_WIDTH-1:0] paddr,
    input logic [  DATA_WIDTH-1:0] pwdata,
    input logic [DATA_WIDTH/8-1:0] pstrb,
    input logic [             2:0] pprot,
    input logic                    pready,
    input logic [  DATA_WIDTH-1:0] prdata,
    input logic                    pslverr
);

  logic [ADDR_WIDTH+DATA_WIDTH+DATA_WIDTH/8+3:0] request;
  assign request = {pwrite, paddr, pwdata, pstrb, pprot};

  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({psel, penable}))
  else $error("%m: PSEL or PENABLE unknown");

  setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("%m: setup phase not followed by access phase");

  enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("%m: PENABLE without PSEL");

  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !(penable && pready) |=> $stable(
      request
  ))
  else $error("%m: request changed inside a transfer");

  access_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable)
  else $error("%m: transfer dropped before PREADY");

  response_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
  else $error("%m: PREADY unknown in the access phase");

  read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite |-> !$isunknown(
      {prdata, pslverr}
  ))
  else $error("%m: read data or PSLVERR unknown");

  write_strobe_zero_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == '0)
  else $error("%m: PSTRB set on a read");

endmodule
