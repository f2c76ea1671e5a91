// ============================================================================
// zm_ingest_store.sv : slot store banks, exponent store and ports
// ============================================================================

module zm_ingest_store
  import zm_pkg::*;
  import zm_ingest_pkg::*;
#(
    parameter int unsigned NUM_ANT        = 64,
    parameter int unsigned NUM_SUBCARRIER = NumSubcarrier
) (
    input logic clk,
    input logic rst_n,

    input logic                          write_valid,
    input beat_write_t                   write_beat,
    input logic        [  AxisWidth-1:0] write_data     [NumRegion],
    input logic        [  NumRegion-1:0] region_released,
    input logic                          open_valid,
    input logic        [RegionWidth-1:0] open_region,

    zm_mem_if.responder ant_rd,
    zm_mem_if.responder exp_rd,
    zm_mem_if.responder mf_wr,
    zm_mem_if.responder mf_rd,
    zm_mem_if.responder fb_mf_rd,
    zm_mem_if.responder soft_wr,
    zm_mem_if.responder soft_rd
);

  localparam int unsigned NumGroup = NUM_ANT / AntPerBeat;
  localparam int unsigned NumPrbParam = NUM_SUBCARRIER / ScPerPrb;
  localparam int unsigned RowWidth = $clog2(NUM_SUBCARRIER);
  localparam int unsigned ExpDepth = NumRegion * NumPrbParam;
  localparam int unsigned ExpAddrWidth = $clog2(ExpDepth);

  function automatic logic [RegionWidth-1:0] region_of(input logic buffer,
                                                       input logic [SymbolWidth-1:0] symbol);
    return buffer ? RegionWidth'(NumSymbol) + RegionWidth'(symbol) : RegionWidth'(symbol);
  endfunction

  // Readers of the antenna samples and exponents are held off a region that
  // the ingest may be writing, so the two never meet on one macro.
  function automatic logic region_readable(input logic [RegionWidth-1:0] region);
    return !region_released[region] && !(open_valid && open_region == region);
  endfunction

  // --------------------------------------------------------------------------
  // Request decode
  // --------------------------------------------------------------------------
  slot_beat_addr_t                   ant_addr;
  slot_exp_addr_t                    exp_addr;
  slot_row_addr_t                    mf_wr_addr;
  slot_row_addr_t                    mf_rd_addr;
  slot_row_addr_t                    fb_mf_rd_addr;
  slot_row_addr_t                    soft_wr_addr;
  slot_row_addr_t                    soft_rd_addr;
  logic            [RegionWidth-1:0] ant_region;
  logic            [RegionWidth-1:0] exp_region;
  logic            [RegionWidth-1:0] mf_wr_region;
  logic            [RegionWidth-1:0] mf_rd_region;
  logic            [RegionWidth-1:0] fb_mf_rd_region;
  logic            [RegionWidth-1:0] soft_wr_region;
  logic            [RegionWidth-1:0] soft_rd_region;

  assign ant_addr = slot_beat_addr_t'(ant_rd.addr);
  assign exp_addr = slot_exp_addr_t'(exp_rd.addr);
  assign mf_wr_addr = slot_row_addr_t'(mf_wr.addr);
  assign mf_rd_addr = slot_row_addr_t'(mf_rd.addr);
  assign fb_mf_rd_addr = slot_row_addr_t'(fb_mf_rd.addr);
  assign soft_wr_addr = slot_row_addr_t'(soft_wr.addr);
  assign soft_rd_addr = slot_row_addr_t'(soft_rd.addr);

  assign ant_region = region_of(ant_addr.buffer, ant_addr.symbol);
  assign exp_region = region_of(exp_addr.buffer, exp_addr.symbol);
  assign mf_wr_region = region_of(mf_wr_addr.buffer, mf_wr_addr.symbol);
  assign mf_rd_region = region_of(mf_rd_addr.buffer, mf_rd_addr.symbol);
  assign fb_mf_rd_region = region_of(fb_mf_rd_addr.buffer, fb_mf_rd_addr.symbol);
  assign soft_wr_region = region_of(soft_wr_addr.buffer, soft_wr_addr.symbol);
  assign soft_rd_region = region_of(soft_rd_addr.buffer, soft_rd_addr.symbol);

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  // Writes win over reads of the same bank
  assign exp_rd.gnt = rst_n && exp_rd.req && !exp_rd.write && region_readable(exp_region);
  assign ant_rd.gnt = rst_n && ant_rd.req && !ant_rd.write && region_readable(ant_region);
  assign mf_wr.gnt = rst_n && mf_wr.req && mf_wr.write;
  assign mf_rd.gnt = rst_n && mf_rd.req && !mf_rd.write &&
      !(mf_wr.gnt && mf_wr_region == mf_rd_region);
  // The feedback context reads another buffer in normal operation, so its
  // port simply yields to both first-pass ports
  assign fb_mf_rd.gnt = rst_n && fb_mf_rd.req && !fb_mf_rd.write &&
      !(mf_wr.gnt && mf_wr_region == fb_mf_rd_region) &&
      !(mf_rd.gnt && mf_rd_region == fb_mf_rd_region);
  assign soft_wr.gnt = rst_n && soft_wr.req && soft_wr.write;
  assign soft_rd.gnt = rst_n && soft_rd.req && !soft_rd.write &&
      !(soft_wr.gnt && soft_wr_region == soft_rd_region);

  // --------------------------------------------------------------------------
  // Accepted requests
  // --------------------------------------------------------------------------
  logic                              ant_valid1;
  logic       [     RegionWidth-1:0] ant_region1;
  logic       [SampleGroupWidth-1:0] ant_group1;
  logic       [        RowWidth-1:0] ant_row1;
  logic                              exp_valid1;
  logic       [     RegionWidth-1:0] exp_region1;
  logic       [        PrbWidth-1:0] exp_prb1;
  logic                              mf_wr_valid1;
  logic       [     RegionWidth-1:0] mf_wr_region1;
  logic       [        RowWidth-1:0] mf_wr_row1;
  mf_word_t                          mf_wr_data1;
  logic                              mf_rd_valid1;
  logic       [     RegionWidth-1:0] mf_rd_region1;
  logic       [        RowWidth-1:0] mf_rd_row1;
  logic                              fb_mf_rd_valid1;
  logic       [     RegionWidth-1:0] fb_mf_rd_region1;
  logic       [        RowWidth-1:0] fb_mf_rd_row1;
  logic                              soft_wr_valid1;
  logic       [     RegionWidth-1:0] soft_wr_region1;
  logic       [        RowWidth-1:0] soft_wr_row1;
  soft_word_t                        soft_wr_data1    [NumRegion];
  logic                              soft_rd_valid1;
  logic       [     RegionWidth-1:0] soft_rd_region1;
  logic       [        RowWidth-1:0] soft_rd_row1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ant_valid1      <= 1'b0;
      exp_valid1      <= 1'b0;
      mf_wr_valid1    <= 1'b0;
      mf_rd_valid1    <= 1'b0;
      fb_mf_rd_valid1 <= 1'b0;
      soft_wr_valid1  <= 1'b0;
      soft_rd_valid1  <= 1'b0;
    end else begin
      ant_valid1      <= ant_rd.gnt;
      exp_valid1      <= exp_rd.gnt;
      mf_wr_valid1    <= mf_wr.gnt;
      mf_rd_valid1    <= mf_rd.gnt;
      fb_mf_rd_valid1 <= fb_mf_rd.gnt;
      soft_wr_valid1  <= soft_wr.gnt;
      soft_rd_valid1  <= soft_rd.gnt;
    end
  end

  always_ff @(posedge clk) begin
    ant_region1      <= ant_region;
    ant_group1       <= ant_addr.group;
    ant_row1         <= RowWidth'(ant_addr.subcarrier);
    exp_region1      <= exp_region;
    exp_prb1         <= exp_addr.prb;
    mf_wr_region1    <= mf_wr_region;
    mf_wr_row1       <= RowWidth'(mf_wr_addr.subcarrier);
    mf_wr_data1      <= mf_wr.wdata;
    mf_rd_region1    <= mf_rd_region;
    mf_rd_row1       <= RowWidth'(mf_rd_addr.subcarrier);
    fb_mf_rd_region1 <= fb_mf_rd_region;
    fb_mf_rd_row1    <= RowWidth'(fb_mf_rd_addr.subcarrier);
    soft_wr_region1  <= soft_wr_region;
    soft_wr_row1     <= RowWidth'(soft_wr_addr.subcarrier);
    soft_rd_region1  <= soft_rd_region;
    soft_rd_row1     <= RowWidth'(soft_rd_addr.subcarrier);
  end

  // Each soft-symbol bank has its own copy of the write data, so that no
  // register drives the data pins of every soft-symbol macro
  for (genvar r = 0; r < NumRegion; r++) begin : g_soft_data
    always_ff @(posedge clk) begin
      if (soft_wr.gnt && soft_wr_region == RegionWidth'(r)) begin
        soft_wr_data1[r] <= soft_wr.wdata;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Symbol regions
  // --------------------------------------------------------------------------
  logic [       AxisWidth-1:0] ant_rdata   [NumRegion] [SampleGroups];
  logic [       AxisWidth-1:0] ant_selected[NumRegion];
  logic [     MfWordWidth-1:0] mf_rdata    [NumRegion];
  logic [   SoftWordWidth-1:0] soft_rdata  [NumRegion];
  logic [SampleGroupWidth-1:0] ant_group2;

  always_ff @(posedge clk) ant_group2 <= ant_group1;

  for (genvar r = 0; r < NumRegion; r++) begin : g_region

    for (genvar g = 0; g < NumGroup; g++) begin : g_group
      logic write_hit;
      logic read_hit;

      assign write_hit = write_valid && write_beat.region == RegionWidth'(r) &&
          write_beat.group == SampleGroupWidth'(g);
      assign read_hit = ant_valid1 && ant_region1 == RegionWidth'(r) &&
          ant_group1 == SampleGroupWidth'(g);

      zm_ram_sp #(
          .DEPTH(NUM_SUBCARRIER),
          .WIDTH(AxisWidth)
      ) u_ant (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (write_hit || read_hit),
          .we   (write_hit),
          .addr (write_hit ? RowWidth'(write_beat.subcarrier) : ant_row1),
          .wdata(write_data[r]),
          .rdata(ant_rdata[r][g])
      );
    end

    for (genvar g = NumGroup; g < SampleGroups; g++) begin : g_absent
      assign ant_rdata[r][g] = '0;
    end

    assign ant_selected[r] = ant_rdata[r][ant_group2];

    // Matched-filter bank
    logic mf_write_hit;
    logic mf_read_hit;
    logic fb_mf_read_hit;
    logic [RowWidth-1:0] mf_row;

    assign mf_write_hit = mf_wr_valid1 && mf_wr_region1 == RegionWidth'(r);
    assign mf_read_hit = mf_rd_valid1 && mf_rd_region1 == RegionWidth'(r);
    assign fb_mf_read_hit = fb_mf_rd_valid1 && fb_mf_rd_region1 == RegionWidth'(r);
    assign mf_row = mf_write_hit ? mf_wr_row1 : (mf_read_hit ? mf_rd_row1 : fb_mf_rd_row1);

    zm_ram_sp #(
        .DEPTH(NUM_SUBCARRIER),
        .WIDTH(MfWordWidth)
    ) u_mf (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (mf_write_hit || mf_read_hit || fb_mf_read_hit),
        .we   (mf_write_hit),
        .addr (mf_row),
        .wdata(mf_wr_data1),
        .rdata(mf_rdata[r])
    );

    // Soft-symbol bank
    logic soft_write_hit;
    logic soft_read_hit;

    assign soft_write_hit = soft_wr_valid1 && soft_wr_region1 == RegionWidth'(r);
    assign soft_read_hit  = soft_rd_valid1 && soft_rd_region1 == RegionWidth'(r);

    zm_ram_sp #(
        .DEPTH(NUM_SUBCARRIER),
        .WIDTH(SoftWordWidth)
    ) u_soft (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (soft_write_hit || soft_read_hit),
        .we   (soft_write_hit),
        .addr (soft_write_hit ? soft_wr_row1 : soft_rd_row1),
        .wdata(soft_wr_data1[r]),
        .rdata(soft_rdata[r])
    );

  end

  // --------------------------------------------------------------------------
  // Exponent store
  // --------------------------------------------------------------------------
  logic                     exp_valid2;
  logic [ExpIndexWidth-1:0] exp_base2;
  logic [     PrbWidth-1:0] exp_prb2;
  logic [GroupExpWidth-1:0] exp_rdata      [SampleGroups];
  logic [ ExpWordWidth-1:0] exp_word3;
  logic [ ExpWordWidth-1:0] exp_word4;
  logic                     exp_valid3;
  logic                     exp_valid4;
  logic [ ExpAddrWidth-1:0] exp_read_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_valid2 <= 1'b0;
    end else begin
      exp_valid2 <= exp_valid1;
    end
  end

  always_ff @(posedge clk) begin
    exp_base2 <= ExpIndexWidth'(exp_region1) * ExpIndexWidth'(NumPrbParam);
    exp_prb2  <= exp_prb1;
  end

  assign exp_read_index = ExpAddrWidth'(exp_base2 + ExpIndexWidth'(exp_prb2));

  for (genvar g = 0; g < NumGroup; g++) begin : g_exp
    zm_ram_1r1w #(
        .DEPTH(ExpDepth),
        .WIDTH(GroupExpWidth)
    ) u_exp (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (write_valid && write_beat.exp_write && write_beat.group == SampleGroupWidth'(g)),
        .wr_addr(ExpAddrWidth'(write_beat.exp_index)),
        .wr_data(write_beat.exponent),
        .rd_en  (exp_valid2),
        .rd_addr(exp_read_index),
        .rd_data(exp_rdata[g])
    );
  end

  for (genvar g = NumGroup; g < SampleGroups; g++) begin : g_exp_absent
    assign exp_rdata[g] = '0;
  end

  always_comb begin
    exp_word3 = '0;
    for (int g = 0; g < NumGroup; g++) begin
      exp_word3[g*GroupExpWidth+:GroupExpWidth] = exp_rdata[g];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_valid3 <= 1'b0;
      exp_valid4 <= 1'b0;
    end else begin
      exp_valid3 <= exp_valid2;
      exp_valid4 <= exp_valid3;
    end
  end

  always_ff @(posedge clk) begin
    exp_word4 <= exp_word3;
  end

  assign exp_rd.rvalid = exp_valid4;
  assign exp_rd.rdata  = exp_word4;

  // --------------------------------------------------------------------------
  // Read returns
  // --------------------------------------------------------------------------
  logic                   ant_valid2;
  logic [RegionWidth-1:0] ant_region2;
  logic                   mf_rd_valid2;
  logic [RegionWidth-1:0] mf_rd_region2;
  logic                   fb_mf_rd_valid2;
  logic [RegionWidth-1:0] fb_mf_rd_region2;
  logic                   soft_rd_valid2;
  logic [RegionWidth-1:0] soft_rd_region2;
  logic                   ant_valid4;
  logic [  AxisWidth-1:0] ant_data4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ant_valid2      <= 1'b0;
      mf_rd_valid2    <= 1'b0;
      fb_mf_rd_valid2 <= 1'b0;
      soft_rd_valid2  <= 1'b0;
    end else begin
      ant_valid2      <= ant_valid1;
      mf_rd_valid2    <= mf_rd_valid1;
      fb_mf_rd_valid2 <= fb_mf_rd_valid1;
      soft_rd_valid2  <= soft_rd_valid1;
    end
  end

  always_ff @(posedge clk) begin
    ant_region2      <= ant_region1;
    mf_rd_region2    <= mf_rd_region1;
    fb_mf_rd_region2 <= fb_mf_rd_region1;
    soft_rd_region2  <= soft_rd_region1;
  end

  zm_ingest_read_mux #(
      .WIDTH(AxisWidth)
  ) u_ant_mux (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ant_valid2),
      .in_region(ant_region2),
      .in_data  (ant_selected),
      .out_valid(ant_valid4),
      .out_data (ant_data4)
  );

  assign ant_rd.rvalid = ant_valid4;
  assign ant_rd.rdata  = ant_data4;

  zm_ingest_read_mux #(
      .WIDTH(MfWordWidth)
  ) u_mf_mux (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mf_rd_valid2),
      .in_region(mf_rd_region2),
      .in_data  (mf_rdata),
      .out_valid(mf_rd.rvalid),
      .out_data (mf_rd.rdata)
  );

  // Each bank serves one reader per cycle, so both mf readers share the
  // bank outputs and each selects its own region
  zm_ingest_read_mux #(
      .WIDTH(MfWordWidth)
  ) u_fb_mf_mux (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fb_mf_rd_valid2),
      .in_region(fb_mf_rd_region2),
      .in_data  (mf_rdata),
      .out_valid(fb_mf_rd.rvalid),
      .out_data (fb_mf_rd.rdata)
  );

  zm_ingest_read_mux #(
      .WIDTH(SoftWordWidth)
  ) u_soft_mux (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (soft_rd_valid2),
      .in_region(soft_rd_region2),
      .in_data  (soft_rdata),
      .out_valid(soft_rd.rvalid),
      .out_data (soft_rd.rdata)
  );

  // --------------------------------------------------------------------------
  // Write-only ports
  // --------------------------------------------------------------------------
  assign mf_wr.rvalid   = 1'b0;
  assign mf_wr.rdata    = '0;
  assign soft_wr.rvalid = 1'b0;
  assign soft_wr.rdata  = '0;

  logic unused_inputs;
  assign unused_inputs = ^{ant_rd.wdata, exp_rd.wdata, mf_rd.wdata, fb_mf_rd.wdata, soft_rd.wdata};

endmodule
