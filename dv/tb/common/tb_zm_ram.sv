// ============================================================================
// tb_zm_ram.sv : RAM wrapper testbench against shadow arrays
// ============================================================================

module tb_ram_sp_case #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned OPS   = 4000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  logic                     en;
  logic                     we;
  logic [$clog2(DEPTH)-1:0] addr;
  logic [        WIDTH-1:0] wdata;
  logic [        WIDTH-1:0] rdata;

  logic [        WIDTH-1:0] shadow         [DEPTH];
  bit                       written        [DEPTH];
  logic [        WIDTH-1:0] expected;
  bit                       expected_known;

  zm_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  // Check the read result or the held value, then drive the next operation
  initial begin
    done           = 1'b0;
    errors         = 0;
    en             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;
    expected_known = 1'b0;
    wait (rst_n);
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (expected_known && rdata !== expected) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR sp %0dx%0d op %0d: rdata %h expected %h", DEPTH, WIDTH, op, rdata,
                   expected);
        end
      end
      case ($urandom_range(
          9
      ))
        0, 1, 2, 3: begin
          en    = 1'b1;
          we    = 1'b1;
          addr  = $clog2(DEPTH)'($urandom_range(DEPTH - 1));
          wdata = random_word();
          shadow[addr]  = wdata;
          written[addr] = 1'b1;
        end
        4, 5, 6, 7: begin
          en             = 1'b1;
          we             = 1'b0;
          addr           = $clog2(DEPTH)'($urandom_range(DEPTH - 1));
          expected       = shadow[addr];
          expected_known = written[addr];
        end
        default: begin
          en   = 1'b0;
          we   = $urandom_range(1);
          addr = $clog2(DEPTH)'($urandom_range(DEPTH - 1));
        end
      endcase
    end
    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
    $display("sp %0dx%0d macro kind %0d: %0d operations, %0d errors", DEPTH, WIDTH, u_dut.Kind,
             OPS, errors);
  end

endmodule

module tb_ram_1r1w_case #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned OPS   = 4000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);

  logic                 wr_en;
  logic [AddrWidth-1:0] wr_addr;
  logic [    WIDTH-1:0] wr_data;
  logic                 rd_en;
  logic [AddrWidth-1:0] rd_addr;
  logic [    WIDTH-1:0] rd_data;

  logic [    WIDTH-1:0] shadow         [DEPTH];
  bit                   written        [DEPTH];
  logic [    WIDTH-1:0] expected;
  bit                   expected_known;
  logic [AddrWidth-1:0] last_wr_addr;
  int                   collisions;

  zm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) begin
      word = WIDTH'({word, $urandom()});
    end
    return word;
  endfunction

  initial begin
    done           = 1'b0;
    errors         = 0;
    collisions     = 0;
    wr_en          = 1'b0;
    rd_en          = 1'b0;
    wr_addr        = '0;
    rd_addr        = '0;
    wr_data        = '0;
    last_wr_addr   = '0;
    expected_known = 1'b0;
    wait (rst_n);
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (expected_known && rd_data !== expected) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR 1r1w %0dx%0d op %0d: rd_data %h expected %h", DEPTH, WIDTH, op, rd_data,
                   expected);
        end
      end

      // Read first, so that a read of the written address sees the old data
      rd_en = ($urandom_range(9) < 6);
      case ($urandom_range(
          4
      ))
        0:       rd_addr = wr_addr;
        1:       rd_addr = last_wr_addr;
        default: rd_addr = AddrWidth'($urandom_range(DEPTH - 1));
      endcase
      last_wr_addr = wr_addr;
      wr_en = ($urandom_range(9) < 6);
      wr_addr = ($urandom_range(3) == 0) ? rd_addr : AddrWidth'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      if (rd_en) begin
        expected       = shadow[rd_addr];
        expected_known = written[rd_addr];
        if (wr_en && wr_addr == rd_addr && written[rd_addr]) begin
          collisions++;
        end
      end
      if (wr_en) begin
        shadow[wr_addr]  = wr_data;
        written[wr_addr] = 1'b1;
      end
    end
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    done  = 1'b1;
    $display("1r1w %0dx%0d macro kind %0d: %0d operations, %0d same-address, %0d errors", DEPTH,
             WIDTH, u_dut.Kind, OPS, collisions, errors);
  end

endmodule

module tb_zm_ram;

  localparam int NumCases = 11;
  localparam int Watchdog = 200000;

  logic                clk;
  logic                rst_n;
  logic [NumCases-1:0] done;
  int                  errors[NumCases];
  int                  total;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

  // --------------------------------------------------------------------------
  // Single-port cases: flops and each macro
  // --------------------------------------------------------------------------
  tb_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_sp_flop (
      .clk,
      .rst_n,
      .done  (done[0]),
      .errors(errors[0])
  );
  tb_ram_sp_case #(
      .DEPTH(600),
      .WIDTH(300)
  ) u_sp_128x64 (
      .clk,
      .rst_n,
      .done  (done[1]),
      .errors(errors[1])
  );
  tb_ram_sp_case #(
      .DEPTH(512),
      .WIDTH(512)
  ) u_sp_256x256 (
      .clk,
      .rst_n,
      .done  (done[2]),
      .errors(errors[2])
  );
  tb_ram_sp_case #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_sp_2048x39 (
      .clk,
      .rst_n,
      .done  (done[3]),
      .errors(errors[3])
  );
  tb_ram_sp_case #(
      .DEPTH(64),
      .WIDTH(512)
  ) u_sp_64x256 (
      .clk,
      .rst_n,
      .done  (done[4]),
      .errors(errors[4])
  );
  tb_ram_sp_case #(
      .DEPTH(1000),
      .WIDTH(32)
  ) u_sp_256x32 (
      .clk,
      .rst_n,
      .done  (done[5]),
      .errors(errors[5])
  );

  // --------------------------------------------------------------------------
  // 1R1W cases: flops and each register file
  // --------------------------------------------------------------------------
  tb_ram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(64)
  ) u_rf_flop (
      .clk,
      .rst_n,
      .done  (done[6]),
      .errors(errors[6])
  );
  tb_ram_1r1w_case #(
      .DEPTH(300),
      .WIDTH(100)
  ) u_rf_128x64 (
      .clk,
      .rst_n,
      .done  (done[7]),
      .errors(errors[7])
  );
  tb_ram_1r1w_case #(
      .DEPTH(64),
      .WIDTH(128)
  ) u_rf_64x64 (
      .clk,
      .rst_n,
      .done  (done[8]),
      .errors(errors[8])
  );
  tb_ram_1r1w_case #(
      .DEPTH(32),
      .WIDTH(184)
  ) u_rf_32x46 (
      .clk,
      .rst_n,
      .done  (done[9]),
      .errors(errors[9])
  );
  tb_ram_1r1w_case #(
      .DEPTH(8),
      .WIDTH(4)
  ) u_rf_small (
      .clk,
      .rst_n,
      .done  (done[10]),
      .errors(errors[10])
  );

  initial begin
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
    $finish;
  end

endmodule
