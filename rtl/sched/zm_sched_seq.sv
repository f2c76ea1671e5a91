// ============================================================================
// zm_sched_seq.sv : first-pass sequencing
// ============================================================================

module zm_sched_seq
  import zm_pkg::*;
  import zm_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Next entry to sequence
    input  logic                                   entry_valid,
    input  logic [   EntryWidth-1:0]               entry_index,
    input  logic                                   entry_bound,
    input  logic                                   entry_lost,
    input  logic                                   entry_buffer,
    input  logic [     PosWidth-1:0]               entry_count,
    input  logic [MaxJobPerSlot-1:0][JobWidth-1:0] entry_list,
    output logic                                   entry_ready,
    output logic [   EntryWidth-1:0]               current_entry,
    input  logic                                   weights_ready,
    input  logic                                   corrupt,
    output logic                                   entry_done,

    // Job record copy and job state
    input logic                         rec_write,
    input logic     [JobWidth-1:0]      rec_write_job,
    input job_rec_t                     rec_write_data,
    input logic     [  NumJob-1:0]      job_failed,
    input logic     [  NumJob-1:0]      job_final,
    input logic     [  NumJob-1:0][7:0] job_store_exp,
    input logic                         hold_regions,

    zm_stream_if.source mf_req,
    zm_stream_if.sink   mf_done,
    zm_stream_if.source eq_cmd,
    zm_stream_if.sink   eq_done,

    // Soft rows of non-final commands
    input  logic                   soft_valid,
    output logic                   soft_expected,
    output logic [   JobWidth-1:0] soft_job,
    output logic [SymbolWidth-1:0] soft_symbol,

    // Readers and finished symbols of the feedback context
    input logic                   fb_add_valid,
    input logic [RegionWidth-1:0] fb_add_region,
    input logic                   fb_done_valid,
    input logic [RegionWidth-1:0] fb_done_region,
    input logic                   fb_soft_valid,
    input logic [RegionWidth-1:0] fb_soft_region,
    input logic                   fb_sequenced_valid,
    input logic [RegionWidth-1:0] fb_sequenced_region,
    input logic [ EntryWidth-1:0] fb_sequenced_entry,

    // First-pass commands of each entry
    output logic                  push_valid,
    output logic                  final_sent_valid,
    output logic [EntryWidth-1:0] final_sent_entry,
    output logic                  soft_seen_valid,
    output logic [EntryWidth-1:0] soft_seen_entry,

    // Slot store regions
    input  logic                   bind_valid,
    input  logic                   bind_buffer,
    input  logic [ EntryWidth-1:0] bind_entry,
    input  logic                   symbol_done_valid,
    input  zm_ingest_pkg::region_t symbol_done,
    output logic                   release_valid,
    output zm_ingest_pkg::region_t release_region,
    output logic [   NumEntry-1:0] entry_regions,
    output logic                   busy
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WEIGHTS,
    ST_SYMBOL,
    ST_STEP,
    ST_DECIDE
  } state_e;

  localparam int unsigned CmdWidth = $bits(cmd_entry_t);
  localparam int unsigned TrackWidth = $bits(eq_track_t);
  localparam int unsigned CreditWidth = $clog2(CmdDepth + 1);
  localparam int unsigned SoftWidth = $bits(soft_track_t);

  state_e                                           state;
  logic                                             bound_q;
  logic                                             buffer_q;
  logic        [     PosWidth-1:0]                  count_q;
  logic        [MaxJobPerSlot-1:0][   JobWidth-1:0] list_q;
  logic        [     PosWidth-1:0]                  position;
  logic        [  SymbolWidth-1:0]                  symbol;
  logic        [     JobWidth-1:0]                  job;
  logic                                             use_mf;
  logic                                             final_q;
  logic                                             skip_q;
  logic        [  RegionWidth-1:0]                  symbol_region;

  logic                                             symbol_ready;
  logic                                             take;
  logic                                             hold_open;
  logic                                             resume;

  logic                                             held_valid;
  logic                                             held_weights;
  logic        [   EntryWidth-1:0]                  held_entry;
  logic                                             held_buffer;
  logic        [     PosWidth-1:0]                  held_count;
  logic        [MaxJobPerSlot-1:0][   JobWidth-1:0] held_list;
  logic        [  SymbolWidth-1:0]                  held_symbol;

  job_rec_t                                         rec;
  logic        [  JobRecWidth-1:0]                  rec_bits;
  logic                                             active;
  logic                                             push;
  logic                                             push_room;
  cmd_entry_t                                       push_entry;

  logic                                             head_valid;
  cmd_entry_t                                       head;
  logic        [     CmdWidth-1:0]                  head_bits;
  logic                                             head_go;
  logic        [  CreditWidth-1:0]                  mf_credit;
  logic                                             track_valid;
  eq_track_t                                        track_head;
  logic        [   TrackWidth-1:0]                  track_bits;
  eq_track_t                                        track_push;
  logic                                             cmd_fire;
  logic                                             eq_counted;
  logic        [   EntryWidth-1:0]                  eq_entry;
  logic        [     JobWidth-1:0]                  eq_job;
  logic                                             mf_done_fire;
  logic                                             eq_done_fire;
  logic                                             soft_fire;
  soft_track_t                                      soft_push;
  soft_track_t                                      soft_head;
  logic        [    SoftWidth-1:0]                  soft_bits;

  assign symbol_region = region_of(buffer_q, symbol);

  // --------------------------------------------------------------------------
  // Job record copy
  // --------------------------------------------------------------------------
  zm_ram_1r1w #(
      .DEPTH(NumJob),
      .WIDTH(JobRecWidth)
  ) u_records (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (rec_write),
      .wr_addr(rec_write_job),
      .wr_data(rec_write_data),
      .rd_en  (state == ST_STEP && position != count_q),
      .rd_addr(list_q[position[PosWidth-2:0]]),
      .rd_data(rec_bits)
  );

  assign rec = job_rec_t'(rec_bits);

  // --------------------------------------------------------------------------
  // Symbol by symbol over the entry's jobs
  // --------------------------------------------------------------------------
  // A bound entry waiting for its weights or at a symbol boundary is held
  // while a lost entry sends its erasures, and resumes at that symbol. Its
  // own commands of the earlier symbols are already queued, so the blocks
  // of every job keep their order.
  assign hold_open = !held_valid && bound_q && (state == ST_WEIGHTS || state == ST_SYMBOL);
  assign entry_ready = rst_n && (state == ST_IDLE || (hold_open && entry_lost));
  assign take = entry_valid && entry_ready;
  // A job that has failed in a non-final pass sends no further command
  assign active = rec.symbol_mask[symbol] && !skip_q;
  assign push = state == ST_DECIDE && active && push_room && (!use_mf || mf_req.ready);
  assign entry_done    = state == ST_STEP && position == count_q &&
                         symbol == SymbolWidth'(NumSymbol - 1);
  assign resume = entry_done && held_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else if (take) begin
      state <= entry_bound ? ST_WEIGHTS : ST_SYMBOL;
    end else begin
      case (state)
        ST_WEIGHTS: begin
          if (weights_ready) state <= ST_SYMBOL;
        end
        ST_SYMBOL: begin
          if (!bound_q || corrupt || symbol_ready) state <= ST_STEP;
        end
        ST_STEP: begin
          if (position != count_q) state <= ST_DECIDE;
          else if (resume) state <= held_weights ? ST_WEIGHTS : ST_SYMBOL;
          else if (entry_done) state <= ST_IDLE;
          else state <= ST_SYMBOL;
        end
        ST_DECIDE: begin
          if (!active || push) state <= ST_STEP;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (take && state != ST_IDLE) begin
      held_valid <= 1'b1;
    end else if (resume) begin
      held_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take && state != ST_IDLE) begin
      held_weights <= state == ST_WEIGHTS;
      held_entry   <= current_entry;
      held_buffer  <= buffer_q;
      held_count   <= count_q;
      held_list    <= list_q;
      held_symbol  <= symbol;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      current_entry <= entry_index;
      bound_q       <= entry_bound;
      buffer_q      <= entry_buffer;
      count_q       <= entry_count;
      list_q        <= entry_list;
      symbol        <= '0;
      position      <= '0;
    end
    if (state == ST_STEP) begin
      if (position != count_q) begin
        job <= list_q[position[PosWidth-2:0]];
        use_mf <= bound_q && !corrupt && !job_failed[list_q[position[PosWidth-2:0]]];
        final_q <= job_final[list_q[position[PosWidth-2:0]]];
        skip_q  <= job_failed[list_q[position[PosWidth-2:0]]] &&
                   !job_final[list_q[position[PosWidth-2:0]]];
      end else if (resume) begin
        current_entry <= held_entry;
        bound_q       <= 1'b1;
        buffer_q      <= held_buffer;
        count_q       <= held_count;
        list_q        <= held_list;
        position      <= '0;
        symbol        <= held_symbol;
      end else begin
        position <= '0;
        symbol   <= symbol + 1'b1;
      end
    end
    if (state == ST_DECIDE && (!active || push)) position <= position + 1'b1;
  end

  // --------------------------------------------------------------------------
  // Requests into the command queue
  // --------------------------------------------------------------------------
  always_comb begin
    push_entry.wait_mf        = use_mf;
    push_entry.entry          = current_entry;
    push_entry.job            = job;
    push_entry.cmd.tag        = rec.tag;
    push_entry.cmd.buffer     = buffer_q;
    push_entry.cmd.symbol     = symbol;
    push_entry.cmd.pass       = 2'd0;
    push_entry.cmd.final_pass = final_q;
    push_entry.cmd.erasure    = !use_mf;
    push_entry.cmd.waveform   = rec.waveform;
    push_entry.cmd.num_layers = rec.num_layers;
    push_entry.cmd.granule    = rec.granule;
    push_entry.cmd.prb_start  = rec.prb_start;
    push_entry.cmd.prb_count  = rec.prb_count;
    push_entry.cmd.modulation = rec.modulation;
  end

  assign mf_req.valid               = state == ST_DECIDE && active && use_mf && push_room;
  assign mf_req.last                = 1'b1;
  assign mf_req.data.chan_store_exp = job_store_exp[job];
  assign mf_req.data.granule        = rec.granule;
  assign mf_req.data.prb_count      = rec.prb_count;
  assign mf_req.data.prb_start      = rec.prb_start;
  assign mf_req.data.symbol_mask    = rec.symbol_mask;
  assign mf_req.data.symbol         = symbol;
  assign mf_req.data.buffer         = buffer_q;
  assign mf_req.data.job_tag        = rec.tag;

  zm_fifo #(
      .WIDTH(CmdWidth),
      .DEPTH(CmdDepth)
  ) u_commands (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_room),
      .in_data  (push_entry),
      .out_valid(head_valid),
      .out_ready(head_go),
      .out_data (head_bits),
      .count    ()
  );

  // A queue takes the command in flight as well as the next one, so the
  // next one goes only while both fit
  logic [$clog2(EqDepth+1)-1:0] track_count;
  logic [$clog2(SoftDepth+1)-1:0] soft_count;
  logic track_space;
  logic soft_space;

  assign track_space = 32'(track_count) + 32'(eq_cmd.valid) < EqDepth;
  assign soft_space = 32'(soft_count) + 32'(eq_cmd.valid) < SoftDepth;

  assign head = cmd_entry_t'(head_bits);

  // --------------------------------------------------------------------------
  // Equalizer commands, in queue order
  // --------------------------------------------------------------------------
  // A job that failed after its mf request still gets its command, as an
  // erasure, so that its blocks keep their order behind the ones in flight
  assign head_go = head_valid && (!head.wait_mf || mf_credit != '0) && track_space && soft_space &&
                   (!eq_cmd.valid || eq_cmd.ready);
  assign cmd_fire = eq_cmd.valid && eq_cmd.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eq_cmd.valid <= 1'b0;
    end else if (head_go) begin
      eq_cmd.valid <= 1'b1;
    end else if (eq_cmd.ready) begin
      eq_cmd.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_go) begin
      eq_counted          <= head.wait_mf;
      eq_entry            <= head.entry;
      eq_job              <= head.job;
      eq_cmd.data         <= head.cmd;
      eq_cmd.data.erasure <= head.cmd.erasure || job_failed[head.job];
    end
  end

  assign eq_cmd.last   = 1'b1;

  assign mf_done_fire  = mf_done.valid && mf_done.ready;
  assign mf_done.ready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mf_credit <= '0;
    end else begin
      mf_credit <= mf_credit + CreditWidth'(mf_done_fire) - CreditWidth'(head_go && head.wait_mf);
    end
  end

  assign track_push.counted = eq_counted && eq_cmd.data.final_pass;
  assign track_push.region  = region_of(eq_cmd.data.buffer, eq_cmd.data.symbol);

  zm_fifo #(
      .WIDTH(TrackWidth),
      .DEPTH(EqDepth)
  ) u_tracking (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_fire),
      .in_ready (),
      .in_data  (track_push),
      .out_valid(track_valid),
      .out_ready(eq_done_fire),
      .out_data (track_bits),
      .count    (track_count)
  );

  assign track_head        = eq_track_t'(track_bits);
  assign eq_done.ready     = rst_n && track_valid;
  assign eq_done_fire      = eq_done.valid && eq_done.ready;

  // A non-final command reads its region until its soft rows are written
  assign soft_push.counted = eq_counted;
  assign soft_push.region  = region_of(eq_cmd.data.buffer, eq_cmd.data.symbol);
  assign soft_push.entry   = eq_entry;
  assign soft_push.job     = eq_job;
  assign soft_push.symbol  = eq_cmd.data.symbol;

  zm_fifo #(
      .WIDTH(SoftWidth),
      .DEPTH(SoftDepth)
  ) u_soft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_fire && !eq_cmd.data.final_pass),
      .in_ready (),
      .in_data  (soft_push),
      .out_valid(soft_expected),
      .out_ready(soft_fire),
      .out_data (soft_bits),
      .count    (soft_count)
  );

  assign soft_head   = soft_track_t'(soft_bits);
  assign soft_fire   = soft_valid && soft_expected;
  assign soft_job    = soft_head.job;
  assign soft_symbol = soft_head.symbol;

  // A final command ends for the entry that pushed it when it is sent, a
  // non-final one when its soft rows are written
  assign push_valid       = push;
  assign final_sent_valid = cmd_fire && eq_cmd.data.final_pass;
  assign final_sent_entry = eq_entry;
  assign soft_seen_valid  = soft_fire;
  assign soft_seen_entry  = soft_head.entry;

  // --------------------------------------------------------------------------
  // Region owners, readers and releases
  // --------------------------------------------------------------------------
  // The feedback context finishes the symbols of an entry with feedback passes
  logic first_mark;

  assign first_mark = state == ST_STEP && position == count_q && bound_q && !hold_regions;

  zm_sched_regions u_regions (
      .clk                (clk),
      .rst_n              (rst_n),
      .current_region     (symbol_region),
      .current_entry      (current_entry),
      .current_ready      (symbol_ready),
      .current_finished   (first_mark),
      .first_add_valid    (push && use_mf),
      .fb_add_valid       (fb_add_valid),
      .fb_add_region      (fb_add_region),
      .eq_remove_valid    (eq_done_fire && track_head.counted),
      .eq_remove_region   (track_head.region),
      .soft_remove_valid  (soft_fire && soft_head.counted),
      .soft_remove_region (soft_head.region),
      .fb_done_valid      (fb_done_valid),
      .fb_done_region     (fb_done_region),
      .fb_soft_valid      (fb_soft_valid),
      .fb_soft_region     (fb_soft_region),
      .fb_sequenced_valid (fb_sequenced_valid),
      .fb_sequenced_region(fb_sequenced_region),
      .fb_sequenced_entry (fb_sequenced_entry),
      .bind_valid         (bind_valid),
      .bind_buffer        (bind_buffer),
      .bind_entry         (bind_entry),
      .symbol_done_valid  (symbol_done_valid),
      .symbol_done        (symbol_done),
      .release_valid      (release_valid),
      .release_region     (release_region),
      .entry_regions      (entry_regions)
  );

  assign busy = state != ST_IDLE || head_valid || eq_cmd.valid || track_valid || soft_expected;

  logic unused_fields;
  assign unused_fields = ^{rec.empty, rec.slot_num, rec.inv_mode, rec.passes, rec.neumann_factors,
                           rec.chan_exp, rec.chan_addr, rec.noise_addr, mf_done.data,
                           mf_done.last, eq_done.data, eq_done.last};

endmodule
