// ============================================================================
// zm_fifo.sv : first-word fall-through FIFO, flops or RAM
// ============================================================================

module zm_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          WIDTH-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          WIDTH-1:0] out_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic push;
  logic pop;
  logic full_q;

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  // in_ready is gated by rst_n so that nothing is accepted during reset
  assign in_ready = rst_n && !full_q;
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count  <= '0;
      full_q <= 1'b0;
    end else if (push != pop) begin
      count  <= push ? count + 1'b1 : count - 1'b1;
      full_q <= push && (count == CountWidth'(DEPTH - 1));
    end
  end

  if (DEPTH * WIDTH <= FlopLimit) begin : g_flop

    // ------------------------------------------------------------------------
    // Flop storage
    // ------------------------------------------------------------------------
    logic [WIDTH-1:0]    mem [DEPTH];
    logic [PtrWidth-1:0] wr_ptr_q;
    logic [PtrWidth-1:0] rd_ptr_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= (wr_ptr_q == PtrWidth'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
        end
        if (pop) begin
          rd_ptr_q <= (rd_ptr_q == PtrWidth'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        mem[wr_ptr_q] <= in_data;
      end
    end

    assign out_valid = (count != '0);
    assign out_data  = mem[rd_ptr_q];

  end else begin : g_ram

    // ------------------------------------------------------------------------
    // RAM storage with a two-entry prefetch buffer
    // ------------------------------------------------------------------------
    // The RAM holds every entry not yet fetched into the buffer. A push goes
    // straight into the buffer when the RAM is empty and the buffer has room
    // for it behind any word returning from the RAM, so order is kept and the
    // buffer never runs dry while the RAM holds data.
    logic [  PtrWidth-1:0] wr_ptr_q;
    logic [  PtrWidth-1:0] rd_ptr_q;
    logic [CountWidth-1:0] ram_count_q;
    logic                  fetch_q;
    logic [           1:0] buf_count_q;
    logic [     WIDTH-1:0] buf_data_q    [2];
    logic                  buf_head_q;
    logic [     WIDTH-1:0] ram_rdata;
    logic [           1:0] buf_after_pop;
    logic [           1:0] buf_claimed;
    logic                  direct;
    logic                  to_ram;
    logic                  fetch;
    logic                  head_next;
    logic                  first_slot;

    assign buf_after_pop = buf_count_q - 2'(pop);
    assign buf_claimed   = buf_after_pop + 2'(fetch_q);
    assign direct        = push && (ram_count_q == '0) && (buf_claimed != 2'd2);
    assign to_ram        = push && !direct;
    assign fetch         = (ram_count_q != '0) && (buf_claimed != 2'd2);

    zm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (to_ram),
        .wr_addr(wr_ptr_q),
        .wr_data(in_data),
        .rd_en  (fetch),
        .rd_addr(rd_ptr_q),
        .rd_data(ram_rdata)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr_q    <= '0;
        rd_ptr_q    <= '0;
        ram_count_q <= '0;
        fetch_q     <= 1'b0;
      end else begin
        if (to_ram) begin
          wr_ptr_q <= (wr_ptr_q == PtrWidth'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
        end
        if (fetch) begin
          rd_ptr_q <= (rd_ptr_q == PtrWidth'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
        end
        if (to_ram != fetch) begin
          ram_count_q <= to_ram ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
        end
        fetch_q <= fetch;
      end
    end

    // ------------------------------------------------------------------------
    // Prefetch buffer
    // ------------------------------------------------------------------------
    // The returning RAM word takes the first free slot after the pop and a
    // direct push the slot behind it
    assign head_next  = buf_head_q ^ pop;
    assign first_slot = head_next ^ buf_after_pop[0];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        buf_count_q <= '0;
        buf_head_q  <= 1'b0;
      end else begin
        buf_count_q <= buf_claimed + 2'(direct);
        buf_head_q  <= head_next;
      end
    end

    always_ff @(posedge clk) begin
      if (fetch_q) begin
        buf_data_q[first_slot] <= ram_rdata;
      end
      if (direct) begin
        buf_data_q[first_slot^fetch_q] <= in_data;
      end
    end

    assign out_valid = (buf_count_q != 2'd0);
    assign out_data  = buf_data_q[buf_head_q];

  end

endmodule
