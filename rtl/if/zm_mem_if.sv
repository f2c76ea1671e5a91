// ============================================================================
// zm_mem_if.sv : RAM port with in-order read return
// ============================================================================

interface zm_mem_if #(
  parameter int unsigned ADDR_WIDTH = 10,
  parameter int unsigned DATA_WIDTH = 32
) (
  input logic clk,
  input logic rst_n
);

  logic                  req;
  logic                  gnt;
  logic                  write;
  logic [ADDR_WIDTH-1:0] addr;
  logic [DATA_WIDTH-1:0] wdata;
  logic                  rvalid;
  logic [DATA_WIDTH-1:0] rdata;

  modport requester (
    input  clk,
    input  rst_n,
    output req,
    output write,
    output addr,
    output wdata,
    input  gnt,
    input  rvalid,
    input  rdata
  );

  modport responder (
    input  clk,
    input  rst_n,
    input  req,
    input  write,
    input  addr,
    input  wdata,
    output gnt,
    output rvalid,
    output rdata
  );

  modport monitor (
    input clk,
    input rst_n,
    input req,
    input write,
    input addr,
    input wdata,
    input gnt,
    input rvalid,
    input rdata
  );

endinterface
