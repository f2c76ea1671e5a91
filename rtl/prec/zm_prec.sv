// ============================================================================
// zm_prec.sv : downlink precoding apply
// ============================================================================

module zm_prec
  import zm_pkg::*;
  import zm_prec_pkg::*;
#(
    parameter int unsigned NUM_ANT    = 64,
    parameter int unsigned NUM_LAYER  = 16,
    parameter int unsigned NUM_SYMBOL = NumSymbol
) (
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink   weight_in,
    zm_stream_if.sink   dl_in,
    zm_stream_if.source dliq_out,
    zm_stream_if.source event_out,

    input  logic                    abort_valid,
    input  logic [    TagWidth-1:0] abort_tag,
    output logic [SlotNumWidth-1:0] query_slot,
    input  logic                    query_queued,

    output logic [1:0] free_buffers,
    output logic       slot_seen,
    output logic       framing_error,
    output logic       slot_discard,
    input  logic       flush
);

  localparam int unsigned Groups = NUM_ANT / AntPerBeat;
  localparam int unsigned GroupWidth = $clog2(Groups);
  localparam int unsigned FifoDepth = 16;
  localparam int unsigned CountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned BeatWidth = $bits(dliq_beat_t) + 1;
  localparam int unsigned LastPrb = NumPrb - 1;
  localparam int unsigned LastSc = ScPerPrb - 1;

  typedef enum logic [1:0] {
    SEQ_IDLE  = 2'd0,
    SEQ_PRIME = 2'd1,
    SEQ_RUN   = 2'd2
  } seq_state_e;

  // --------------------------------------------------------------------------
  // Buffer records
  // --------------------------------------------------------------------------
  buf_state_e                     buf_state    [2];
  logic       [ SlotNumWidth-1:0] buf_slot     [2];
  logic       [JobCountWidth-1:0] buf_jobs     [2];
  logic       [     PrbWidth-1:0] buf_last_prb [2];
  logic       [              1:0] buf_failed;
  status_e                        buf_status   [2];
  logic       [     TagWidth-1:0] buf_tag      [2] [MaxJobPerSlot];
  logic       [MaxJobPerSlot-1:0] buf_aborted  [2];
  logic       [MaxJobPerSlot-1:0] buf_job_failed[2];
  logic       [       NumPrb-1:0] buf_prb_valid[2];

  logic       [              1:0] buf_free;
  logic       [              1:0] buf_held;
  logic                           flush_q;
  logic                           flush_rise;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  assign flush_rise = flush && !flush_q;

  for (genvar b = 0; b < 2; b++) begin : g_state
    assign buf_free[b] = buf_state[b] == BUF_FREE;
    assign buf_held[b] = buf_state[b] == BUF_LOADING || buf_state[b] == BUF_READY;
  end

  assign free_buffers = 2'(buf_free[0]) + 2'(buf_free[1]);

  // --------------------------------------------------------------------------
  // Weight stream
  // --------------------------------------------------------------------------
  weight_beat_t                     weight_beat;
  logic                             weight_take;
  logic                             load_active;
  logic                             load_buffer;
  logic                             load_target;
  logic         [LayerCntWidth-1:0] load_layers;
  logic                             job_take;
  logic                             job_open;
  logic                             row_take;
  logic                             row_failed;
  logic         [     PrbWidth-1:0] job_end;

  // Weight beats are dropped in a flush
  assign weight_beat     = weight_in.data;
  assign weight_in.ready = rst_n && (flush || load_active || |buf_free);
  assign weight_take     = weight_in.valid && weight_in.ready && !flush;
  assign load_target     = load_active ? load_buffer : !buf_free[0];
  assign job_take        = weight_take && weight_beat.kind == WEIGHT_JOB;
  assign job_open        = job_take && !load_active;
  assign row_take        = weight_take && weight_beat.kind == WEIGHT_ROW && load_active;
  assign row_failed      = row_take && weight_beat.job.aborted;
  assign job_end         = weight_beat.job.prb_start + weight_beat.job.prb_count - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_active <= 1'b0;
    end else if (flush) begin
      load_active <= 1'b0;
    end else if (weight_take) begin
      load_active <= !weight_in.last && (load_active || job_take);
    end
  end

  always_ff @(posedge clk) begin
    if (job_open) begin
      load_buffer <= load_target;
    end
    if (job_take) begin
      load_layers <= weight_beat.job.num_layers;
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer registers
  // --------------------------------------------------------------------------
  seq_state_e                    seq_state;
  logic                          active;
  logic       [ SymbolWidth-1:0] symbol;
  logic       [    PrbWidth-1:0] prb;
  logic       [             3:0] sc;
  logic       [  GroupWidth-1:0] group;
  logic       [    PrbWidth-1:0] next_prb;
  logic                          next_valid;
  logic                          prime_done;
  logic                          cur_valid;
  prb_info_t                     cur_info;
  prb_info_t                     info_data;
  logic                          expect_start;
  logic                          quiet;

  // --------------------------------------------------------------------------
  // Input head
  // --------------------------------------------------------------------------
  dl_beat_t                      head;
  logic                          head_valid;
  logic                          head_start;
  logic       [SlotNumWidth-1:0] head_slot;

  assign head       = dl_in.data;
  assign head_valid = dl_in.valid;
  assign head_start = head.user.slot_start;
  assign head_slot  = head.user.slot_num;
  assign query_slot = head_slot;

  // --------------------------------------------------------------------------
  // Slot start decision
  // --------------------------------------------------------------------------
  logic [1:0] older;
  logic [1:0] match;
  logic [1:0] newer;
  logic [1:0] release_missing;
  logic       older_than_held;
  logic       deciding;
  logic       wait_older;
  logic       accept;
  logic       accept_buffer;
  logic       hold_start;
  logic       discard;
  logic       stray;

  for (genvar b = 0; b < 2; b++) begin : g_decide
    assign older[b]           = buf_held[b] && slot_older(buf_slot[b], head_slot);
    assign match[b]           = buf_held[b] && buf_slot[b] == head_slot;
    assign newer[b]           = buf_held[b] && slot_older(head_slot, buf_slot[b]);
    assign release_missing[b] = deciding && older[b] && buf_state[b] == BUF_READY;
  end

  assign deciding = seq_state == SEQ_IDLE && head_valid && head_start && !flush;
  assign wait_older = |(older & ~release_missing);
  assign accept_buffer = !(match[0] && buf_state[0] == BUF_READY);
  assign accept        = deciding && !(|release_missing) && !wait_older
                      && match[accept_buffer] && buf_state[accept_buffer] == BUF_READY;
  assign older_than_held = |buf_held && &(newer | ~buf_held);
  assign hold_start = |match || (query_queued && !older_than_held);
  assign discard = deciding && !(|release_missing) && !wait_older && !hold_start;
  assign stray = seq_state == SEQ_IDLE && head_valid && !head_start && !flush;
  assign slot_seen = accept || discard;

  // --------------------------------------------------------------------------
  // Position issue
  // --------------------------------------------------------------------------
  logic                         failed;
  logic                         allocated;
  logic                         last_expected;
  logic                         frame_error;
  logic                         credit_ok;
  logic                         issue;
  logic                         sequence_take;
  logic                         group_end;
  logic                         sc_end;
  logic                         prb_end;
  logic                         slot_end;
  logic                         dropping;
  logic        [CountWidth-1:0] fifo_count;
  logic        [CountWidth-1:0] in_flight;
  prec_token_t                  token;

  assign failed = buf_failed[active];
  assign allocated = cur_valid && !failed;
  assign last_expected = prb == buf_last_prb[active] && sc == 4'(LastSc);
  assign frame_error   = seq_state == SEQ_RUN && allocated && group == '0 && head_valid && !flush
                      && ((head_start && !expect_start) || (dl_in.last != last_expected));
  assign credit_ok = fifo_count + in_flight < CountWidth'(FifoDepth);
  assign issue = seq_state == SEQ_RUN && credit_ok && (!allocated || head_valid);
  assign group_end = group == GroupWidth'(Groups - 1);
  assign sc_end = group_end && sc == 4'(LastSc);
  assign prb_end = sc_end && prb == PrbWidth'(LastPrb);
  assign slot_end = issue && prb_end && symbol == SymbolWidth'(NUM_SYMBOL - 1);
  assign sequence_take = issue && allocated && !frame_error && group_end;
  assign dropping = seq_state == SEQ_IDLE || failed;

  assign dl_in.ready = rst_n && (sequence_take || (head_valid && !head_start && dropping)
                              || discard || (accept && buf_failed[accept_buffer]) || flush);

  assign token.zero = !allocated || frame_error;
  assign token.error = failed || frame_error;
  assign token.last = prb_end;
  assign token.slot_start = symbol == '0 && prb == '0 && sc == '0 && group == '0;
  assign token.slot_num = buf_slot[active];
  assign token.exponent = cur_info.exponent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_state    <= SEQ_IDLE;
      active       <= 1'b0;
      expect_start <= 1'b0;
      quiet        <= 1'b1;
    end else begin
      case (seq_state)
        SEQ_IDLE: begin
          if (accept) begin
            seq_state    <= SEQ_PRIME;
            active       <= accept_buffer;
            expect_start <= 1'b1;
            quiet        <= buf_failed[accept_buffer];
          end else if (discard || stray) begin
            quiet <= 1'b1;
          end
        end
        SEQ_PRIME: begin
          if (prime_done) begin
            seq_state <= SEQ_RUN;
          end
        end
        default: begin
          if (slot_end) begin
            seq_state <= SEQ_IDLE;
          end
          if (sequence_take) begin
            expect_start <= 1'b0;
          end
        end
      endcase
      if (flush || (seq_state != SEQ_IDLE && (failed || frame_error))) begin
        quiet <= 1'b1;
      end
    end
  end

  // Position counters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol     <= '0;
      prb        <= '0;
      sc         <= '0;
      group      <= '0;
      next_prb   <= '0;
      prime_done <= 1'b0;
      cur_valid  <= 1'b0;
    end else if (accept) begin
      symbol     <= '0;
      prb        <= '0;
      sc         <= '0;
      group      <= '0;
      next_prb   <= '0;
      prime_done <= 1'b0;
    end else if (seq_state == SEQ_PRIME) begin
      prime_done <= 1'b1;
      if (prime_done) begin
        cur_info  <= info_data;
        cur_valid <= next_valid;
        next_prb  <= PrbWidth'(1);
      end
    end else if (issue) begin
      group <= group_end ? '0 : group + 1'b1;
      if (group_end) begin
        sc <= sc == 4'(LastSc) ? '0 : sc + 1'b1;
      end
      if (sc_end) begin
        prb       <= prb == PrbWidth'(LastPrb) ? '0 : prb + 1'b1;
        next_prb  <= next_prb == PrbWidth'(LastPrb) ? '0 : next_prb + 1'b1;
        cur_info  <= info_data;
        cur_valid <= next_valid;
      end
      if (prb_end) begin
        symbol <= symbol + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    next_valid <= buf_prb_valid[active][next_prb];
  end

  // --------------------------------------------------------------------------
  // Weight store
  // --------------------------------------------------------------------------
  cplx16_t   [AntPerBeat-1:0][NUM_LAYER-1:0] read_word;
  prb_info_t                                 write_info;
  logic      [           1:0]                bank_read;
  logic      [           1:0]                bank_write;

  assign write_info.num_layers = load_layers;
  assign write_info.exponent   = weight_beat.exponent;

  zm_prec_store #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_valid  (row_take),
      .write_bank   (load_buffer),
      .write_prb    (weight_beat.prb),
      .write_antenna(weight_beat.antenna),
      .write_row    (weight_beat.row[NUM_LAYER-1:0]),
      .write_info   (write_info),
      .read_valid   (issue && allocated),
      .read_bank    (active),
      .read_prb     (prb),
      .read_group   (group),
      .read_word    (read_word),
      .info_bank    (active),
      .info_prb     (next_prb),
      .info_data    (info_data),
      .bank_read    (bank_read),
      .bank_write   (bank_write)
  );

  // --------------------------------------------------------------------------
  // Symbol operand, masked to the layer count
  // --------------------------------------------------------------------------
  logic                        issue_q;
  prec_token_t                 token_q;
  cplx16_t     [NUM_LAYER-1:0] symbol_q;
  logic                        operand_valid_q;
  prec_token_t                 operand_token_q;
  cplx16_t     [NUM_LAYER-1:0] operand_symbol_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q         <= 1'b0;
      operand_valid_q <= 1'b0;
    end else begin
      issue_q         <= issue;
      operand_valid_q <= issue_q;
    end
  end

  always_ff @(posedge clk) begin
    token_q <= token;
    for (int l = 0; l < NUM_LAYER; l++) begin
      symbol_q[l] <= LayerCntWidth'(l) < cur_info.num_layers ? head.data[l*CplxWidth+:CplxWidth]
                                                             : '0;
    end
  end

  // Weight words leave the store two cycles after the issue
  always_ff @(posedge clk) begin
    operand_token_q  <= token_q;
    operand_symbol_q <= symbol_q;
  end

  // --------------------------------------------------------------------------
  // Array and output queue
  // --------------------------------------------------------------------------
  logic       array_valid;
  dliq_beat_t array_beat;
  logic       array_last;
  logic       fifo_ready;
  logic       fifo_valid;

  zm_prec_array #(
      .NUM_LAYER(NUM_LAYER)
  ) u_array (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (operand_valid_q),
      .in_token (operand_token_q),
      .in_weight(read_word),
      .in_symbol(operand_symbol_q),
      .out_valid(array_valid),
      .out_beat (array_beat),
      .out_last (array_last)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + CountWidth'(issue) - CountWidth'(array_valid);
    end
  end

  zm_fifo #(
      .WIDTH(BeatWidth),
      .DEPTH(FifoDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (array_valid),
      .in_ready (fifo_ready),
      .in_data  ({array_last, array_beat}),
      .out_valid(fifo_valid),
      .out_ready(dliq_out.ready && rst_n),
      .out_data ({dliq_out.last, dliq_out.data}),
      .count    (fifo_count)
  );

  // Valid outputs are gated because the queue count clears only at the reset edge
  assign dliq_out.valid = rst_n && fifo_valid;

  // --------------------------------------------------------------------------
  // Abort by tag
  // --------------------------------------------------------------------------
  logic                     abort_q;
  logic [     TagWidth-1:0] abort_tag_q;
  logic [MaxJobPerSlot-1:0] abort_hit   [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_valid;
    end
  end

  always_ff @(posedge clk) begin
    abort_tag_q <= abort_tag;
  end

  // A job record that is offered when the abort arrives is marked when it is taken. Records
  // offered later must carry their own aborted flag from the sender.
  logic                     abort_offered;
  logic                     abort_armed;
  logic                     record_aborted;
  logic [JobIndexWidth-1:0] record_index;

  assign abort_offered = abort_q && weight_in.valid && weight_beat.kind == WEIGHT_JOB
                      && weight_beat.job.tag == abort_tag_q;
  assign record_aborted = job_take && (weight_beat.job.aborted || abort_offered || abort_armed);
  assign record_index = job_open ? '0 : JobIndexWidth'(buf_jobs[load_buffer]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_armed <= 1'b0;
    end else begin
      abort_armed <= (abort_armed || abort_offered) && !weight_take && !flush;
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int j = 0; j < MaxJobPerSlot; j++) begin
        abort_hit[b][j] = abort_q && buf_state[b] != BUF_FREE && buf_state[b] != BUF_RELEASE
                       && JobCountWidth'(j) < buf_jobs[b] && buf_tag[b][j] == abort_tag_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Completion events
  // --------------------------------------------------------------------------
  logic                            event_busy;
  logic                            event_buffer;
  logic        [JobIndexWidth-1:0] event_index;
  logic                            event_done;
  prec_event_t                     event_data;

  assign event_data.tag = buf_tag[event_buffer][event_index];
  assign event_data.slot_num = buf_slot[event_buffer];
  always_comb begin
    if (buf_aborted[event_buffer][event_index]) begin
      event_data.status = ST_ABORTED;
    end else if (buf_job_failed[event_buffer][event_index]) begin
      event_data.status = ST_AXI_ERROR;
    end else begin
      event_data.status = buf_status[event_buffer];
    end
  end

  assign event_done          = event_out.valid && event_out.ready
                            && JobCountWidth'(event_index) == buf_jobs[event_buffer] - 1'b1;

  assign event_out.valid = rst_n && event_busy;
  assign event_out.data = event_data;
  assign event_out.last = JobCountWidth'(event_index) == buf_jobs[event_buffer] - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_busy <= 1'b0;
    end else if (!event_busy) begin
      event_busy <= buf_state[0] == BUF_RELEASE || buf_state[1] == BUF_RELEASE;
    end else if (event_done) begin
      event_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!event_busy) begin
      // Two slots released together report the older one first
      if (buf_state[0] == BUF_RELEASE && buf_state[1] == BUF_RELEASE) begin
        event_buffer <= slot_older(buf_slot[1], buf_slot[0]);
      end else begin
        event_buffer <= buf_state[0] != BUF_RELEASE;
      end
      event_index <= '0;
    end else if (event_out.valid && event_out.ready) begin
      event_index <= event_index + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Buffer state
  // --------------------------------------------------------------------------
  // At most one transition reaches a buffer in a cycle, because each one starts from a different state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        buf_state[b]     <= BUF_FREE;
        buf_failed[b]    <= 1'b0;
        buf_aborted[b]   <= '0;
        buf_job_failed[b] <= '0;
        buf_prb_valid[b] <= '0;
      end
    end else begin
      if (job_open) begin
        buf_state[load_target]      <= BUF_LOADING;
        buf_failed[load_target]     <= 1'b0;
        buf_aborted[load_target]    <= '0;
        buf_job_failed[load_target] <= '0;
        buf_prb_valid[load_target]  <= '0;
      end
      if (weight_take && weight_in.last && (load_active || job_take)) begin
        buf_state[load_target] <= BUF_READY;
      end
      if (row_take) begin
        buf_prb_valid[load_buffer][weight_beat.prb] <= 1'b1;
      end

      for (int b = 0; b < 2; b++) begin
        if (release_missing[b]) begin
          buf_state[b] <= BUF_RELEASE;
        end
        if (|abort_hit[b]) begin
          buf_aborted[b] <= buf_aborted[b] | abort_hit[b];
          buf_failed[b]  <= 1'b1;
        end
      end

      if (record_aborted) begin
        buf_aborted[load_target][record_index] <= 1'b1;
        buf_failed[load_target]                <= 1'b1;
      end

      // A failed row belongs to the last job record taken
      if (row_failed) begin
        buf_job_failed[load_buffer][JobIndexWidth'(buf_jobs[load_buffer] - 1'b1)] <= 1'b1;
        buf_failed[load_buffer] <= 1'b1;
      end

      if (accept) begin
        buf_state[accept_buffer] <= BUF_ACTIVE;
      end
      if (seq_state == SEQ_RUN && frame_error) begin
        buf_failed[active] <= 1'b1;
      end
      if (slot_end) begin
        buf_state[active] <= BUF_RELEASE;
      end
      if (event_done) begin
        buf_state[event_buffer] <= BUF_FREE;
      end

      // Flush: every held job is aborted, and only an active slot runs on
      if (flush_rise) begin
        for (int b = 0; b < 2; b++) begin
          if (buf_state[b] != BUF_FREE && buf_state[b] != BUF_RELEASE) begin
            buf_aborted[b] <= '1;
            buf_failed[b]  <= 1'b1;
          end
          if (buf_held[b]) begin
            buf_state[b] <= BUF_RELEASE;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_open) begin
      buf_slot[load_target]     <= weight_beat.job.slot_num;
      buf_jobs[load_target]     <= JobCountWidth'(1);
      buf_last_prb[load_target] <= job_end;
      buf_tag[load_target][0]   <= weight_beat.job.tag;
    end else if (job_take) begin
      buf_jobs[load_buffer] <= buf_jobs[load_buffer] + 1'b1;
      buf_tag[load_buffer][JobIndexWidth'(buf_jobs[load_buffer])] <= weight_beat.job.tag;
      if (job_end > buf_last_prb[load_buffer]) begin
        buf_last_prb[load_buffer] <= job_end;
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (release_missing[b]) begin
        buf_status[b] <= ST_SLOT_MISSING;
      end
    end
    if (slot_end) begin
      buf_status[active] <= failed || frame_error ? ST_INPUT_ERROR : ST_OK;
    end
  end

  // --------------------------------------------------------------------------
  // Error pulses
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framing_error <= 1'b0;
      slot_discard  <= 1'b0;
    end else begin
      framing_error <= frame_error || (stray && !quiet);
      slot_discard  <= discard;
    end
  end

  logic unused_signals;

  assign unused_signals = ^{fifo_ready, bank_read, bank_write, weight_beat.row, head.user.reserved};

endmodule
