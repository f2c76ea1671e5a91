// ============================================================================
// zm_ram_sp.sv : single-port RAM wrapper, flops or fakeram tiles
// ============================================================================

module zm_ram_sp
  import zm_ram_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------
  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam macro_e Kind = pick_macro(SinglePortFirst, SinglePortLast, DEPTH, WIDTH);
  localparam int unsigned MacroDepth = macro_depth(Kind, DEPTH);
  localparam int unsigned MacroWidth = macro_width(Kind, WIDTH);
  localparam int unsigned MacroAddr = $clog2(MacroDepth);
  localparam int unsigned Rows = tile_rows(Kind, DEPTH);
  localparam int unsigned Cols = tile_cols(Kind, WIDTH);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Cols * MacroWidth;

  if (DEPTH < 2) begin : g_depth_check
    $error("zm_ram_sp: DEPTH must be at least 2");
  end

  if (Kind == MACRO_FLOP) begin : g_flop

    // ------------------------------------------------------------------------
    // Flop array
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0] mem          [DEPTH];
    logic             unused_rst_n;

    assign unused_rst_n = rst_n;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macro

    // ------------------------------------------------------------------------
    // Address split
    // ------------------------------------------------------------------------
    logic [  MacroAddr-1:0] macro_addr;
    logic [   RowWidth-1:0] row;
    logic [   RowWidth-1:0] read_row_q;
    logic                   read_q;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] tile_rdata   [Rows];
    logic [      WIDTH-1:0] fresh_rdata;
    logic [      WIDTH-1:0] held_rdata;

    if (AddrWidth > MacroAddr) begin : g_rows
      assign macro_addr = addr[MacroAddr-1:0];
      assign row        = RowWidth'(addr[AddrWidth-1:MacroAddr]);
    end else begin : g_one_row
      assign macro_addr = MacroAddr'(addr);
      assign row        = '0;
    end

    assign padded_wdata = PaddedWidth'(wdata);

    // ------------------------------------------------------------------------
    // Tiles
    // ------------------------------------------------------------------------
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_ce;

      assign row_ce = en && (row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;

        assign wd = padded_wdata[c*MacroWidth+:MacroWidth];
        assign tile_rdata[r][c*MacroWidth+:MacroWidth] = rd;

        if (Kind == MACRO_RAM_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Kind == MACRO_RAM_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Kind == MACRO_RAM_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else if (Kind == MACRO_RAM_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wd),
              .rd_out (rd)
          );
        end
      end
    end

    // ------------------------------------------------------------------------
    // Read return
    // ------------------------------------------------------------------------
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_q <= 1'b0;
      end else begin
        read_q <= en && !we;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row;
      end
    end

    assign fresh_rdata = tile_rdata[read_row_q][WIDTH-1:0];

    // The macro output is only trusted in the cycle after a read, because a
    // write to the same tile may disturb it. Later cycles see the held copy.
    always_ff @(posedge clk) begin
      if (read_q) begin
        held_rdata <= fresh_rdata;
      end
    end

    assign rdata = read_q ? fresh_rdata : held_rdata;

  end

endmodule
