// ============================================================================
// zm_dft_flat.sv : zm_dft with flat ports for synthesis
// ============================================================================

`include "zm_flat_ports.svh"

module zm_dft_flat
  import zm_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_stream_valid,
    output logic      in_stream_ready,
    input  logic      in_stream_last,
    input  dft_beat_t in_stream_data,
    output logic      out_stream_valid,
    input  logic      out_stream_ready,
    output logic      out_stream_last,
    output dft_beat_t out_stream_data
);

  `ZM_FLAT_STREAM_IN(in_stream, in_stream, dft_beat_t)
  `ZM_FLAT_STREAM_OUT(out_stream, out_stream, dft_beat_t)

  zm_dft u_dft (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_stream (in_stream),
      .out_stream(out_stream)
  );

endmodule
