// ============================================================================
// zm_dft_checker.sv : zm_dft stream and framing assertions
// ============================================================================

module zm_dft_checker (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               in_last,
    input logic               in_inverse,
    input zm_pkg::block_tag_t in_block,
    input logic               out_valid,
    input logic               out_ready,
    input logic               out_last,
    input zm_pkg::dft_beat_t  out_data,
    input logic               fifo_push,
    input logic               fifo_ready
);

  import zm_pkg::*;
  import zm_dft_table_pkg::*;

  function automatic int unsigned beats_of(input logic [PrbWidth-1:0] prb);
    if (prb != 9'd1 && SizeIndexOfPrb[prb] == 6'd0) return 0;
    return 3 * int'(prb);
  endfunction

  // --------------------------------------------------------------------------
  // Block framing on both streams
  // --------------------------------------------------------------------------
  int unsigned in_beat;
  int unsigned out_beat;
  logic        in_first_inverse;
  block_tag_t  in_first_block;
  logic        out_first_inverse;
  block_tag_t  out_first_block;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat  <= 0;
      out_beat <= 0;
    end else begin
      if (in_valid && in_ready) begin
        in_beat <= in_last ? 0 : in_beat + 1;
        if (in_beat == 0) begin
          in_first_inverse <= in_inverse;
          in_first_block   <= in_block;
        end
      end
      if (out_valid && out_ready) begin
        out_beat <= out_last ? 0 : out_beat + 1;
        if (out_beat == 0) begin
          out_first_inverse <= out_data.inverse;
          out_first_block   <= out_data.block;
        end
      end
    end
  end

  property input_size_legal;
    @(posedge clk) disable iff (!rst_n) in_valid |-> beats_of(
        in_block.prb_count
    ) != 0;
  endproperty

  property input_last_position;
    @(posedge clk) disable iff (!rst_n) in_valid |-> (in_last == (in_beat + 1 == beats_of(
        in_block.prb_count
    )));
  endproperty

  property input_fields_constant;
    @(posedge clk) disable iff (!rst_n)
      in_valid && in_beat != 0 |-> in_inverse == in_first_inverse
                                 && in_block == in_first_block;
  endproperty

  property output_last_position;
    @(posedge clk) disable iff (!rst_n) out_valid |-> (out_last == (out_beat + 1 == beats_of(
        out_data.block.prb_count
    )));
  endproperty

  property output_fields_constant;
    @(posedge clk) disable iff (!rst_n)
      out_valid && out_beat != 0 |-> out_data.inverse == out_first_inverse
                                   && out_data.block == out_first_block;
  endproperty

  assert property (input_size_legal);
  assert property (input_last_position);
  assert property (input_fields_constant);
  assert property (output_last_position);
  assert property (output_fields_constant);

  // --------------------------------------------------------------------------
  // Handshakes and reset
  // --------------------------------------------------------------------------
  property output_held;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
        out_data
    ) && $stable(
        out_last
    );
  endproperty

  property nothing_in_reset;
    @(posedge clk) !rst_n |-> !in_ready && !out_valid;
  endproperty

  property fifo_never_full;
    @(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_ready;
  endproperty

  assert property (output_held);
  assert property (nothing_in_reset);
  assert property (fifo_never_full);

endmodule

bind zm_dft zm_dft_checker u_dft_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_stream.valid),
    .in_ready  (in_stream.ready),
    .in_last   (in_stream.last),
    .in_inverse(in_stream.data.inverse),
    .in_block  (in_stream.data.block),
    .out_valid (out_stream.valid),
    .out_ready (out_stream.ready),
    .out_last  (out_stream.last),
    .out_data  (out_stream.data),
    .fifo_push (u_output.push),
    .fifo_ready(u_output.fifo_ready)
);
