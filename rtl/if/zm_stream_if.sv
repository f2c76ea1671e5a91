// ============================================================================
// zm_stream_if.sv : valid/ready stream between units
// ============================================================================

interface zm_stream_if #(
  parameter type payload_t = logic [31:0]
) (
  input logic clk,
  input logic rst_n
);

  logic     valid;
  logic     ready;
  logic     last;
  payload_t data;

  modport source (
    input  clk,
    input  rst_n,
    output valid,
    output last,
    output data,
    input  ready
  );

  modport sink (
    input  clk,
    input  rst_n,
    input  valid,
    input  last,
    input  data,
    output ready
  );

  modport monitor (
    input clk,
    input rst_n,
    input valid,
    input last,
    input data,
    input ready
  );

endinterface
