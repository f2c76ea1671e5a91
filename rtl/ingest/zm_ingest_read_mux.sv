// ============================================================================
// zm_ingest_read_mux.sv : two-level region select for slot store reads
// ============================================================================

module zm_ingest_read_mux
  import zm_pkg::*;
  import zm_ingest_pkg::*;
#(
    parameter int unsigned WIDTH = 512
) (
    input logic clk,
    input logic rst_n,

    input logic                   in_valid,
    input logic [RegionWidth-1:0] in_region,
    input logic [      WIDTH-1:0] in_data  [NumRegion],

    output logic             out_valid,
    output logic [WIDTH-1:0] out_data
);

  logic             half_valid;
  logic             half_buffer;
  logic [WIDTH-1:0] half_data   [NumSlotBuf];

  // --------------------------------------------------------------------------
  // Symbol select within each buffer
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < NumSlotBuf; buffer++) begin
      half_data[buffer] <= '0;
      for (int symbol = 0; symbol < NumSymbol; symbol++) begin
        if (in_region == RegionWidth'(buffer * NumSymbol + symbol)) begin
          half_data[buffer] <= in_data[buffer*NumSymbol+symbol];
        end
      end
    end
    half_buffer <= in_region >= RegionWidth'(NumSymbol);
  end

  // --------------------------------------------------------------------------
  // Buffer select
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    out_data <= half_data[half_buffer];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      half_valid <= in_valid;
      out_valid  <= half_valid;
    end
  end

endmodule
