// ============================================================================
// tb_gram_mf.sv : Gram unit, channel store and matched filter together
// ============================================================================

module tb_gram_mf
  import zm_pkg::*;
  import zm_gram_pkg::*;
  import zm_mf_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
);

  localparam int unsigned MaxReq = 64;
  localparam int unsigned MaxRows = 1 << 14;
  localparam int unsigned Granules = 64;

  logic                              clk;
  logic                              rst_n;

  // --------------------------------------------------------------------------
  // Settings and images
  // --------------------------------------------------------------------------
  int unsigned                       setting       [string];
  int unsigned                       gram_count;
  int unsigned                       row_count;
  int unsigned                       mf_count;
  int unsigned                       expect_writes;
  logic        [$bits(gram_req_t):0] gram_req_mem  [ MaxReq];
  logic        [     AxiDataWidth:0] row_mem       [MaxRows];
  logic        [$bits(mf_req_t)-1:0] mf_req_mem    [ MaxReq];
  logic        [   AxiDataWidth-1:0] slot_mem      [int];
  logic        [   ExpWordWidth-1:0] exp_mem       [int];

  initial begin
    int file;
    string name;
    int unsigned value;
    int unsigned addr;
    logic [AxiDataWidth-1:0] data;
    file = $fopen("tb_config.txt", "r");
    while ($fscanf(file, "%s %d", name, value) == 2) setting[name] = value;
    $fclose(file);
    gram_count    = setting["gram_req"];
    row_count     = setting["rows"];
    mf_count      = setting["mf_req"];
    expect_writes = setting["writes"];
    $readmemh("gram_req.hex", gram_req_mem);
    $readmemh("rows.hex", row_mem);
    $readmemh("mf_req.hex", mf_req_mem);
    file = $fopen("slot.txt", "r");
    while ($fscanf(file, "%d %h", addr, data) == 2) slot_mem[addr] = data;
    $fclose(file);
    file = $fopen("exp.txt", "r");
    while ($fscanf(file, "%d %h", addr, data) == 2) exp_mem[addr] = data[ExpWordWidth-1:0];
    $fclose(file);
  end

  int unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------
  zm_stream_if #(
      .payload_t(gram_req_t)
  ) ul_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(rd_data_t)
  ) ul_rows (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(gram_req_t)
  ) dl_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(rd_data_t)
  ) dl_rows (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(gram_beat_t)
  ) gram_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(gram_beat_t)
  ) gram_dl_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(gram_beat_t)
  ) spill_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(gram_done_t)
  ) store_done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(mf_req_t)
  ) mf_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(
      .payload_t(mf_done_t)
  ) mf_done (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(StoreAddrWidth),
      .DATA_WIDTH(StoreWidth)
  ) store_write (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(StoreAddrWidth),
      .DATA_WIDTH(StoreWidth)
  ) store_read (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(SlotBeatAddrWidth),
      .DATA_WIDTH(AxiDataWidth)
  ) slot_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(SlotExpAddrWidth),
      .DATA_WIDTH(ExpWordWidth)
  ) exp_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(SlotRowAddrWidth),
      .DATA_WIDTH(MfWordWidth)
  ) mf_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_gram #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_gram (
      .clk       (clk),
      .rst_n     (rst_n),
      .dl_share  (4'd4),
      .ul_req    (ul_req),
      .ul_rows   (ul_rows),
      .dl_req    (dl_req),
      .dl_rows   (dl_rows),
      .ul_out    (gram_out),
      .spill_out (spill_out),
      .dl_out    (gram_dl_out),
      .chan_store(store_write),
      .store_done(store_done)
  );

  zm_mf_chan_store #(
      .NUM_ANT     (NUM_ANT),
      .NUM_GRANULES(Granules)
  ) u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_port(store_write),
      .read_port (store_read)
  );

  zm_mf #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_mf (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (mf_req),
      .slot_rd(slot_rd),
      .exp_rd (exp_rd),
      .chan_rd(store_read),
      .mf_wr  (mf_wr),
      .done   (mf_done)
  );

  // --------------------------------------------------------------------------
  // Gram side sources and sinks
  // --------------------------------------------------------------------------
  int unsigned req_index = 0;
  int unsigned row_index = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      req_index <= req_index + 32'(ul_req.valid && ul_req.ready);
      row_index <= row_index + 32'(ul_rows.valid && ul_rows.ready);
    end
  end

  always_comb begin
    rd_data_t row;
    row.data      = row_mem[row_index%MaxRows][AxiDataWidth-1:0];
    row.error     = row_mem[row_index%MaxRows][AxiDataWidth];
    row.tag       = '0;
    ul_rows.data  = row;
    ul_rows.valid = rst_n && row_index < row_count;
    ul_req.data   = gram_req_mem[req_index%MaxReq][$bits(gram_req_t)-1:0];
    ul_req.valid  = rst_n && req_index < gram_count;
  end

  assign ul_req.last      = 1'b1;
  assign ul_rows.last     = 1'b0;
  assign dl_req.valid     = 1'b0;
  assign dl_req.last      = 1'b0;
  assign dl_req.data      = '0;
  assign dl_rows.valid    = 1'b0;
  assign dl_rows.last     = 1'b0;
  assign dl_rows.data     = '0;
  assign gram_out.ready   = 1'b1;
  assign gram_dl_out.ready = 1'b1;
  assign spill_out.ready  = 1'b1;
  assign store_done.ready = 1'b1;

  // --------------------------------------------------------------------------
  // Matched filter requests once every job has its channel store exponent
  // --------------------------------------------------------------------------
  logic signed [7:0] store_exp     [256];
  int unsigned       jobs_done = 0;
  int unsigned       mf_index = 0;
  int                dump;

  initial dump = $fopen("gram_mf.txt", "w");

  always @(posedge clk) begin
    if (rst_n && store_done.valid && store_done.ready) begin
      store_exp[store_done.data.job_tag] = store_done.data.chan_store_exp;
      $fwrite(dump, "D %0d %h\n", cycle, store_done.data);
      jobs_done <= jobs_done + 1;
    end
    if (rst_n && mf_req.valid && mf_req.ready) mf_index <= mf_index + 1;
  end

  always_comb begin
    mf_req_t request;
    request                = mf_req_mem[mf_index%MaxReq];
    request.chan_store_exp = store_exp[request.job_tag];
    mf_req.data            = request;
    mf_req.valid           = rst_n && jobs_done == gram_count && mf_index < mf_count;
  end

  assign mf_req.last   = 1'b1;
  assign mf_done.ready = 1'b1;

  // --------------------------------------------------------------------------
  // Slot and exponent store models, one cycle of latency
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    slot_rd.rvalid <= rst_n && slot_rd.req;
    exp_rd.rvalid  <= rst_n && exp_rd.req;
    slot_rd.rdata  <= slot_mem.exists(int'(slot_rd.addr)) ? slot_mem[int'(slot_rd.addr)] : '0;
    exp_rd.rdata   <= exp_mem.exists(int'(exp_rd.addr)) ? exp_mem[int'(exp_rd.addr)] : '0;
  end

  assign slot_rd.gnt  = 1'b1;
  assign exp_rd.gnt   = 1'b1;
  assign mf_wr.gnt    = 1'b1;
  assign mf_wr.rvalid = 1'b0;
  assign mf_wr.rdata  = '0;

  // --------------------------------------------------------------------------
  // Results and end of test
  // --------------------------------------------------------------------------
  int unsigned writes = 0;

  always @(posedge clk) begin
    if (rst_n && mf_wr.req && mf_wr.gnt) begin
      $fwrite(dump, "M %0d %0d %h\n", cycle, mf_wr.addr, mf_wr.wdata);
      writes <= writes + 1;
    end
  end

  initial begin
    wait (rst_n === 1'b1);
    wait (writes == expect_writes && expect_writes != 0);
    repeat (200) @(posedge clk);
    $fclose(dump);
    if (writes == expect_writes) $display("TEST PASSED");
    else $display("TEST FAILED (%0d writes, expected %0d)", writes, expect_writes);
    $finish;
  end

  initial begin
    wait (cycle == 200000);
    $display("tb_gram_mf: watchdog, %0d of %0d writes", writes, expect_writes);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
