// ============================================================================
// zm_prec_store.sv : downlink weight store, two slot banks
// ============================================================================

module zm_prec_store
  import zm_pkg::*;
  import zm_prec_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // Row writes from the weight stream
    input logic                      write_valid,
    input logic                      write_bank,
    input logic      [ PrbWidth-1:0] write_prb,
    input logic      [ AntWidth-1:0] write_antenna,
    input cplx16_t   [NUM_LAYER-1:0] write_row,
    input prb_info_t                 write_info,

    // Word reads of one antenna group
    input  logic                                                    read_valid,
    input  logic                                                    read_bank,
    input  logic    [                  PrbWidth-1:0]                read_prb,
    input  logic    [$clog2(NUM_ANT/AntPerBeat)-1:0]                read_group,
    output cplx16_t [                AntPerBeat-1:0][NUM_LAYER-1:0] read_word,

    // PRB entries, read one cycle ahead of use
    input  logic                     info_bank,
    input  logic      [PrbWidth-1:0] info_prb,
    output prb_info_t                info_data,

    output logic [1:0] bank_read,
    output logic [1:0] bank_write
);

  localparam int unsigned Groups = NUM_ANT / AntPerBeat;
  localparam int unsigned Depth = NumPrb * Groups;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned RowWidth = NUM_LAYER * CplxWidth;
  localparam int unsigned LaneWidth = $clog2(AntPerBeat);

  // --------------------------------------------------------------------------
  // Write staging
  // --------------------------------------------------------------------------
  logic                      staged_valid;
  logic                      staged_bank;
  logic      [ RowWidth-1:0] staged_row;
  logic      [ PrbWidth-1:0] staged_prb;
  prb_info_t                 staged_info;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_valid <= 1'b0;
    end else begin
      staged_valid <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      staged_bank <= write_bank;
      staged_row <= write_row;
      staged_prb <= write_prb;
      staged_info <= write_info;
    end
  end

  // --------------------------------------------------------------------------
  // Weight banks, one RAM per antenna lane
  // --------------------------------------------------------------------------
  logic [AddrWidth-1:0] read_addr;
  logic [AddrWidth-1:0] write_addr;
  logic                 read_valid_q;
  logic                 read_bank_q;
  logic                 read_bank_late;
  logic [ RowWidth-1:0] lane_data     [2][AntPerBeat];

  assign read_addr  = AddrWidth'(read_prb * Groups) + AddrWidth'(read_group);
  assign write_addr = AddrWidth'(write_prb * Groups) + AddrWidth'(write_antenna[AntWidth-1:LaneWidth]);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic read_hit;
    logic write_hit;

    assign read_hit      = read_valid && read_bank == 1'(b);
    assign write_hit     = write_valid && write_bank == 1'(b);
    assign bank_read[b]  = read_hit;
    assign bank_write[b] = write_hit;

    for (genvar a = 0; a < AntPerBeat; a++) begin : g_lane
      logic                 lane_write;
      logic                 ram_en_q;
      logic                 ram_we_q;
      logic [AddrWidth-1:0] ram_addr_q;

      assign lane_write = write_hit && write_antenna[LaneWidth-1:0] == LaneWidth'(a);

      // Each lane registers its own RAM controls, loaded on its own write
      // select, so synthesis keeps one copy per lane. A shared address drove
      // the 160 macros of a bank from one gate.
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          ram_en_q <= 1'b0;
        end else begin
          ram_en_q <= read_hit || lane_write;
        end
      end

      always_ff @(posedge clk) begin
        if (read_hit || lane_write) begin
          ram_we_q   <= !read_hit;
          ram_addr_q <= read_hit ? read_addr : write_addr;
        end
      end

      // A bank is written only while it loads and read only while it is active
      zm_ram_sp #(
          .DEPTH(Depth),
          .WIDTH(RowWidth)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (ram_en_q),
          .we   (ram_we_q),
          .addr (ram_addr_q),
          .wdata(staged_row),
          .rdata(lane_data[b][a])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_bank_q <= read_bank;
    end
    if (read_valid_q) begin
      read_bank_late <= read_bank_q;
    end
  end

  always_comb begin
    for (int a = 0; a < AntPerBeat; a++) begin
      read_word[a] = lane_data[read_bank_late][a];
    end
  end

  // --------------------------------------------------------------------------
  // PRB entries
  // --------------------------------------------------------------------------
  prb_info_t info_bank_data[2];
  logic      info_bank_q;

  for (genvar b = 0; b < 2; b++) begin : g_info
    zm_ram_1r1w #(
        .DEPTH(NumPrb),
        .WIDTH($bits(prb_info_t))
    ) u_info (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (staged_valid && staged_bank == 1'(b)),
        .wr_addr(staged_prb),
        .wr_data(staged_info),
        .rd_en  (1'b1),
        .rd_addr(info_prb),
        .rd_data(info_bank_data[b])
    );
  end

  always_ff @(posedge clk) begin
    info_bank_q <= info_bank;
  end

  assign info_data = info_bank_data[info_bank_q];

endmodule
