// ============================================================================
// zm_sched_fb.sv : feedback-pass sequencing of one slot entry
// ============================================================================

module zm_sched_fb
  import zm_pkg::*;
  import zm_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Head of the feedback queue
    input  logic                                   entry_valid,
    input  logic [   EntryWidth-1:0]               entry_index,
    input  logic                                   entry_buffer,
    input  logic [     PosWidth-1:0]               entry_count,
    input  logic [MaxJobPerSlot-1:0][JobWidth-1:0] entry_list,
    output logic                                   entry_ready,

    // Entry figures of the current pass
    input  logic       deltas_ready,
    input  logic       more_passes,
    output logic [1:0] pass,
    output logic       pass_begin,
    output logic       pass_end,
    output logic       run_end,

    // Job record copy and job state
    input logic     [JobWidth-1:0]                rec_write_job,
    input logic                                   rec_write,
    input job_rec_t                               rec_write_data,
    input logic     [  NumJob-1:0]                job_failed,
    input logic     [  NumJob-1:0][          1:0] job_last_pass,
    input logic     [  NumJob-1:0]                job_has_fb_stats,
    input logic     [  NumJob-1:0][NumSymbol-1:0] job_soft_ready,

    // Delta table
    output logic                          scale_read_valid,
    output logic         [  JobWidth-1:0] scale_read_job,
    output logic         [LayerWidth-1:0] scale_read_layer,
    input  scale_entry_t                  scale_read_data,

    // Job events
    output logic                   announce_valid,
    output logic [   JobWidth-1:0] announce_job,
    output logic [MaxLayer*16-1:0] announce_delta,
    output logic                   soft_take_valid,
    output logic [   JobWidth-1:0] soft_take_job,
    output logic [SymbolWidth-1:0] soft_take_symbol,

    zm_stream_if.source fb_weight_job,
    zm_stream_if.source fb_cmd,
    zm_stream_if.sink   fb_done,

    // Soft rows of non-final feedback commands
    input  logic                   soft_valid,
    output logic                   soft_expected,
    output logic [ EntryWidth-1:0] soft_entry,
    output logic [   JobWidth-1:0] soft_job,
    output logic [SymbolWidth-1:0] soft_symbol,
    output logic [   NumEntry-1:0] soft_pending,

    // Readers and finished symbols
    output logic                   add_valid,
    output logic [RegionWidth-1:0] add_region,
    output logic                   done_valid,
    output logic [RegionWidth-1:0] done_region,
    output logic                   soft_done_valid,
    output logic [RegionWidth-1:0] soft_done_region,
    output logic                   sequenced_valid,
    output logic [RegionWidth-1:0] sequenced_region,

    input  logic stats_pending,
    output logic feedback_burst,
    output logic busy
);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_START,
    ST_BEGIN,
    ST_LAST,
    ST_ANNOUNCE_STEP,
    ST_ANNOUNCE_READ,
    ST_SCALE,
    ST_ANNOUNCE,
    ST_STEP,
    ST_READ,
    ST_DECIDE
  } state_e;

  localparam int unsigned EntryBits = $bits(fb_entry_t);
  localparam int unsigned TrackWidth = $bits(eq_track_t);
  localparam int unsigned SoftWidth = $bits(soft_track_t);
  localparam int unsigned SoftCountWidth = $clog2(SoftDepth + 1);

  state_e                                      state;
  logic      [   EntryWidth-1:0]               entry_q;
  logic                                        buffer_q;
  logic      [     PosWidth-1:0]               count_q;
  logic      [MaxJobPerSlot-1:0][JobWidth-1:0] list_q;
  logic      [     PosWidth-1:0]               position;
  logic      [  SymbolWidth-1:0]               symbol;
  logic      [     JobWidth-1:0]               job;
  logic                                        last_run;
  logic                                        take_part;
  logic                                        final_q;
  logic                                        failed_q;
  logic                                        announcing;
  logic                                        announce_part;
  logic      [  RegionWidth-1:0]               symbol_region;

  job_rec_t                                    rec;
  logic      [  JobRecWidth-1:0]               rec_bits;
  logic                                        drained;
  logic                                        active;
  logic                                        push;
  logic                                        push_room;
  fb_entry_t                                   push_entry;
  logic                                        symbol_end;

  logic      [   LayerWidth-1:0]               scale_layer;
  logic                                        scale_capture;
  logic      [   LayerWidth-1:0]               capture_layer;
  logic      [     MaxLayer-1:0][        15:0] layer_scale;
  logic      [     MaxLayer-1:0][        15:0] layer_field;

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
      .rd_en  ((state == ST_ANNOUNCE_STEP || state == ST_STEP) && position != count_q),
      .rd_addr(list_q[position[PosWidth-2:0]]),
      .rd_data(rec_bits)
  );

  assign rec         = job_rec_t'(rec_bits);

  // --------------------------------------------------------------------------
  // Passes of one entry
  // --------------------------------------------------------------------------
  // Pass j starts once every command of the previous pass has its fb_done,
  // since zm_dfe rewrites its feedback X bank in place
  assign entry_ready = rst_n && state == ST_IDLE;
  assign pass_begin  = state == ST_START && drained && deltas_ready;
  assign symbol_end  = state == ST_STEP && position == count_q;
  assign pass_end    = symbol_end && symbol == SymbolWidth'(NumSymbol - 1);
  assign run_end     = pass_end && last_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (entry_valid) state <= ST_START;
        end
        ST_START: begin
          if (pass_begin) state <= ST_BEGIN;
        end
        ST_BEGIN: state <= ST_LAST;
        ST_LAST: state <= ST_ANNOUNCE_STEP;
        ST_ANNOUNCE_STEP: begin
          if (position != count_q) state <= ST_ANNOUNCE_READ;
          else state <= ST_STEP;
        end
        ST_ANNOUNCE_READ: state <= ST_SCALE;
        ST_SCALE: begin
          if (!announce_part || scale_layer == LayerWidth'(MaxLayer - 1)) state <= ST_ANNOUNCE;
        end
        ST_ANNOUNCE: begin
          if (!announce_part || fb_weight_job.valid && fb_weight_job.ready) begin
            state <= ST_ANNOUNCE_STEP;
          end
        end
        ST_STEP: begin
          if (position != count_q) state <= ST_READ;
          else if (pass_end) state <= last_run ? ST_IDLE : ST_START;
        end
        ST_READ: state <= ST_DECIDE;
        ST_DECIDE: begin
          if (!active || push) state <= ST_STEP;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass <= '0;
    end else if (state == ST_IDLE && entry_valid) begin
      pass <= 2'd1;
    end else if (pass_end && !last_run) begin
      pass <= pass + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && entry_valid) begin
      entry_q  <= entry_index;
      buffer_q <= entry_buffer;
      count_q  <= entry_count;
      list_q   <= entry_list;
    end
    if (state == ST_LAST) begin
      last_run <= !more_passes;
      position <= '0;
      symbol   <= '0;
    end
    if (state == ST_ANNOUNCE_STEP || state == ST_STEP) begin
      if (position != count_q) begin
        job <= list_q[position[PosWidth-2:0]];
      end else begin
        position <= '0;
        if (state == ST_STEP) symbol <= symbol + 1'b1;
      end
    end
    if (state == ST_ANNOUNCE_READ || state == ST_READ) begin
      take_part <= job_last_pass[job] >= pass;
      final_q   <= job_last_pass[job] == pass;
      failed_q  <= job_failed[job];
    end
    if (state == ST_ANNOUNCE && (!announce_part || fb_weight_job.valid && fb_weight_job.ready)) begin
      position <= position + 1'b1;
    end
    if (state == ST_DECIDE && (!active || push)) position <= position + 1'b1;
  end

  // --------------------------------------------------------------------------
  // Layer scales, one table read per layer
  // --------------------------------------------------------------------------
  // Layers at or above the job's layer count take 1.0 and no record field
  assign scale_read_valid = state == ST_SCALE && announce_part;
  assign scale_read_job   = job;
  assign scale_read_layer = scale_layer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_capture <= 1'b0;
    end else begin
      scale_capture <= scale_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_ANNOUNCE_READ) scale_layer <= '0;
    else if (state == ST_SCALE) scale_layer <= scale_layer + 1'b1;
    if (scale_read_valid) capture_layer <= scale_layer;
    if (scale_capture) begin
      if (LayerCntWidth'(capture_layer) < rec.num_layers) begin
        layer_scale[capture_layer] <= scale_read_data.scale;
        layer_field[capture_layer] <= scale_read_data.field;
      end else begin
        layer_scale[capture_layer] <= UnitScale;
        layer_field[capture_layer] <= '0;
      end
    end
  end

  assign announce_delta = layer_field;

  // --------------------------------------------------------------------------
  // Feedback job records
  // --------------------------------------------------------------------------
  // A job that has failed when its pass begins sends no record in that pass
  always_comb begin
    fb_weight_job.data.tag             = rec.tag;
    fb_weight_job.data.buffer          = buffer_q;
    fb_weight_job.data.pass            = pass;
    fb_weight_job.data.waveform        = rec.waveform;
    fb_weight_job.data.num_layers      = rec.num_layers;
    fb_weight_job.data.granule         = rec.granule;
    fb_weight_job.data.prb_start       = rec.prb_start;
    fb_weight_job.data.prb_count       = rec.prb_count;
    fb_weight_job.data.layer_scale     = layer_scale;
    fb_weight_job.data.inv_mode        = rec.inv_mode;
    fb_weight_job.data.neumann_factors = rec.neumann_factors;
  end

  assign announce_part       = take_part && !failed_q && !rec.empty;
  assign fb_weight_job.valid = state == ST_ANNOUNCE && announce_part && !scale_capture;
  assign fb_weight_job.last  = 1'b1;
  assign announce_valid      = fb_weight_job.valid && fb_weight_job.ready;
  assign announce_job        = job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      announcing     <= 1'b0;
      feedback_burst <= 1'b0;
    end else begin
      if (state == ST_LAST) announcing <= 1'b1;
      else if (state == ST_ANNOUNCE_STEP && position == count_q) announcing <= 1'b0;
      feedback_burst <= announce_valid || (feedback_burst && (announcing || stats_pending));
    end
  end

  // --------------------------------------------------------------------------
  // Symbol by symbol over the entry's jobs
  // --------------------------------------------------------------------------
  // In a non-final pass a failed job sends nothing further. In its final
  // pass every command of a failed job is an erasure.
  assign active = take_part && rec.symbol_mask[symbol] && !rec.empty && (!failed_q || final_q);
  assign push   = state == ST_DECIDE && active && push_room;

  always_comb begin
    push_entry.entry          = entry_q;
    push_entry.job            = job;
    push_entry.cmd.tag        = rec.tag;
    push_entry.cmd.buffer     = buffer_q;
    push_entry.cmd.symbol     = symbol;
    push_entry.cmd.pass       = pass;
    push_entry.cmd.final_pass = final_q;
    push_entry.cmd.erasure    = failed_q;
    push_entry.cmd.waveform   = rec.waveform;
    push_entry.cmd.num_layers = rec.num_layers;
    push_entry.cmd.granule    = rec.granule;
    push_entry.cmd.prb_start  = rec.prb_start;
    push_entry.cmd.prb_count  = rec.prb_count;
    push_entry.cmd.modulation = rec.modulation;
  end

  assign add_valid        = push && !failed_q;
  assign add_region       = symbol_region;
  assign sequenced_valid  = symbol_end && last_run;
  assign sequenced_region = symbol_region;

  // --------------------------------------------------------------------------
  // Commands, in queue order
  // --------------------------------------------------------------------------
  logic                         head_valid;
  fb_entry_t                    head;
  logic        [ EntryBits-1:0] head_bits;
  logic                         head_erasure;
  logic                         head_go;
  logic                         cmd_fire;
  logic                         cmd_counted;
  logic        [EntryWidth-1:0] cmd_entry;
  logic        [  JobWidth-1:0] cmd_job;
  logic                         track_valid;
  eq_track_t                    track_push;
  eq_track_t                    track_head;
  logic        [TrackWidth-1:0] track_bits;
  soft_track_t                  soft_push;
  soft_track_t                  soft_head;
  logic        [ SoftWidth-1:0] soft_bits;
  logic                         done_fire;
  logic                         soft_fire;

  zm_fifo #(
      .WIDTH(EntryBits),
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

  assign track_space = 32'(track_count) + 32'(fb_cmd.valid) < EqDepth;
  assign soft_space = 32'(soft_count) + 32'(fb_cmd.valid) < SoftDepth;

  assign head = fb_entry_t'(head_bits);

  // A command with data waits for the job's figures of this pass and for
  // the soft rows of its symbol from the previous pass
  assign head_erasure = head.cmd.erasure || job_failed[head.job];
  assign head_go = head_valid && track_space && soft_space && (!fb_cmd.valid || fb_cmd.ready) &&
                   (head_erasure ||
                    (job_has_fb_stats[head.job] && job_soft_ready[head.job][head.cmd.symbol]));
  assign cmd_fire = fb_cmd.valid && fb_cmd.ready;

  assign soft_take_valid = head_go && !head_erasure;
  assign soft_take_job = head.job;
  assign soft_take_symbol = head.cmd.symbol;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fb_cmd.valid <= 1'b0;
    end else if (head_go) begin
      fb_cmd.valid <= 1'b1;
    end else if (fb_cmd.ready) begin
      fb_cmd.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_go) begin
      cmd_counted         <= !head.cmd.erasure;
      cmd_entry           <= head.entry;
      cmd_job             <= head.job;
      fb_cmd.data         <= head.cmd;
      fb_cmd.data.erasure <= head_erasure;
    end
  end

  assign fb_cmd.last = 1'b1;

  // --------------------------------------------------------------------------
  // Answers
  // --------------------------------------------------------------------------
  assign track_push.counted = cmd_counted && fb_cmd.data.final_pass;
  assign track_push.region = region_of(fb_cmd.data.buffer, fb_cmd.data.symbol);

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
      .out_ready(done_fire),
      .out_data (track_bits),
      .count    (track_count)
  );

  assign track_head        = eq_track_t'(track_bits);
  assign fb_done.ready     = rst_n && track_valid;
  assign done_fire         = fb_done.valid && fb_done.ready;
  assign done_valid        = done_fire && track_head.counted;
  assign done_region       = track_head.region;

  assign soft_push.counted = cmd_counted;
  assign soft_push.region  = region_of(fb_cmd.data.buffer, fb_cmd.data.symbol);
  assign soft_push.entry   = cmd_entry;
  assign soft_push.job     = cmd_job;
  assign soft_push.symbol  = fb_cmd.data.symbol;

  zm_fifo #(
      .WIDTH(SoftWidth),
      .DEPTH(SoftDepth)
  ) u_soft (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_fire && !fb_cmd.data.final_pass),
      .in_ready (),
      .in_data  (soft_push),
      .out_valid(soft_expected),
      .out_ready(soft_fire),
      .out_data (soft_bits),
      .count    (soft_count)
  );

  assign soft_head = soft_track_t'(soft_bits);
  assign soft_fire = soft_valid && soft_expected;
  assign soft_entry = soft_head.entry;
  assign soft_job = soft_head.job;
  assign soft_symbol = soft_head.symbol;
  assign soft_done_valid = soft_fire && soft_head.counted;
  assign soft_done_region = soft_head.region;

  // Non-final commands of each entry that await their soft rows
  logic [NumEntry-1:0][SoftCountWidth-1:0] entry_soft;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_soft <= '0;
    end else begin
      for (int e = 0; e < NumEntry; e++) begin
        entry_soft[e] <= entry_soft[e] +
            SoftCountWidth'(cmd_fire && !fb_cmd.data.final_pass && cmd_entry == EntryWidth'(e)) -
            SoftCountWidth'(soft_fire && soft_head.entry == EntryWidth'(e));
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NumEntry; e++) soft_pending[e] = entry_soft[e] != '0;
  end

  // Walking the symbols of a pass, for the bound checker
  logic walking;

  assign walking = state inside {ST_ANNOUNCE_STEP, ST_ANNOUNCE_READ, ST_ANNOUNCE, ST_STEP, ST_READ,
                                 ST_DECIDE};

  assign drained = !head_valid && !fb_cmd.valid && !track_valid;
  assign busy = state != ST_IDLE || head_valid || fb_cmd.valid || track_valid || soft_expected;

  logic unused_fields;
  assign unused_fields = ^{rec.slot_num, rec.passes, rec.chan_exp, rec.chan_addr, rec.noise_addr,
                           fb_done.data, fb_done.last};

endmodule
