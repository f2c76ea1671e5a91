// ============================================================================
// zm_inv_outq.sv : inverter result queues per direction
// ============================================================================

module zm_inv_outq #(
    parameter int unsigned NUM_LAYER   = 16,
    parameter int unsigned UL_RESULTS  = 16,
    parameter int unsigned DL_RESULTS  = 8,
    parameter int unsigned ROW_WIDTH   = 64,
    parameter int unsigned FLAGS_WIDTH = 64
) (
    input logic clk,
    input logic rst_n,

    // Formatted rows in result order, row 0 last
    input  logic                 row_valid,
    input  logic                 row_downlink,
    input  logic                 row_last,
    input  logic [ROW_WIDTH-1:0] row_data,
    output logic [          1:0] row_room,

    // Flags, one per request, in request order
    input  logic                   flags_valid,
    input  logic                   flags_downlink,
    input  logic                   flags_neumann,
    input  logic                   flags_fallback,
    input  logic [FLAGS_WIDTH-1:0] flags_data,
    output logic [            1:0] flags_room,

    // Delivered rows per direction
    output logic [            1:0] head_valid,
    input  logic [            1:0] head_ready,
    output logic [            1:0] head_last,
    output logic [  ROW_WIDTH-1:0] head_row   [2],
    output logic [FLAGS_WIDTH-1:0] head_flags [2],
    output logic [            1:0] result_done
);

  localparam int unsigned Dl = 1;
  localparam int unsigned RowWord = ROW_WIDTH + 1;
  localparam int unsigned FlagsWord = FLAGS_WIDTH + 2;

  for (genvar d = 0; d < 2; d++) begin : g_direction
    localparam int unsigned Results = (d == Dl) ? DL_RESULTS : UL_RESULTS;

    logic                 row_push;
    logic                 row_in_ready;
    logic                 row_head_valid;
    logic [  RowWord-1:0] row_head;
    logic                 flags_push;
    logic                 flags_in_ready;
    logic                 flags_head_valid;
    logic [FlagsWord-1:0] flags_head;
    logic                 neumann;
    logic                 fallback;
    logic                 second_q;
    logic                 deliver;
    logic                 drop;
    logic                 pop;
    logic                 matrix_done;

    assign row_push   = row_valid && (row_downlink == (d == Dl));
    assign flags_push = flags_valid && (flags_downlink == (d == Dl));

    zm_fifo #(
        .WIDTH(RowWord),
        .DEPTH(Results * NUM_LAYER)
    ) u_rows (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (row_push),
        .in_ready (row_in_ready),
        .in_data  ({row_last, row_data}),
        .out_valid(row_head_valid),
        .out_ready(pop),
        .out_data (row_head),
        .count    ()
    );

    zm_fifo #(
        .WIDTH(FlagsWord),
        .DEPTH(Results)
    ) u_flags (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (flags_push),
        .in_ready (flags_in_ready),
        .in_data  ({flags_neumann, flags_fallback, flags_data}),
        .out_valid(flags_head_valid),
        .out_ready(matrix_done),
        .out_data (flags_head),
        .count    ()
    );

    assign row_room[d]   = row_in_ready;
    assign flags_room[d] = flags_in_ready;

    // A Neumann request has its exact rows first and its Neumann rows second,
    // and the rows not chosen are dropped
    assign neumann       = flags_head[FlagsWord-1];
    assign fallback      = flags_head[FlagsWord-2];
    assign deliver       = !neumann || (second_q != fallback);
    assign drop          = row_head_valid && flags_head_valid && !deliver;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        second_q <= 1'b0;
      end else if (result_done[d] && neumann) begin
        second_q <= !second_q;
      end
    end

    assign head_valid[d]  = rst_n && row_head_valid && flags_head_valid && deliver;
    assign head_last[d]   = row_head[RowWord-1];
    assign head_row[d]    = row_head[ROW_WIDTH-1:0];
    assign head_flags[d]  = flags_head[FLAGS_WIDTH-1:0];
    assign pop            = (head_valid[d] && head_ready[d]) || drop;
    assign result_done[d] = pop && row_head[RowWord-1];
    assign matrix_done    = result_done[d] && (!neumann || second_q);
  end

endmodule
