// ============================================================================
// tb_chan_store.sv : channel store random read and write test
// ============================================================================

module tb_chan_store
  import zm_gram_pkg::*;
#(
    parameter int unsigned NUM_ANT = 64
);

  // The banks are built at a reduced depth to keep the build short
  localparam int unsigned Granules = 8;
  localparam int unsigned BankDepth = Granules * NUM_ANT / RowsPerWord;
  localparam int unsigned BufferWords = StoreGranules * NUM_ANT / RowsPerWord;
  localparam int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;

  zm_mem_if #(
      .ADDR_WIDTH(StoreAddrWidth),
      .DATA_WIDTH(StoreWidth)
  ) write_port (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(StoreAddrWidth),
      .DATA_WIDTH(StoreWidth)
  ) read_port (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_mf_chan_store #(
      .NUM_ANT     (NUM_ANT),
      .NUM_GRANULES(Granules)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_port(write_port),
      .read_port (read_port)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Random traffic on a few hot words of each buffer
  // --------------------------------------------------------------------------
  logic        [StoreWidth-1:0] model        [int];
  logic        [StoreWidth-1:0] expected     [$];
  logic                         known        [$];
  int unsigned                  errors = 0;
  int unsigned                  reads = 0;
  int unsigned                  writes = 0;
  int unsigned                  blocked = 0;
  int unsigned                  compared = 0;

  // Mutant runs end at the first failing check
  bit stop_on_fail;

  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(errors) begin
    if (stop_on_fail && errors != 0) begin
      $display("TEST FAILED stopped at the first failing check");
      $finish;
    end
  end

  function automatic logic [StoreAddrWidth-1:0] pick_addr();
    int unsigned word;
    word = $urandom_range(15);
    if ($urandom_range(1) == 1) word = BankDepth - 1 - word;
    return StoreAddrWidth'(word + ($urandom_range(1) == 1 ? BufferWords : 0));
  endfunction

  function automatic logic [StoreWidth-1:0] pick_data();
    logic [StoreWidth-1:0] value;
    for (int i = 0; i < StoreWidth / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      write_port.req <= 1'b0;
      read_port.req  <= 1'b0;
    end else begin
      if (write_port.req && write_port.gnt) begin
        model[int'(write_port.addr)] = write_port.wdata;
        writes++;
      end else if (write_port.req) begin
        blocked++;
      end
      if (read_port.req && read_port.gnt) begin
        // Unwritten words are not compared, because an explicit x is randomized in simulation
        known.push_back(model.exists(int'(read_port.addr)));
        expected.push_back(model.exists(int'(read_port.addr)) ? model[int'(read_port.addr)] : '0);
        reads++;
      end
      if (read_port.rvalid) begin
        if (expected.size() == 0) begin
          $display("tb_chan_store: unexpected read data");
          errors++;
        end else begin
          logic [StoreWidth-1:0] want;
          logic                  compare;
          want    = expected.pop_front();
          compare = known.pop_front();
          if (compare) compared++;
          if (compare && read_port.rdata !== want) begin
            $display("tb_chan_store: read data mismatch at time %0t: %h, expected %h", $time,
                     read_port.rdata[31:0], want[31:0]);
            errors++;
          end
        end
      end
      if (!write_port.req || write_port.gnt) begin
        write_port.req   <= $urandom_range(99) < 60;
        write_port.addr  <= pick_addr();
        write_port.wdata <= pick_data();
      end
      read_port.req  <= $urandom_range(99) < 60;
      read_port.addr <= pick_addr();
    end
  end

  assign write_port.write = 1'b1;
  assign read_port.write  = 1'b0;
  assign read_port.wdata  = '0;

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (Cycles) @(posedge clk);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    $display("tb_chan_store: %0d writes, %0d reads (%0d compared), %0d blocked write cycles",
             writes, reads, compared, blocked);
    if (compared < Cycles / 4 || writes < Cycles / 4 || blocked == 0) begin
      $display("tb_chan_store: too little traffic");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
