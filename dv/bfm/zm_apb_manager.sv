// ============================================================================
// zm_apb_manager.sv : APB4 manager with read and write tasks
// ============================================================================

module zm_apb_manager #(
    parameter int unsigned ADDR_WIDTH = 12,
    parameter int unsigned DATA_WIDTH = 32
) (
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    psel,
    output logic                    penable,
    output logic                    pwrite,
    output logic [  ADDR_WIDTH-1:0] paddr,
    output logic [  DATA_WIDTH-1:0] pwdata,
    output logic [DATA_WIDTH/8-1:0] pstrb,
    output logic [             2:0] pprot,
    input  logic                    pready,
    input  logic [  DATA_WIDTH-1:0] prdata,
    input  logic                    pslverr
);

  localparam int unsigned StrbWidth = DATA_WIDTH / 8;

  int unsigned                      timeout_cycles;
  int unsigned                      errors;
  longint unsigned                  transfers;

  // Outcome of the last transfer
  logic            [DATA_WIDTH-1:0] last_rdata;
  logic                             last_slverr;
  logic                             last_aborted;
  logic                             last_timeout;
  logic                             hung;

  initial begin
    timeout_cycles = 256;
    errors         = 0;
    transfers      = 0;
    hung           = 1'b0;
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= '0;
    pwdata  <= '0;
    pstrb   <= '0;
    pprot   <= '0;
    void'($value$plusargs("apb_timeout=%d", timeout_cycles));
  end

  // --------------------------------------------------------------------------
  // One transfer
  // --------------------------------------------------------------------------
  // The bus is reset with the engine, so a transfer in flight when rst_n falls
  // is dropped and reported through last_aborted. A transfer may start in the
  // cycle in which rst_n rises.
  task automatic transfer(input logic is_write, input logic [ADDR_WIDTH-1:0] addr,
                          input logic [DATA_WIDTH-1:0] wdata, input logic [StrbWidth-1:0] strb);
    int unsigned waited = 0;
    last_aborted = 1'b0;
    last_timeout = 1'b0;
    last_rdata   = 'x;
    last_slverr  = 1'bx;

    // A timed-out transfer keeps the bus in its access phase, so later
    // transfers fail at once until a reset ends it.
    if (hung && rst_n) begin
      last_timeout = 1'b1;
      errors++;
      return;
    end
    hung = 1'b0;

    // Start after an idle cycle when the previous transfer ended in this step,
    // because two assignments to PSEL in one step may commit out of order.
    if (psel && rst_n) @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= is_write;
    paddr   <= addr;
    pwdata  <= is_write ? wdata : '0;
    pstrb   <= is_write ? strb : '0;
    pprot   <= 3'b000;

    forever begin
      @(posedge clk);
      if (!rst_n) begin
        last_aborted = 1'b1;
        break;
      end
      if (!penable) begin
        penable <= 1'b1;
      end else if (pready) begin
        last_rdata  = prdata;
        last_slverr = pslverr;
        transfers++;
        break;
      end else if (++waited >= timeout_cycles) begin
        $display("%m: no PREADY within %0d cycles at 0x%0h", timeout_cycles, addr);
        errors++;
        last_timeout = 1'b1;
        hung = 1'b1;
        return;
      end
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // Hold an access phase without waiting for PREADY, for reset tests only
  task automatic present(input logic is_write, input logic [ADDR_WIDTH-1:0] addr);
    psel    <= 1'b1;
    penable <= 1'b1;
    pwrite  <= is_write;
    paddr   <= addr;
    pwdata  <= '0;
    pstrb   <= is_write ? '1 : '0;
  endtask

  task automatic idle();
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Access tasks
  // --------------------------------------------------------------------------
  task automatic write(input logic [ADDR_WIDTH-1:0] addr, input logic [DATA_WIDTH-1:0] data,
                       input logic [StrbWidth-1:0] strb = '1);
    transfer(1'b1, addr, data, strb);
  endtask

  task automatic read(input logic [ADDR_WIDTH-1:0] addr, output logic [DATA_WIDTH-1:0] data);
    transfer(1'b0, addr, '0, '0);
    data = last_rdata;
  endtask

  // Access and compare PSLVERR with the expected value; ok is 1 on a match
  task automatic check_slverr(input logic is_write, input logic [ADDR_WIDTH-1:0] addr,
                              input logic [DATA_WIDTH-1:0] wdata, input logic expected,
                              output logic ok);
    transfer(is_write, addr, wdata, is_write ? '1 : '0);
    ok = !last_aborted && !last_timeout && last_slverr === expected;
    if (!ok) begin
      $display("%m: %s 0x%0h PSLVERR %b, expected %b", is_write ? "write" : "read", addr,
               last_slverr, expected);
      errors++;
    end
  endtask

  // Read and compare under a mask; ok is 1 on a match
  task automatic read_check(input logic [ADDR_WIDTH-1:0] addr,
                            input logic [DATA_WIDTH-1:0] expected,
                            input logic [DATA_WIDTH-1:0] mask, output logic ok);
    transfer(1'b0, addr, '0, '0);
    ok = !last_aborted && !last_timeout && last_slverr === 1'b0
         && ((last_rdata ^ expected) & mask) == '0 && !$isunknown(last_rdata & mask);
    if (!ok) begin
      $display("%m: read 0x%0h gave 0x%0h PSLVERR %b, expected 0x%0h under mask 0x%0h", addr,
               last_rdata, last_slverr, expected, mask);
      errors++;
    end
  endtask

  zm_apb_checker #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .DATA_WIDTH(DATA_WIDTH)
  ) protocol (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

endmodule
