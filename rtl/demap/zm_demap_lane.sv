// ============================================================================
// zm_demap_lane.sv : one demapper lane with its LLR block store
// ============================================================================

module zm_demap_lane
  import zm_pkg::*;
  import zm_demap_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          zm_stream_if.sink sym_in,

    // Soft symbols
    output logic       soft_valid,
    input  logic       soft_ready,
    output logic       soft_last,
    output soft_beat_t soft_data,

    // Delta_p records
    output logic       delta_valid,
    output delta_rec_t delta_record,

    // Complete blocks towards the output
    output logic                           block_ready,
    output block_desc_t                    block_head,
    input  logic                           release_block,
    input  logic                           rd_en,
    input  logic        [BufAddrWidth-1:0] rd_addr,
    output logic        [   AxisWidth-1:0] rd_data
);

  localparam int unsigned CreditWidth = $clog2(SoftFifoDepth + 1);

  typedef struct packed {
    logic       first;
    logic       last;
    logic       final_pass;
    block_tag_t block;
  } beat_ctrl_t;

  typedef struct packed {
    logic       first;
    logic       last;
    block_tag_t block;
  } soft_ctrl_t;

  // --------------------------------------------------------------------------
  // Input buffer
  // --------------------------------------------------------------------------
  // Admission depends on the block of the beat, so the port's ready comes
  // from this buffer and not from the admission decision
  localparam int unsigned InputDepth = 2;
  localparam int unsigned InputWidth = $bits(sym_beat_t) + 1;

  logic                                 head_valid;
  logic                                 head_ready;
  logic                                 head_last;
  logic      [          InputWidth-1:0] head_data;
  logic      [$clog2(InputDepth+1)-1:0] unused_input_count;
  sym_beat_t                            beat;

  zm_fifo #(
      .WIDTH(InputWidth),
      .DEPTH(InputDepth)
  ) u_input (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sym_in.valid),
      .in_ready (sym_in.ready),
      .in_data  ({sym_in.last, sym_in.data}),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head_data),
      .count    (unused_input_count)
  );

  assign head_last = head_data[InputWidth-1];
  assign beat      = head_data[InputWidth-2:0];

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  logic                   in_block_q;
  logic                   cur_final_q;
  logic [CreditWidth-1:0] credit_q;
  logic                   first;
  logic                   beat_final;
  logic                   fire;
  logic                   soft_pop;
  logic                   store_room;

  assign first      = !in_block_q;
  assign beat_final = first ? beat.block.final_pass : cur_final_q;

  always_comb begin
    if (!rst_n) begin
      head_ready = 1'b0;
    end else if (beat_final) begin
      head_ready = !first || store_room;
    end else begin
      head_ready = (credit_q != '0);
    end
  end

  assign fire = head_valid && head_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_block_q  <= 1'b0;
      cur_final_q <= 1'b0;
      credit_q    <= CreditWidth'(SoftFifoDepth);
    end else begin
      if (fire) begin
        in_block_q <= !head_last;
        if (first) begin
          cur_final_q <= beat.block.final_pass;
        end
      end
      if ((fire && !beat_final) != soft_pop) begin
        credit_q <= soft_pop ? credit_q + 1'b1 : credit_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  logic       in_valid_q;
  sym_beat_t  in_beat_q;
  beat_ctrl_t in_ctrl_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      in_beat_q            <= beat;
      in_ctrl_q.first      <= first;
      in_ctrl_q.last       <= head_last;
      in_ctrl_q.final_pass <= beat_final;
      in_ctrl_q.block      <= beat.block;
    end
  end

  // --------------------------------------------------------------------------
  // LLR pipeline
  // --------------------------------------------------------------------------
  llr_code_t  [DftLanes-1:0][BitsPerSym-1:0] llr_code;
  llr_code_t  [DftLanes-1:0][BitsPerSym-1:0] llr_used;
  logic                                      llr_valid[LlrLatency];
  beat_ctrl_t                                llr_ctrl [LlrLatency];

  for (genvar sample = 0; sample < DftLanes; sample ++) begin : g_llr
    zm_demap_llr u_llr (
        .clk       (clk),
        .sample    (in_beat_q.sample[sample]),
        .weight    (in_beat_q.weight[sample]),
        .modulation(in_beat_q.block.modulation),
        .code      (llr_code[sample])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LlrLatency; stage++) begin
        llr_valid[stage] <= 1'b0;
      end
    end else begin
      llr_valid[0] <= in_valid_q;
      for (int stage = 1; stage < LlrLatency; stage++) begin
        llr_valid[stage] <= llr_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    llr_ctrl[0] <= in_ctrl_q;
    for (int stage = 1; stage < LlrLatency; stage++) begin
      llr_ctrl[stage] <= llr_ctrl[stage-1];
    end
  end

  beat_ctrl_t llr_out_ctrl;
  logic       llr_out_valid;

  assign llr_out_ctrl  = llr_ctrl[LlrLatency-1];
  assign llr_out_valid = llr_valid[LlrLatency-1];
  assign llr_used      = llr_out_ctrl.block.erasure ? '0 : llr_code;

  // --------------------------------------------------------------------------
  // Block store reservation
  // --------------------------------------------------------------------------
  // The store is a ring of two maximum blocks. A final-pass block is admitted
  // when its own words fit and is reserved two cycles later, which is in time
  // because a block has at least three beats. Words are freed one by one as the
  // output reads them, so a maximum block can follow one that is still leaving.
  localparam int unsigned FreeWidth = $clog2(BufDepth + 1);

  logic                         admit;
  logic      [            13:0] head_prod;
  logic                         size_q;
  logic      [            13:0] size_prod_q;
  llr_user_t                    size_user_q;
  logic                         reserve_q;
  logic      [WordCntWidth-1:0] reserve_words_q;
  logic      [             6:0] reserve_keep_q;
  llr_user_t                    reserve_user_q;
  logic      [BufAddrWidth-1:0] base_q;
  logic      [   FreeWidth-1:0] free_words_q;
  logic                         wrap_q;
  logic      [  BufAddrWidth:0] base_sum_q;
  logic                         read_q;
  logic                         desc_room;
  logic                         unused_desc_valid;
  logic      [DescCntWidth-1:0] complete_q;
  logic                         pack_done;

  // Block bytes are 12 * prb_count * Qm, so words = ceil(prb_count * 3 * Qm / 16)
  // and the block fits when prb_count * 3 * Qm <= 16 * free words
  assign head_prod = block_product(beat.block.prb_count, beat.block.modulation);
  assign admit = fire && first && beat.block.final_pass;
  assign store_room = ({free_words_q, 4'b0000} >= (FreeWidth + 4)'(head_prod)) && desc_room &&
                      !size_q && !reserve_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_q    <= 1'b0;
      reserve_q <= 1'b0;
      wrap_q    <= 1'b0;
      read_q    <= 1'b0;
    end else begin
      size_q    <= admit;
      reserve_q <= size_q;
      wrap_q    <= reserve_q;
      read_q    <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      size_prod_q <= head_prod;
      size_user_q <= '0;
      size_user_q.tag <= beat.block.tag;
      size_user_q.symbol <= beat.block.symbol;
      size_user_q.layer <= beat.block.layer;
      size_user_q.pass <= beat.block.pass;
      size_user_q.erasure <= beat.block.erasure;
    end
    if (size_q) begin
      reserve_words_q <= WordCntWidth'((size_prod_q + 14'd15) >> 4);
      reserve_keep_q  <= (size_prod_q[3:0] == 4'd0) ? 7'd64 : {1'b0, size_prod_q[3:0], 2'b00};
      reserve_user_q  <= size_user_q;
    end
    if (reserve_q) begin
      base_sum_q <= (BufAddrWidth + 1)'(base_q) + (BufAddrWidth + 1)'(reserve_words_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q       <= '0;
      free_words_q <= FreeWidth'(BufDepth);
    end else begin
      if (wrap_q) begin
        base_q <= (base_sum_q >= (BufAddrWidth + 1)'(BufDepth)) ?
                  BufAddrWidth'(base_sum_q - (BufAddrWidth + 1)'(BufDepth)) : BufAddrWidth'(base_sum_q);
      end
      free_words_q <= free_words_q - (reserve_q ? FreeWidth'(reserve_words_q) : '0) +
                      (read_q ? FreeWidth'(1) : '0);
    end
  end

  // --------------------------------------------------------------------------
  // Block descriptors in admission order
  // --------------------------------------------------------------------------
  block_desc_t desc_in;
  logic [DescCntWidth-1:0] unused_desc_count;

  assign desc_in = '{
          start: base_q,
          words: reserve_words_q,
          keep: reserve_keep_q,
          user: reserve_user_q
      };

  zm_fifo #(
      .WIDTH($bits(block_desc_t)),
      .DEPTH(DescDepth)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (reserve_q),
      .in_ready (desc_room),
      .in_data  (desc_in),
      .out_valid(unused_desc_valid),
      .out_ready(release_block),
      .out_data (block_head),
      .count    (unused_desc_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      complete_q <= '0;
    end else if (pack_done != release_block) begin
      complete_q <= pack_done ? complete_q + 1'b1 : complete_q - 1'b1;
    end
  end

  assign block_ready = (complete_q != '0);

  // --------------------------------------------------------------------------
  // Block store
  // --------------------------------------------------------------------------
  logic                    wr_en;
  logic [BufAddrWidth-1:0] wr_addr;
  logic [   AxisWidth-1:0] wr_data;

  zm_demap_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (llr_out_valid && llr_out_ctrl.final_pass),
      .in_first     (llr_out_ctrl.first),
      .in_last      (llr_out_ctrl.last),
      .in_modulation(llr_out_ctrl.block.modulation),
      .in_code      (llr_used),
      .wr_en        (wr_en),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .done         (pack_done)
  );

  zm_ram_1r1w #(
      .DEPTH(BufDepth),
      .WIDTH(AxisWidth)
  ) u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // --------------------------------------------------------------------------
  // Soft symbols
  // --------------------------------------------------------------------------
  cplx16_t    [DftLanes-1:0]       soft_mean;
  logic       [DftLanes-1:0][15:0] soft_variance;
  logic                            soft_stage_valid[SoftLatency];
  soft_ctrl_t                      soft_ctrl       [SoftLatency];

  for (genvar sample = 0; sample < DftLanes; sample ++) begin : g_soft
    zm_demap_soft u_soft (
        .clk       (clk),
        .code      (llr_used[sample]),
        .modulation(llr_out_ctrl.block.modulation),
        .mean      (soft_mean[sample]),
        .variance  (soft_variance[sample])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < SoftLatency; stage++) begin
        soft_stage_valid[stage] <= 1'b0;
      end
    end else begin
      soft_stage_valid[0] <= llr_out_valid && !llr_out_ctrl.final_pass;
      for (int stage = 1; stage < SoftLatency; stage++) begin
        soft_stage_valid[stage] <= soft_stage_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    soft_ctrl[0] <= '{
        first: llr_out_ctrl.first,
        last: llr_out_ctrl.last,
        block: llr_out_ctrl.block
    };
    for (int stage = 1; stage < SoftLatency; stage++) begin
      soft_ctrl[stage] <= soft_ctrl[stage-1];
    end
  end

  soft_ctrl_t                               soft_out_ctrl;
  logic                                     soft_out_valid;
  soft_beat_t                               soft_push;
  logic                                     unused_soft_room;
  logic       [$clog2(SoftFifoDepth+1)-1:0] unused_soft_count;

  assign soft_out_ctrl      = soft_ctrl[SoftLatency-1];
  assign soft_out_valid     = soft_stage_valid[SoftLatency-1];
  assign soft_push.mean     = soft_mean;
  assign soft_push.variance = soft_variance;
  assign soft_push.block    = soft_out_ctrl.block;

  // Admission credits keep this FIFO from overflowing, so in_ready is unused
  zm_fifo #(
      .WIDTH($bits(soft_beat_t) + 1),
      .DEPTH(SoftFifoDepth)
  ) u_soft_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (soft_out_valid),
      .in_ready (unused_soft_room),
      .in_data  ({soft_out_ctrl.last, soft_push}),
      .out_valid(soft_valid),
      .out_ready(soft_ready),
      .out_data ({soft_last, soft_data}),
      .count    (unused_soft_count)
  );

  assign soft_pop = soft_valid && soft_ready;

  // --------------------------------------------------------------------------
  // Delta_p
  // --------------------------------------------------------------------------
  delta_key_t delta_key;

  assign delta_key = '{
          tag: soft_out_ctrl.block.tag,
          symbol: soft_out_ctrl.block.symbol,
          layer: soft_out_ctrl.block.layer,
          pass: soft_out_ctrl.block.pass,
          prb_count: soft_out_ctrl.block.prb_count
      };

  zm_demap_delta u_delta (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (soft_out_valid),
      .in_first   (soft_out_ctrl.first),
      .in_last    (soft_out_ctrl.last),
      .in_variance(soft_variance),
      .in_key     (delta_key),
      .out_valid  (delta_valid),
      .out_record (delta_record)
  );

endmodule
