// ============================================================================
// zm_mf_chan_store.sv : channel store, one bank per slot buffer
// ============================================================================

module zm_mf_chan_store #(
    parameter int unsigned NUM_ANT      = 64,
    parameter int unsigned NUM_GRANULES = zm_gram_pkg::StoreGranules
) (
    input logic clk,
    input logic rst_n,

    zm_mem_if.responder write_port,
    zm_mem_if.responder read_port
);

  import zm_gram_pkg::*;

  localparam int unsigned BufferWords = StoreGranules * NUM_ANT / RowsPerWord;
  localparam int unsigned BankDepth = NUM_GRANULES * NUM_ANT / RowsPerWord;
  localparam int unsigned BankAddr = $clog2(BankDepth);

  // --------------------------------------------------------------------------
  // Bank select
  // --------------------------------------------------------------------------
  logic                read_buffer;
  logic                write_buffer;
  logic [BankAddr-1:0] read_local;
  logic [BankAddr-1:0] write_local;
  logic [         1:0] read_hit;
  logic [         1:0] write_hit;

  assign read_buffer = read_port.addr >= StoreAddrWidth'(BufferWords);
  assign write_buffer = write_port.addr >= StoreAddrWidth'(BufferWords);
  assign read_local = BankAddr'(read_port.addr - (read_buffer ? StoreAddrWidth'(BufferWords) : '0));
  assign write_local = BankAddr'(write_port.addr - (write_buffer ? StoreAddrWidth'(BufferWords) : '0));

  for (genvar b = 0; b < 2; b++) begin : g_hit
    assign read_hit[b]  = rst_n && read_port.req && !read_port.write && read_buffer == 1'(b);
    assign write_hit[b] = rst_n && write_port.req && write_port.write && write_buffer == 1'(b);
  end

  // Reads always win, so a write to the buffer being read waits
  assign read_port.gnt  = rst_n;
  assign write_port.gnt = rst_n && !read_hit[write_buffer];

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  logic [StoreWidth-1:0] bank_data[2];

  for (genvar b = 0; b < 2; b++) begin : g_bank
    zm_ram_sp #(
        .DEPTH(BankDepth),
        .WIDTH(StoreWidth)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (read_hit[b] || write_hit[b]),
        .we   (!read_hit[b]),
        .addr (read_hit[b] ? read_local : write_local),
        .wdata(write_port.wdata),
        .rdata(bank_data[b])
    );
  end

  // --------------------------------------------------------------------------
  // Read return
  // --------------------------------------------------------------------------
  logic returning;
  logic return_buffer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returning <= 1'b0;
    end else begin
      returning <= |read_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (|read_hit) begin
      return_buffer <= read_buffer;
    end
  end

  assign read_port.rvalid  = returning;
  assign read_port.rdata   = bank_data[return_buffer];
  assign write_port.rvalid = 1'b0;
  assign write_port.rdata  = '0;

  logic unused_inputs;

  assign unused_inputs = ^read_port.wdata;

endmodule
