// ============================================================================
// zm_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module zm_ram_1r1w
  import zm_ram_pkg::*;
#(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------
  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam macro_e Kind = pick_macro(RegisterFileFirst, RegisterFileLast, DEPTH, WIDTH);
  localparam int unsigned MacroDepth = macro_depth(Kind, DEPTH);
  localparam int unsigned MacroWidth = macro_width(Kind, WIDTH);
  localparam int unsigned MacroAddr = $clog2(MacroDepth);
  localparam int unsigned Rows = tile_rows(Kind, DEPTH);
  localparam int unsigned Cols = tile_cols(Kind, WIDTH);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Cols * MacroWidth;

  if (DEPTH < 2) begin : g_depth_check
    $error("zm_ram_1r1w: DEPTH must be at least 2");
  end

  if (Kind == MACRO_FLOP) begin : g_flop

    // ------------------------------------------------------------------------
    // Flop array
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0] mem          [DEPTH];
    logic             unused_rst_n;

    assign unused_rst_n = rst_n;

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else begin : g_macro

    // ------------------------------------------------------------------------
    // Write staging
    // ------------------------------------------------------------------------
    // Writes reach the macros one cycle late and reads of the staged address
    // are served from the staging register. The read-during-write result
    // then never depends on the register file's own collision behaviour.
    logic                 stage_valid_q;
    logic [AddrWidth-1:0] stage_addr_q;
    logic [    WIDTH-1:0] stage_data_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid_q <= 1'b0;
      end else begin
        stage_valid_q <= wr_en;
      end
    end

    always_ff @(posedge clk) begin
      if (wr_en) begin
        stage_addr_q <= wr_addr;
        stage_data_q <= wr_data;
      end
    end

    // ------------------------------------------------------------------------
    // Address split
    // ------------------------------------------------------------------------
    logic [MacroAddr-1:0]   macro_waddr;
    logic [MacroAddr-1:0]   macro_raddr;
    logic [RowWidth-1:0]    write_row;
    logic [RowWidth-1:0]    read_row;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] tile_rdata [Rows];

    if (AddrWidth > MacroAddr) begin : g_rows
      assign macro_waddr = stage_addr_q[MacroAddr-1:0];
      assign macro_raddr = rd_addr[MacroAddr-1:0];
      assign write_row   = RowWidth'(stage_addr_q[AddrWidth-1:MacroAddr]);
      assign read_row    = RowWidth'(rd_addr[AddrWidth-1:MacroAddr]);
    end else begin : g_one_row
      assign macro_waddr = MacroAddr'(stage_addr_q);
      assign macro_raddr = MacroAddr'(rd_addr);
      assign write_row   = '0;
      assign read_row    = '0;
    end

    assign padded_wdata = PaddedWidth'(stage_data_q);

    // ------------------------------------------------------------------------
    // Tiles
    // ------------------------------------------------------------------------
    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_wen;
      logic row_ren;

      assign row_wen = stage_valid_q && (write_row == RowWidth'(r));
      assign row_ren = rd_en && (read_row == RowWidth'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;

        assign wd = padded_wdata[c*MacroWidth+:MacroWidth];
        assign tile_rdata[r][c*MacroWidth+:MacroWidth] = rd;

        if (Kind == MACRO_FILE_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd),
              .wen_in   (row_wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (Kind == MACRO_FILE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd),
              .wen_in   (row_wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_ren),
              .raddr_in (macro_raddr),
              .rdata_out(rd),
              .wen_in   (row_wen),
              .waddr_in (macro_waddr),
              .wdata_in (wd),
              .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    // ------------------------------------------------------------------------
    // Read return
    // ------------------------------------------------------------------------
    logic                read_q;
    logic                bypass_q;
    logic [RowWidth-1:0] read_row_q;
    logic [   WIDTH-1:0] side_data_q;
    logic [   WIDTH-1:0] macro_rdata;
    logic                bypass;

    assign bypass = rd_en && stage_valid_q && (rd_addr == stage_addr_q);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_q   <= 1'b0;
        bypass_q <= 1'b0;
      end else begin
        read_q   <= rd_en;
        bypass_q <= bypass;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_row_q <= read_row;
      end
    end

    assign macro_rdata = tile_rdata[read_row_q][WIDTH-1:0];

    // One side register serves both the staged-write bypass and the hold of
    // the last read result
    always_ff @(posedge clk) begin
      if (bypass) begin
        side_data_q <= stage_data_q;
      end else if (read_q) begin
        side_data_q <= rd_data;
      end
    end

    assign rd_data = (read_q && !bypass_q) ? macro_rdata : side_data_q;

  end

endmodule
