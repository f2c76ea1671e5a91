// ============================================================================
// zm_dft_bank_checker.sv : input bank conflict assertions
// ============================================================================

module zm_dft_bank_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        write_beat,
    input logic [ 7:0] write_enable,
    input logic        reading,
    input logic [ 7:0] read_enable,
    input logic [ 9:0] queue_fill,
    input logic [13:0] used_samples,
    input logic        queue_ready
);

  logic write_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_beat_q <= 1'b0;
    end else begin
      write_beat_q <= write_beat;
    end
  end

  // Four lanes that land in four different banks raise four enables, and a
  // shared bank would raise fewer
  property writes_conflict_free;
    @(posedge clk) disable iff (!rst_n) write_beat_q |-> $countones(
        write_enable
    ) == 4;
  endproperty

  property no_stray_write;
    @(posedge clk) disable iff (!rst_n) !write_beat_q |-> write_enable == '0;
  endproperty

  property reads_conflict_free;
    @(posedge clk) disable iff (!rst_n) reading |-> $countones(
        read_enable
    ) == 4;
  endproperty

  property queue_bounded;
    @(posedge clk) disable iff (!rst_n) queue_fill <= 10'd512 && used_samples <= 14'd10240;
  endproperty

  assert property (writes_conflict_free);
  assert property (no_stray_write);
  assert property (reads_conflict_free);
  property queue_never_full;
    @(posedge clk) disable iff (!rst_n) queue_ready;
  endproperty

  assert property (queue_bounded);
  assert property (queue_never_full);

endmodule

bind zm_dft_input zm_dft_bank_checker u_bank_checker (
    .clk(clk),
    .rst_n(rst_n),
    .write_beat(accept),
    .write_enable({
      bank_wr_en_q[7],
      bank_wr_en_q[6],
      bank_wr_en_q[5],
      bank_wr_en_q[4],
      bank_wr_en_q[3],
      bank_wr_en_q[2],
      bank_wr_en_q[1],
      bank_wr_en_q[0]
    }),
    .reading(running_q),
    .read_enable({
      bank_rd_en[7],
      bank_rd_en[6],
      bank_rd_en[5],
      bank_rd_en[4],
      bank_rd_en[3],
      bank_rd_en[2],
      bank_rd_en[1],
      bank_rd_en[0]
    }),
    .queue_fill(10'(blocks_q)),
    .used_samples(14'(used_q)),
    .queue_ready(queue_ready)
);
