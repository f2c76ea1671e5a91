// ============================================================================
// zm_gram_store.sv : weighted channel rows to the channel store
// ============================================================================

module zm_gram_store #(
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // Word credit for the loader
    input  logic claim,
    output logic credit_ok,

    // Weighted rows
    input logic                                                      row_valid,
    input zm_pkg::cplx16_t         [                  NUM_LAYER-1:0] row_weighted,
    input logic                    [                            1:0] row_position,
    input logic                    [zm_gram_pkg::StoreAddrWidth-1:0] row_addr,
    input logic                                                      row_job_last,
    input zm_gram_pkg::gram_done_t                                   row_done,

    // Channel store and job completion
    zm_mem_if.requester store,
    zm_stream_if.source done
);

  import zm_pkg::*;
  import zm_gram_pkg::*;

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned CreditWidth = $clog2(FifoDepth + 1);
  localparam int unsigned EntryWidth = StoreWidth + StoreAddrWidth + 1 + $bits(gram_done_t);

  typedef struct packed {
    gram_done_t                done;
    logic                      job_last;
    logic [StoreAddrWidth-1:0] addr;
    logic [StoreWidth-1:0]     data;
  } store_entry_t;

  // --------------------------------------------------------------------------
  // Word assembly, four antenna rows per word
  // --------------------------------------------------------------------------
  logic         [RowWidth-1:0] assembled  [RowsPerWord-1];
  logic         [RowWidth-1:0] padded_row;
  store_entry_t                push_entry;
  logic                        push;

  always_comb begin
    padded_row = '0;
    padded_row[NUM_LAYER*CplxWidth-1:0] = row_weighted;
  end

  always_ff @(posedge clk) begin
    if (row_valid && row_position != 2'(RowsPerWord - 1)) begin
      assembled[row_position] <= padded_row;
    end
  end

  assign push = row_valid && row_position == 2'(RowsPerWord - 1);

  always_comb begin
    push_entry.done     = row_done;
    push_entry.job_last = row_job_last;
    push_entry.addr     = row_addr;
    push_entry.data     = {padded_row, assembled[2], assembled[1], assembled[0]};
  end

  // --------------------------------------------------------------------------
  // Write queue
  // --------------------------------------------------------------------------
  logic                           fifo_in_ready;
  logic                           fifo_valid;
  logic                           fifo_pop;
  store_entry_t                   head;
  logic         [CreditWidth-1:0] fifo_count;
  logic         [CreditWidth-1:0] credit;
  logic                           done_valid;
  gram_done_t                     done_data;

  zm_fifo #(
      .WIDTH(EntryWidth),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (push_entry),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (head),
      .count    (fifo_count)
  );

  // A job's last word waits until its completion beat has room
  assign store.req   = rst_n && fifo_valid && !(head.job_last && done_valid);
  assign store.write = 1'b1;
  assign store.addr  = head.addr;
  assign store.wdata = head.data;
  assign fifo_pop    = store.req && store.gnt;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit <= CreditWidth'(FifoDepth);
    end else begin
      credit <= credit - CreditWidth'(claim) + CreditWidth'(fifo_pop);
    end
  end

  assign credit_ok = credit != '0;

  logic unused_status;

  assign unused_status = ^{fifo_in_ready, fifo_count, store.rvalid, store.rdata};

  // --------------------------------------------------------------------------
  // Job completion
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else if (fifo_pop && head.job_last) begin
      done_valid <= 1'b1;
    end else if (done.ready) begin
      done_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop && head.job_last) begin
      done_data <= head.done;
    end
  end

  assign done.valid = rst_n && done_valid;
  assign done.last  = 1'b1;
  assign done.data  = done_data;

endmodule
