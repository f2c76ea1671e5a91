// ============================================================================
// zm_sched.sv : uplink job scheduler
// ============================================================================

module zm_sched
  import zm_pkg::*;
  import zm_sched_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // Descriptors and records
          zm_stream_if.sink   ul_desc,
          zm_stream_if.source cpl,
    input logic               cpl_room,

    // Tables
    zm_stream_if.source noise_req,
    zm_stream_if.sink   noise_data,
    zm_stream_if.source chan_req,
    zm_stream_if.sink   chan_data,

    // Gram unit and equalizer weights
    zm_stream_if.source gram_req,
    zm_stream_if.source gram_rows,
    zm_stream_if.sink   gram_done,
    zm_stream_if.sink   gram_spill,
    zm_stream_if.source weight_job,
    zm_stream_if.sink   weight_stats,

    // Slot binding and regions
           zm_stream_if.sink           slot_query,
           zm_stream_if.source         slot_answer,
    output logic                       release_valid,
    output zm_ingest_pkg::region_t     release_region,
    input  logic                       symbol_done_valid,
    input  zm_ingest_pkg::region_t     symbol_done,
    input  logic                       slot_event_valid,
    input  zm_ingest_pkg::slot_event_t slot_event,
    input  logic                       ul_valid,
    input  logic                       ul_ready,

    // First pass
    zm_stream_if.source mf_req,
    zm_stream_if.sink   mf_done,
    zm_stream_if.source eq_cmd,
    zm_stream_if.sink   eq_done,

    // Feedback passes
    input  logic               [AxiAddrWidth-1:0] spill_base,
    output logic                                  feedback_burst,
           zm_stream_if.source                    spill_wr_req,
           zm_stream_if.source                    spill_wr_data,
           zm_stream_if.sink                      spill_wr_rsp,
           zm_stream_if.source                    spill_rd_req,
           zm_stream_if.sink                      spill_rd_data,
           zm_stream_if.source                    fb_gram,
           zm_stream_if.source                    fb_weight_job,
           zm_stream_if.sink                      fb_weight_stats,
           zm_stream_if.source                    fb_cmd,
           zm_stream_if.sink                      fb_done,
           zm_stream_if.sink                      soft_done,

    // LLR stream
    zm_stream_if.sink   delta,
    zm_stream_if.sink   llr_in,
    zm_stream_if.source llr_out,

    // Control and events
    input  logic                enable,
    input  logic                abort_all,
    input  logic                abort_tag_valid,
    input  logic [TagWidth-1:0] abort_tag,
    input  logic                flush_req,
    output logic                flush_done,
    output logic                sched_idle,
    output logic                ev_slot_drop,
    output logic                ev_input_err,
    output logic                ev_ul_job_done,
    output logic                ev_in_stall,
    output logic                slot_cycles_valid,
    output logic [        31:0] slot_cycles
);

  import zm_ingest_pkg::SLOT_ACCEPTED;
  import zm_ingest_pkg::SLOT_DROPPED;
  import zm_ingest_pkg::SLOT_CORRUPT;

  if (!((NUM_ANT == 64 && NUM_LAYER == 16) || (NUM_ANT == 32 && NUM_LAYER == 8))) begin : g_build
    $error("zm_sched: only the 64/16 and 32/8 builds are supported");
  end

  // --------------------------------------------------------------------------
  // Job state
  // --------------------------------------------------------------------------
  logic         [      NumJob-1:0]                                  job_valid;
  logic         [      NumJob-1:0][   EntryWidth-1:0]               job_entry;
  logic         [      NumJob-1:0][     TagWidth-1:0]               job_tag;
  logic         [      NumJob-1:0][ SlotNumWidth-1:0]               job_slot;
  logic         [      NumJob-1:0][     PrbWidth-1:0]               job_prb_first;
  logic         [      NumJob-1:0][       PrbWidth:0]               job_prb_last;
  logic         [      NumJob-1:0]                                  job_empty;
  logic         [      NumJob-1:0][LayerCntWidth-1:0]               job_layers;
  status_e      [      NumJob-1:0]                                  job_status;
  logic         [      NumJob-1:0]                                  job_passed;
  logic         [      NumJob-1:0]                                  job_table_busy;
  logic         [      NumJob-1:0]                                  job_has_store;
  logic         [      NumJob-1:0]                                  job_has_stats;
  logic         [      NumJob-1:0][              7:0]               job_store_exp;
  logic         [      NumJob-1:0][   BlockWidth-1:0]               job_expected;
  logic         [      NumJob-1:0][   BlockWidth-1:0]               job_sent;
  logic         [      NumJob-1:0]                                  job_recorded;
  logic         [      NumJob-1:0]                                  job_failed;
  logic         [      NumJob-1:0]                                  job_error;
  logic         [      NumJob-1:0][    PassWidth-1:0]               job_passes;
  logic         [      NumJob-1:0][              1:0]               job_last_pass;
  logic         [      NumJob-1:0][              1:0]               job_pass;
  logic         [      NumJob-1:0][    PassWidth-1:0]               job_passes_done;
  logic         [      NumJob-1:0]                                  job_final_done;
  logic         [      NumJob-1:0][  SymbolWidth-1:0]               job_last_symbol;
  logic         [      NumJob-1:0][     MaxLayer-1:0]               job_delta_seen;
  logic         [      NumJob-1:0]                                  job_has_fb_stats;
  logic         [      NumJob-1:0]                                  job_fb_wait;
  logic         [      NumJob-1:0][    NumSymbol-1:0]               job_soft_ready;
  logic         [      NumJob-1:0]                                  job_final;
  logic         [      NumJob-1:0]                                  job_has_delta;

  // --------------------------------------------------------------------------
  // Slot entries
  // --------------------------------------------------------------------------
  entry_state_e [    NumEntry-1:0]                                  entry_state;
  logic         [    NumEntry-1:0][ SlotNumWidth-1:0]               entry_slot;
  logic         [    NumEntry-1:0][     PosWidth-1:0]               entry_count;
  logic         [    NumEntry-1:0][MaxJobPerSlot-1:0][JobWidth-1:0] entry_list;
  logic         [    NumEntry-1:0]                                  entry_last;
  logic         [    NumEntry-1:0][     JobWidth-1:0]               entry_last_job;
  logic         [    NumEntry-1:0]                                  entry_last_queued;
  logic         [    NumEntry-1:0]                                  entry_owns;
  logic         [    NumEntry-1:0]                                  entry_buffer;
  logic         [    NumEntry-1:0]                                  entry_started;
  logic         [    NumEntry-1:0]                                  entry_sequenced;
  logic         [    NumEntry-1:0]                                  entry_corrupt;
  logic         [    NumEntry-1:0]                                  entry_read;
  logic         [    NumEntry-1:0][     PosWidth-1:0]               read_position;
  logic         [    NumEntry-1:0]                                  read_done;
  logic         [    NumEntry-1:0]                                  entry_feedback;
  logic         [    NumEntry-1:0]                                  entry_first_done;
  logic         [    NumEntry-1:0]                                  entry_handed;
  logic         [    NumEntry-1:0][              5:0]               entry_commands;
  logic         [  EntryWidth-1:0]                                  entry_head;
  logic         [  EntryWidth-1:0]                                  entry_tail;
  logic         [    EntryWidth:0]                                  entry_used;

  logic                                                             newest_valid;
  logic         [SlotNumWidth-1:0]                                  newest_slot;
  logic                                                             previous_valid;
  logic         [SlotNumWidth-1:0]                                  previous_slot;
  logic                                                             flush_active;
  logic                                                             flush_seen;
  logic                                                             flush_rise;

  // --------------------------------------------------------------------------
  // Intake
  // --------------------------------------------------------------------------
  logic                                                             accept_valid;
  intake_t                                                          accept;
  logic                                                             accept_aborted;
  logic                                                             accept_new_entry;
  logic         [  EntryWidth-1:0]                                  accept_entry;
  logic         [  EntryWidth-1:0]                                  insert_entry;
  logic         [    PosWidth-2:0]                                  insert_position;
  logic                                                             reject_valid;
  logic                                                             reject_ready;
  reject_t                                                          reject;
  logic                                                             intake_busy;
  logic                                                             deciding;
  logic         [SlotNumWidth-1:0]                                  deciding_slot;
  logic                                                             deciding_wait;
  logic         [      NumJob-1:0]                                  job_unqueued;
  logic                                                             free_found;
  logic         [    JobWidth-1:0]                                  free_job;

  always_comb begin
    free_found = 1'b0;
    free_job   = '0;
    for (int j = NumJob - 1; j >= 0; j--) begin
      if (!job_valid[j]) begin
        free_found = 1'b1;
        free_job   = JobWidth'(j);
      end
    end
  end

  // A job of a lost entry, or a failed job of a queued one, no longer counts
  // as queued
  always_comb begin
    for (int j = 0; j < NumJob; j++) begin
      job_unqueued[j] = entry_state[job_entry[j]] == ENTRY_LOST ||
                        (entry_state[job_entry[j]] == ENTRY_QUEUED && job_status[j] != ST_OK);
    end
  end

  // A failed last_in_slot job of a QUEUED entry no longer closes its slot.
  // The last such job of an entry stays valid while the entry is QUEUED, so
  // its index still names it.
  always_comb begin
    for (int e = 0; e < NumEntry; e++) begin
      entry_last_queued[e] = entry_last[e] &&
                             !(entry_state[e] == ENTRY_QUEUED && job_failed[entry_last_job[e]]);
    end
  end

  zm_sched_intake u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .ul_desc         (ul_desc),
      .job_valid       (job_valid),
      .job_live        (job_valid & ~job_recorded),
      .job_empty       (job_empty),
      .job_unqueued    (job_unqueued),
      .job_tag         (job_tag),
      .job_slot        (job_slot),
      .job_prb_first   (job_prb_first),
      .job_prb_last    (job_prb_last),
      .entry_state     (entry_state),
      .entry_slot      (entry_slot),
      .entry_count     (entry_count),
      .entry_last      (entry_last_queued),
      .entry_tail      (entry_tail),
      .job_room        (free_found),
      .newest_valid    (newest_valid),
      .newest_slot     (newest_slot),
      .binding_valid   (deciding),
      .binding_slot    (deciding_slot),
      .abort_all       (abort_all),
      .abort_tag_valid (abort_tag_valid),
      .abort_tag       (abort_tag),
      .accept_valid    (accept_valid),
      .accept_job      (free_job),
      .accept          (accept),
      .accept_aborted  (accept_aborted),
      .accept_new_entry(accept_new_entry),
      .accept_entry    (accept_entry),
      .reject_valid    (reject_valid),
      .reject_ready    (reject_ready),
      .reject          (reject),
      .binding_wait    (deciding_wait),
      .busy            (intake_busy)
  );

  // A new entry keeps the job count of its previous slot until this cycle,
  // so its first job goes to position 0 explicitly
  assign insert_entry    = accept_new_entry ? entry_tail : accept_entry;
  assign insert_position = accept_new_entry ? '0 : entry_count[insert_entry][PosWidth-2:0];

  // --------------------------------------------------------------------------
  // Tables and weights
  // --------------------------------------------------------------------------
  logic [EntryWidth-1:0] reader_entry;
  logic [  PosWidth-1:0] reader_position;
  logic                  reader_here;
  logic                  reader_valid;
  logic [  NumEntry-1:0] set_free;
  logic [  NumEntry-1:0] set_blocked;
  logic [  JobWidth-1:0] reader_job;
  logic                  reader_skip;
  logic                  reader_ready;
  logic                  reader_take;
  logic [  NumEntry-1:0] reader_open;
  logic                  reader_found;
  logic [EntryWidth-1:0] reader_next;
  logic                  tag_held;
  logic                  table_error_valid;
  logic                  spill_write_error_valid;
  logic [  JobWidth-1:0] spill_write_error_job;
  logic [  NumEntry-1:0] spill_write_pending;
  logic                  spill_read_error_valid;
  logic [  JobWidth-1:0] spill_read_error_job;
  logic                  spill_busy;
  logic [  JobWidth-1:0] table_error_job;
  logic                  tables_busy;

  // Each entry keeps its own read position. A QUEUED slot without
  // last_in_slot may still receive jobs, so the reader leaves it once its
  // queued jobs are read and comes back when another arrives, instead of
  // holding the entries behind it.
  always_comb begin
    for (int e = 0; e < NumEntry; e++) begin
      reader_open[e] = entry_state[e] != ENTRY_FREE && read_position[e] != entry_count[e] &&
                       (entry_owns[e] || entry_state[e] == ENTRY_LOST);
      read_done[e] = entry_state[e] != ENTRY_FREE && !entry_read[e] &&
                     read_position[e] == entry_count[e] &&
                     (entry_state[e] != ENTRY_QUEUED || entry_last[e]) &&
                     !(accept_valid && insert_entry == EntryWidth'(e));
    end
    reader_found = 1'b0;
    reader_next  = '0;
    for (int i = NumEntry - 1; i >= 0; i--) begin
      if (reader_open[entry_head+EntryWidth'(i)]) begin
        reader_found = 1'b1;
        reader_next  = entry_head + EntryWidth'(i);
      end
    end
  end

  // Oldest entry with a job to read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reader_entry  <= '0;
      read_position <= '0;
    end else begin
      if (reader_found) reader_entry <= reader_next;
      if (reader_take) read_position[reader_entry] <= reader_position + 1'b1;
      if (accept_valid && accept_new_entry) read_position[entry_tail] <= '0;
    end
  end

  assign reader_position = read_position[reader_entry];
  assign reader_job = entry_list[reader_entry][reader_position[PosWidth-2:0]];
  assign reader_here = reader_open[reader_entry];
  assign reader_valid = reader_here &&
                        !(set_blocked[reader_entry] && !reader_skip &&
                          job_last_pass[reader_job] != 2'd0) &&
                        !(tag_held && !reader_skip);
  assign reader_skip  = !entry_owns[reader_entry] || job_status[reader_job] != ST_OK ||
                        job_empty[reader_job];
  assign reader_take = reader_valid && reader_ready;

  zm_sched_tables #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_tables (
      .clk           (clk),
      .rst_n         (rst_n),
      .offer_valid   (reader_valid),
      .offer_job     (reader_job),
      .offer_buffer  (entry_buffer[reader_entry]),
      .offer_skip    (reader_skip),
      .offer_ready   (reader_ready),
      .rec_write     (accept_valid),
      .rec_write_job (free_job),
      .rec_write_data(accept.rec),
      .job_failed    (job_failed),
      .noise_req     (noise_req),
      .noise_data    (noise_data),
      .chan_req      (chan_req),
      .chan_data     (chan_data),
      .gram_req      (gram_req),
      .gram_rows     (gram_rows),
      .weight_job    (weight_job),
      .error_valid   (table_error_valid),
      .error_job     (table_error_job),
      .busy          (tables_busy)
  );

  // Store completions and weight figures name the job by buffer and tag
  logic   [NumSlotBuf-1:0][(1<<TagWidth)-1:0][JobWidth-1:0] owner_job;
  logic   [  JobWidth-1:0]                                  store_job;
  logic   [  JobWidth-1:0]                                  stats_job;
  stats_t                                                   stats_data;

  always_ff @(posedge clk) begin
    if (reader_take && !reader_skip) begin
      owner_job[entry_buffer[reader_entry]][job_tag[reader_job]] <= reader_job;
    end
  end

  // A job that still awaits feedback figures keeps its buffer and tag in the
  // map after its record has left, so that its late figures cannot reach a
  // later job with the same tag. That job is read once they have arrived.
  always_comb begin
    tag_held = 1'b0;
    for (int j = 0; j < NumJob; j++) begin
      if (job_fb_wait[j] && job_tag[j] == job_tag[reader_job] &&
          entry_buffer[job_entry[j]] == entry_buffer[reader_entry]) begin
        tag_held = 1'b1;
      end
    end
  end

  assign store_job       = owner_job[gram_done.data.buffer][gram_done.data.job_tag];
  assign stats_job       = owner_job[weight_stats.data.buffer][weight_stats.data.tag];
  assign gram_done.ready = rst_n;
  assign delta.ready     = rst_n;

  // --------------------------------------------------------------------------
  // Weight figures of every pass
  // --------------------------------------------------------------------------
  // A feedback record adds its counts to those of the earlier passes one
  // cycle after it arrives, and the first-pass record waits in that cycle
  // because both share the write port of the figures RAM
  typedef struct packed {
    logic [15:0] singular_count;
    logic [15:0] residual_count;
    logic [15:0] fallback_count;
  } counts_t;

  function automatic logic [15:0] saturating_sum(logic [15:0] a, logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[16] ? 16'hffff : sum[15:0];
  endfunction

  logic                         fb_stats_fire;
  logic          [JobWidth-1:0] fb_stats_job;
  logic                         fb_stage_valid;
  logic          [JobWidth-1:0] fb_stage_job;
  weight_stats_t                fb_stage;
  counts_t       [  NumJob-1:0] job_counts;
  counts_t                      fb_sum;
  logic                         first_stats_fire;
  logic                         stats_write;
  logic          [JobWidth-1:0] stats_write_job;

  assign fb_stats_job          = owner_job[fb_weight_stats.data.buffer][fb_weight_stats.data.tag];
  assign fb_weight_stats.ready = rst_n;
  assign fb_stats_fire         = fb_weight_stats.valid && fb_weight_stats.ready;
  assign weight_stats.ready    = rst_n && !fb_stage_valid;
  assign first_stats_fire      = weight_stats.valid && weight_stats.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fb_stage_valid <= 1'b0;
    end else begin
      fb_stage_valid <= fb_stats_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (fb_stats_fire) begin
      fb_stage     <= fb_weight_stats.data;
      fb_stage_job <= fb_stats_job;
    end
  end

  assign fb_sum.singular_count = saturating_sum(
      job_counts[fb_stage_job].singular_count, fb_stage.singular_count
  );
  assign fb_sum.residual_count = saturating_sum(
      job_counts[fb_stage_job].residual_count, fb_stage.residual_count
  );
  assign fb_sum.fallback_count = saturating_sum(
      job_counts[fb_stage_job].fallback_count, fb_stage.fallback_count
  );

  always_ff @(posedge clk) begin
    if (first_stats_fire) begin
      job_counts[stats_job].singular_count <= weight_stats.data.singular_count;
      job_counts[stats_job].residual_count <= weight_stats.data.residual_count;
      job_counts[stats_job].fallback_count <= weight_stats.data.fallback_count;
    end
    if (fb_stage_valid) job_counts[fb_stage_job] <= fb_sum;
  end

  assign stats_write     = first_stats_fire || fb_stage_valid;
  assign stats_write_job = fb_stage_valid ? fb_stage_job : stats_job;

  always_comb begin
    if (fb_stage_valid) begin
      stats_data.singular_count = fb_sum.singular_count;
      stats_data.residual_count = fb_sum.residual_count;
      stats_data.fallback_count = fb_sum.fallback_count;
      stats_data.kappa          = fb_stage.kappa;
      stats_data.gamma          = fb_stage.gamma;
      stats_data.sinr_log2      = fb_stage.sinr_log2;
    end else begin
      stats_data.singular_count = weight_stats.data.singular_count;
      stats_data.residual_count = weight_stats.data.residual_count;
      stats_data.fallback_count = weight_stats.data.fallback_count;
      stats_data.kappa          = weight_stats.data.kappa;
      stats_data.gamma          = weight_stats.data.gamma;
      stats_data.sinr_log2      = weight_stats.data.sinr_log2;
    end
  end

  // --------------------------------------------------------------------------
  // Buffer ownership
  // --------------------------------------------------------------------------
  // An entry that has handed its buffer over still runs its feedback passes
  // in the buffer's slot-store regions, which the region owners guard
  logic [NumSlotBuf-1:0] owned;
  logic [  NumEntry-1:0] entry_holds;
  logic                  owner_found;
  logic [EntryWidth-1:0] owner_entry;
  logic                  free_buffer;

  always_comb begin
    owned = '0;
    for (int e = 0; e < NumEntry; e++) begin
      entry_holds[e] = entry_state[e] != ENTRY_FREE && entry_owns[e] && !entry_handed[e];
      if (entry_holds[e]) owned[entry_buffer[e]] = 1'b1;
    end
    owner_found = 1'b0;
    owner_entry = '0;
    for (int i = NumEntry - 1; i >= 0; i--) begin
      if (entry_state[entry_head + EntryWidth'(i)] == ENTRY_QUEUED &&
          !entry_owns[entry_head + EntryWidth'(i)]) begin
        owner_found = 1'b1;
        owner_entry = entry_head + EntryWidth'(i);
      end
    end
    free_buffer = owned[0];
  end

  // --------------------------------------------------------------------------
  // Slot binding
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    QS_IDLE,
    QS_DECIDE,
    QS_ANSWER
  } query_state_e;

  query_state_e                    query_state;
  logic         [SlotNumWidth-1:0] query_slot;
  logic                            answer_accept;
  logic                            answer_buffer;
  logic         [  EntryWidth-1:0] answer_entry;
  logic                            query_fire;
  logic                            match_found;
  logic         [  EntryWidth-1:0] match_entry;
  logic                            bind_valid;
  logic                            take_slot;
  logic                            drop_stuck;
  logic                            query_newer;
  logic                            consecutive;
  logic                            gap_advance;
  logic                            wait_advance;
  logic                            newest_moves;
  logic         [SlotNumWidth-1:0] newest_age;
  logic         [    NumEntry-1:0] lost_now;
  logic         [    NumEntry-1:0] missing_now;
  logic         [    NumEntry-1:0] corrupt_now;
  logic         [    NumEntry-1:0] all_failed;
  logic         [    NumEntry-1:0] locked;

  assign slot_query.ready = rst_n && query_state == QS_IDLE;
  assign query_fire       = slot_query.valid && slot_query.ready;

  always_comb begin
    match_found = 1'b0;
    match_entry = '0;
    for (int e = 0; e < NumEntry; e++) begin
      if (entry_state[e] == ENTRY_QUEUED && entry_slot[e] == query_slot) begin
        match_found = 1'b1;
        match_entry = EntryWidth'(e);
      end
    end
  end

  // A slot whose entry has no buffer while both buffers belong to entries of
  // newer slots would wait for slots that cannot arrive behind it, so it is
  // dropped
  logic [NumEntry-1:0] older_owner;
  logic                stuck;

  always_comb begin
    for (int e = 0; e < NumEntry; e++) begin
      automatic logic [7:0] age = query_slot - entry_slot[e];
      older_owner[e] = entry_holds[e] && age != 8'd0 && !age[7];
    end
  end

  assign stuck = match_found && !entry_owns[match_entry] && (&owned) && !(|older_owner);

  // Decision
  assign deciding = query_state == QS_DECIDE;
  assign deciding_slot = query_slot;

  // A descriptor of the slot that was taken before the slot start counts as
  // queued, so the decision waits while the intake still holds it. The newest
  // slot stays meanwhile, and the queued slots older than the decided one
  // retire, which frees the room the descriptor may wait for.
  assign take_slot = deciding && !flush_active && !deciding_wait && match_found &&
                     entry_owns[match_entry];
  assign drop_stuck = deciding && !flush_active && !deciding_wait && stuck;

  // A job-less slot start that follows its predecessor by one and is newer
  // than the newest slot advances the newest slot, so a stream that skips
  // every queued slot retires them at its second consecutive start
  assign newest_age = newest_slot - query_slot;
  assign query_newer = !newest_valid || newest_age[7];
  assign consecutive = previous_valid && query_slot == previous_slot + 1'b1;
  assign gap_advance = deciding && !deciding_wait && !match_found && consecutive && query_newer;

  // A matched slot becomes the newest slot while it still waits for a
  // buffer. Older queued slots that hold the buffers then retire and free
  // them, where waiting for them would deadlock the stream.
  assign wait_advance  = deciding && !flush_active && !deciding_wait && match_found &&
                         !entry_owns[match_entry] && !stuck && query_newer;
  assign newest_moves = take_slot || gap_advance || wait_advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_state    <= QS_IDLE;
      newest_valid   <= 1'b0;
      newest_slot    <= '0;
      previous_valid <= 1'b0;
      previous_slot  <= '0;
    end else begin
      case (query_state)
        QS_IDLE: begin
          if (query_fire) query_state <= QS_DECIDE;
        end
        QS_DECIDE: begin
          if (flush_active ||
              (!deciding_wait && (!match_found || entry_owns[match_entry] || stuck))) begin
            query_state    <= QS_ANSWER;
            previous_valid <= 1'b1;
            previous_slot  <= query_slot;
          end
          if (newest_moves) begin
            newest_valid <= 1'b1;
            newest_slot  <= query_slot;
          end
        end
        QS_ANSWER: begin
          if (slot_answer.ready) query_state <= QS_IDLE;
        end
        default: query_state <= QS_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (query_fire) query_slot <= slot_query.data.slot_num;
    if (query_state == QS_DECIDE) begin
      answer_accept <= take_slot;
      answer_buffer <= entry_buffer[match_entry];
      answer_entry  <= match_entry;
    end
  end

  assign slot_answer.valid       = query_state == QS_ANSWER;
  assign slot_answer.last        = 1'b1;
  assign slot_answer.data.accept = answer_accept;
  assign slot_answer.data.buffer = answer_buffer;
  assign bind_valid              = slot_answer.valid && slot_answer.ready && answer_accept;

  // The entry of a slot start keeps its state from the decision until the
  // answer is taken, so that an abort in those cycles cannot turn it lost
  // while the ingest binds its buffer
  always_comb begin
    for (int e = 0; e < NumEntry; e++) begin
      locked[e] = (query_state == QS_DECIDE && !flush_active && match_found &&
                   match_entry == EntryWidth'(e)) ||
                  (query_state == QS_ANSWER && answer_accept && answer_entry == EntryWidth'(e));
    end
  end

  // --------------------------------------------------------------------------
  // Entry failures
  // --------------------------------------------------------------------------
  logic [NumEntry-1:0][7:0] entry_age;

  always_comb begin
    for (int e = 0; e < NumEntry; e++) begin
      entry_age[e] = query_slot - entry_slot[e];
      missing_now[e] = ((newest_moves || (deciding && !flush_active && deciding_wait)) &&
                        entry_state[e] == ENTRY_QUEUED && !locked[e] &&
                        entry_age[e] != 8'd0 && !entry_age[e][7]) ||
                       (drop_stuck && match_entry == EntryWidth'(e));
      corrupt_now[e] = slot_event_valid && slot_event.kind == SLOT_CORRUPT &&
                       entry_state[e] == ENTRY_BOUND && entry_buffer[e] == slot_event.buffer &&
                       entry_slot[e] == slot_event.slot_num;
      all_failed[e] = 1'b1;
      for (int j = 0; j < NumJob; j++) begin
        if (job_valid[j] && job_entry[j] == EntryWidth'(e) && job_status[j] == ST_OK) begin
          all_failed[e] = 1'b0;
        end
      end
      lost_now[e] = missing_now[e] ||
                    (entry_state[e] == ENTRY_QUEUED && !locked[e] &&
                     !(accept_valid && insert_entry == EntryWidth'(e)) &&
                     (all_failed[e] || flush_active));
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  logic                           queue_valid;
  logic         [ EntryWidth-1:0] queue_entry;
  logic         [ EntryWidth-1:0] fb_entry;
  logic                           fb_take;
  logic                           fb_ready;
  logic         [            1:0] fb_pass;
  logic                           fb_begin;
  logic                           fb_pass_end;
  logic                           fb_run_end;
  logic                           fb_deltas_ready;
  logic                           fb_more;
  logic                           fb_announce_valid;
  logic         [   JobWidth-1:0] fb_announce_job;
  logic                           soft_take_valid;
  logic         [   JobWidth-1:0] soft_take_job;
  logic         [SymbolWidth-1:0] soft_take_symbol;
  logic                           fb_soft_expected;
  logic         [ EntryWidth-1:0] fb_soft_entry;
  logic         [   JobWidth-1:0] fb_soft_job;
  logic         [   NumEntry-1:0] fb_soft_pending;
  logic         [SymbolWidth-1:0] fb_soft_symbol;
  logic                           fb_add_valid;
  logic         [RegionWidth-1:0] fb_add_region;
  logic                           fb_done_valid;
  logic         [RegionWidth-1:0] fb_done_region;
  logic                           fb_soft_valid;
  logic         [RegionWidth-1:0] fb_soft_region;
  logic                           fb_sequenced_valid;
  logic         [RegionWidth-1:0] fb_sequenced_region;
  logic                           fb_busy;
  logic                           scale_read_valid;
  logic         [   JobWidth-1:0] scale_read_job;
  logic         [ LayerWidth-1:0] scale_read_layer;
  scale_entry_t                   scale_read_data;
  logic         [MaxLayer*16-1:0] fb_announce_delta;
  logic                           soft_fire;
  logic         [   JobWidth-1:0] soft_job;
  logic         [SymbolWidth-1:0] soft_symbol;

  logic                           seq_found;
  logic         [ EntryWidth-1:0] seq_entry;
  logic                           seq_ready;
  logic         [ EntryWidth-1:0] seq_current;
  logic                           seq_done;
  logic                           seq_busy;
  logic         [   NumEntry-1:0] weights_ready;
  logic                           seq_begin;
  logic                           seq_soft_expected;
  logic         [   JobWidth-1:0] seq_soft_job;
  logic         [SymbolWidth-1:0] seq_soft_symbol;
  logic                           seq_push;
  logic         [   NumEntry-1:0] entry_regions;
  logic                           seq_final_sent;
  logic         [ EntryWidth-1:0] seq_final_entry;
  logic                           seq_soft_seen;
  logic         [ EntryWidth-1:0] seq_soft_seen_entry;

  assign seq_begin = seq_found && seq_ready;

  // A lost entry goes ahead of older bound ones, because its erasures never
  // wait while a bound entry may wait a whole slot for its symbols
  logic                  lost_found;
  logic [EntryWidth-1:0] lost_entry;

  always_comb begin
    seq_found  = 1'b0;
    seq_entry  = '0;
    lost_found = 1'b0;
    lost_entry = '0;
    for (int i = NumEntry - 1; i >= 0; i--) begin
      if (entry_state[entry_head + EntryWidth'(i)] == ENTRY_BOUND &&
          !entry_started[entry_head + EntryWidth'(i)]) begin
        seq_found = 1'b1;
        seq_entry = entry_head + EntryWidth'(i);
      end
      if (entry_state[entry_head + EntryWidth'(i)] == ENTRY_LOST &&
          !entry_started[entry_head + EntryWidth'(i)]) begin
        lost_found = 1'b1;
        lost_entry = entry_head + EntryWidth'(i);
      end
    end
    if (lost_found) begin
      seq_found = 1'b1;
      seq_entry = lost_entry;
    end
    for (int e = 0; e < NumEntry; e++) begin
      weights_ready[e] = 1'b1;
      for (int j = 0; j < NumJob; j++) begin
        if (job_valid[j] && job_entry[j] == EntryWidth'(e) && job_status[j] == ST_OK &&
            !job_empty[j] && !(job_has_store[j] && job_has_stats[j])) begin
          weights_ready[e] = 1'b0;
        end
      end
    end
  end

  zm_sched_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_valid        (seq_found),
      .entry_index        (seq_entry),
      .entry_bound        (entry_state[seq_entry] == ENTRY_BOUND),
      .entry_lost         (lost_found),
      .entry_buffer       (entry_buffer[seq_entry]),
      .entry_count        (entry_count[seq_entry]),
      .entry_list         (entry_list[seq_entry]),
      .entry_ready        (seq_ready),
      .current_entry      (seq_current),
      .weights_ready      (weights_ready[seq_current]),
      .corrupt            (entry_corrupt[seq_current] || flush_active),
      .entry_done         (seq_done),
      .rec_write          (accept_valid),
      .rec_write_job      (free_job),
      .rec_write_data     (accept.rec),
      .job_failed         (job_failed),
      .job_final          (job_final),
      .job_store_exp      (job_store_exp),
      .hold_regions       (entry_feedback[seq_current]),
      .mf_req             (mf_req),
      .mf_done            (mf_done),
      .eq_cmd             (eq_cmd),
      .eq_done            (eq_done),
      .soft_valid         (soft_done.valid && soft_done.data.pass == 2'd0),
      .soft_expected      (seq_soft_expected),
      .soft_job           (seq_soft_job),
      .soft_symbol        (seq_soft_symbol),
      .fb_add_valid       (fb_add_valid),
      .fb_add_region      (fb_add_region),
      .fb_done_valid      (fb_done_valid),
      .fb_done_region     (fb_done_region),
      .fb_soft_valid      (fb_soft_valid),
      .fb_soft_region     (fb_soft_region),
      .fb_sequenced_valid (fb_sequenced_valid),
      .fb_sequenced_region(fb_sequenced_region),
      .fb_sequenced_entry (fb_entry),
      .push_valid         (seq_push),
      .final_sent_valid   (seq_final_sent),
      .final_sent_entry   (seq_final_entry),
      .soft_seen_valid    (seq_soft_seen),
      .soft_seen_entry    (seq_soft_seen_entry),
      .bind_valid         (bind_valid),
      .bind_buffer        (answer_buffer),
      .bind_entry         (answer_entry),
      .symbol_done_valid  (symbol_done_valid),
      .symbol_done        (symbol_done),
      .release_valid      (release_valid),
      .release_region     (release_region),
      .entry_regions      (entry_regions),
      .busy               (seq_busy)
  );

  // --------------------------------------------------------------------------
  // Feedback queue and context
  // --------------------------------------------------------------------------
  // Entries join in the order in which their first passes end
  zm_fifo #(
      .WIDTH(EntryWidth),
      .DEPTH(NumEntry)
  ) u_feedback_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq_done && entry_feedback[seq_current]),
      .in_ready (),
      .in_data  (seq_current),
      .out_valid(queue_valid),
      .out_ready(fb_take),
      .out_data (queue_entry),
      .count    ()
  );

  assign fb_take = queue_valid && fb_ready;

  always_ff @(posedge clk) begin
    if (fb_take) fb_entry <= queue_entry;
  end

  // Figures of the fb entry's jobs that take part in the current pass
  always_comb begin
    fb_deltas_ready = 1'b1;
    fb_more         = 1'b0;
    for (int j = 0; j < NumJob; j++) begin
      if (job_valid[j] && job_entry[j] == fb_entry && job_last_pass[j] >= fb_pass &&
          job_status[j] == ST_OK && !job_empty[j] &&
          (job_delta_seen[j] | ~((MaxLayer)'((1 << job_layers[j]) - 1))) != '1) begin
        fb_deltas_ready = 1'b0;
      end
      if (job_valid[j] && job_entry[j] == fb_entry && job_last_pass[j] > fb_pass) fb_more = 1'b1;
    end
  end

  zm_sched_fb u_fb (
      .clk             (clk),
      .rst_n           (rst_n),
      .entry_valid     (queue_valid),
      .entry_index     (queue_entry),
      .entry_buffer    (entry_buffer[queue_entry]),
      .entry_count     (entry_count[queue_entry]),
      .entry_list      (entry_list[queue_entry]),
      .entry_ready     (fb_ready),
      .deltas_ready    (fb_deltas_ready),
      .more_passes     (fb_more),
      .pass            (fb_pass),
      .pass_begin      (fb_begin),
      .pass_end        (fb_pass_end),
      .run_end         (fb_run_end),
      .rec_write_job   (free_job),
      .rec_write       (accept_valid),
      .rec_write_data  (accept.rec),
      .job_failed      (job_failed),
      .job_last_pass   (job_last_pass),
      .job_has_fb_stats(job_has_fb_stats),
      .job_soft_ready  (job_soft_ready),
      .scale_read_valid(scale_read_valid),
      .scale_read_job  (scale_read_job),
      .scale_read_layer(scale_read_layer),
      .scale_read_data (scale_read_data),
      .announce_valid  (fb_announce_valid),
      .announce_job    (fb_announce_job),
      .announce_delta  (fb_announce_delta),
      .soft_take_valid (soft_take_valid),
      .soft_take_job   (soft_take_job),
      .soft_take_symbol(soft_take_symbol),
      .fb_weight_job   (fb_weight_job),
      .fb_cmd          (fb_cmd),
      .fb_done         (fb_done),
      .soft_valid      (soft_done.valid && soft_done.data.pass != 2'd0),
      .soft_expected   (fb_soft_expected),
      .soft_entry      (fb_soft_entry),
      .soft_job        (fb_soft_job),
      .soft_symbol     (fb_soft_symbol),
      .soft_pending    (fb_soft_pending),
      .add_valid       (fb_add_valid),
      .add_region      (fb_add_region),
      .done_valid      (fb_done_valid),
      .done_region     (fb_done_region),
      .soft_done_valid (fb_soft_valid),
      .soft_done_region(fb_soft_region),
      .sequenced_valid (fb_sequenced_valid),
      .sequenced_region(fb_sequenced_region),
      .stats_pending   (|job_fb_wait),
      .feedback_burst  (feedback_burst),
      .busy            (fb_busy)
  );

  // soft_done names its lane by pass, and each lane answers in command order
  assign soft_done.ready = rst_n;
  assign soft_fire       = soft_done.valid && (soft_done.data.pass == 2'd0 ? seq_soft_expected :
                                                                            fb_soft_expected);
  assign soft_job = soft_done.data.pass == 2'd0 ? seq_soft_job : fb_soft_job;
  assign soft_symbol = soft_done.data.pass == 2'd0 ? seq_soft_symbol : fb_soft_symbol;

  // --------------------------------------------------------------------------
  // Delta records
  // --------------------------------------------------------------------------
  // A record counts when it names a running job in its current pass at the
  // job's last symbol
  logic [  JobWidth-1:0] delta_job;
  logic                  delta_take;
  logic                  delta_write;
  logic [  JobWidth-1:0] delta_write_job;
  logic [LayerWidth-1:0] delta_write_layer;

  assign delta_take = delta.valid && delta.ready && job_valid[delta_job] &&
                      !job_recorded[delta_job] && job_tag[delta_job] == delta.data.tag &&
                      job_pass[delta_job] == delta.data.pass &&
                      job_last_symbol[delta_job] == delta.data.symbol &&
                      LayerCntWidth'(delta.data.layer) < job_layers[delta_job];

  // Delta records owed by each live job, num_layers for every non-final
  // command sent. The job's record waits until it owes none, because a
  // failed job's erasure blocks of a later pass can leave lane 1 before its
  // earlier records leave lane 0, and a later job with the freed tag would
  // take them.
  logic [NumJob-1:0][BlockWidth-1:0] job_delta_owed;
  logic [NumJob-1:0]                 job_owes_delta;
  logic [NumJob-1:0]                 job_live;
  logic                              delta_owed_found;
  logic                              eq_owes;
  logic                              fb_owes;

  assign eq_owes = eq_cmd.valid && eq_cmd.ready && !eq_cmd.data.final_pass;
  assign fb_owes = fb_cmd.valid && fb_cmd.ready && !fb_cmd.data.final_pass;

  always_comb begin
    delta_owed_found = 1'b0;
    for (int j = 0; j < NumJob; j++) begin
      job_live[j]       = job_valid[j] && !job_recorded[j];
      job_owes_delta[j] = job_delta_owed[j] != '0;
      if (job_live[j] && job_owes_delta[j] && job_tag[j] == delta.data.tag) begin
        delta_owed_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_delta_owed <= '0;
    end else begin
      for (int j = 0; j < NumJob; j++) begin
        job_delta_owed[j] <= job_delta_owed[j] +
            (eq_owes && job_live[j] && job_tag[j] == eq_cmd.data.tag ?
             BlockWidth'(eq_cmd.data.num_layers) : '0) +
            (fb_owes && job_live[j] && job_tag[j] == fb_cmd.data.tag ?
             BlockWidth'(fb_cmd.data.num_layers) : '0) -
            BlockWidth'(delta.valid && delta.ready && job_live[j] && job_owes_delta[j] &&
                        job_tag[j] == delta.data.tag);
      end
    end
  end

  zm_sched_delta u_delta (
      .clk        (clk),
      .rst_n      (rst_n),
      .take_valid (delta_take),
      .take_job   (delta_job),
      .take_layer (delta.data.layer),
      .take_delta (delta.data.delta),
      .write_valid(delta_write),
      .write_job  (delta_write_job),
      .write_layer(delta_write_layer),
      .read_valid (scale_read_valid),
      .read_job   (scale_read_job),
      .read_layer (scale_read_layer),
      .read_data  (scale_read_data)
  );

  // --------------------------------------------------------------------------
  // Spill and reload
  // --------------------------------------------------------------------------
  logic                spill_job_keep;
  logic [JobWidth-1:0] spill_job;

  assign spill_job = owner_job[gram_spill.data.tag.buffer][gram_spill.data.tag.job_tag];
  assign spill_job_keep = job_valid[spill_job] && job_last_pass[spill_job] != 2'd0 &&
                          !job_failed[spill_job];

  zm_sched_spill #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_spill (
      .clk              (clk),
      .rst_n            (rst_n),
      .spill_base       (spill_base),
      .set_take_valid   (reader_take && !reader_skip && job_last_pass[reader_job] != 2'd0),
      .set_take_entry   (reader_entry),
      .set_free         (set_free),
      .set_blocked      (set_blocked),
      .gram_spill       (gram_spill),
      .beat_keep        (spill_job_keep),
      .beat_job         (spill_job),
      .beat_entry       (job_entry[spill_job]),
      .spill_wr_req     (spill_wr_req),
      .spill_wr_data    (spill_wr_data),
      .spill_wr_rsp     (spill_wr_rsp),
      .write_error_valid(spill_write_error_valid),
      .write_error_job  (spill_write_error_job),
      .write_pending    (spill_write_pending),
      .reload_valid     (fb_announce_valid),
      .reload_job       (fb_announce_job),
      .reload_entry     (fb_entry),
      .reload_rec       (fb_weight_job.data),
      .spill_rd_req     (spill_rd_req),
      .spill_rd_data    (spill_rd_data),
      .fb_gram          (fb_gram),
      .read_error_valid (spill_read_error_valid),
      .read_error_job   (spill_read_error_job),
      .busy             (spill_busy)
  );

  // --------------------------------------------------------------------------
  // LLR stream and records
  // --------------------------------------------------------------------------
  logic                block_valid;
  logic [JobWidth-1:0] block_job;
  logic                done_found;
  logic [JobWidth-1:0] done_job;
  logic                done_ready;
  logic                done_take;
  logic                record_sent;
  logic                out_busy;

  always_comb begin
    for (int j = 0; j < NumJob; j++) begin
      job_failed[j] = job_status[j] != ST_OK;
      job_error[j]  = job_status[j] == ST_SLOT_MISSING || job_status[j] == ST_INPUT_ERROR ||
                      job_status[j] == ST_AXI_ERROR;
    end
    done_found = 1'b0;
    done_job   = '0;
    for (int j = NumJob - 1; j >= 0; j--) begin
      if (job_valid[j] && !job_recorded[j] && job_final_done[j] &&
          job_sent[j] == job_expected[j] && !job_owes_delta[j]) begin
        done_found = 1'b1;
        done_job   = JobWidth'(j);
      end
    end
  end

  assign done_take = done_found && done_ready;

  zm_sched_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .llr_in(llr_in),
      .llr_out(llr_out),
      // A job aborted before its first command still sends erasures later
      .map_valid(accept_valid),
      .map_tag(accept.rec.tag),
      .map_job(free_job),
      .lookup_tag(delta.data.tag),
      .lookup_job(delta_job),
      .job_error(job_error),
      .block_valid(block_valid),
      .block_job(block_job),
      .reject_valid(reject_valid),
      .reject_ready(reject_ready),
      .reject(reject),
      .done_valid(done_found),
      .done_job(done_job),
      .done_tag(job_tag[done_job]),
      .done_slot(job_slot[done_job]),
      .done_status(job_status[done_job]),
      .done_passes   (job_empty[done_job] ? '0 :
                      job_status[done_job] == ST_OK ? job_passes[done_job] :
                      job_passes_done[done_job]),
      .done_has_stats(job_has_stats[done_job]),
      .done_has_delta(job_has_delta[done_job]),
      .done_layers(job_layers[done_job]),
      .done_ready(done_ready),
      .stats_write(stats_write),
      .stats_job(stats_write_job),
      .stats_data(stats_data),
      .delta_write(fb_announce_valid),
      .delta_job(fb_announce_job),
      .delta_data(fb_announce_delta),
      .cpl(cpl),
      .cpl_room(cpl_room),
      .record_sent(record_sent),
      .busy(out_busy)
  );

  // --------------------------------------------------------------------------
  // Job table update
  // --------------------------------------------------------------------------
  // A job keeps the first failure it reaches. A job whose blocks have all
  // left has reached its status and only waits for the record writer, so an
  // abort passes it by.
  logic    [  NumJob-1:0] inserting;
  status_e [  NumJob-1:0] status_next;
  logic    [NumEntry-1:0] entry_named;
  logic    [  NumJob-1:0] job_named;

  // A failed job can end while a soft_done or spill write response of its
  // own commands is still to come. Its index stays taken until its entry
  // has none left, so that no later job takes those answers as its own.
  always_comb begin
    for (int e = 0; e < NumEntry; e++) begin
      entry_named[e] = entry_commands[e] != '0 || fb_soft_pending[e] || spill_write_pending[e];
    end
    for (int j = 0; j < NumJob; j++) job_named[j] = job_failed[j] && entry_named[job_entry[j]];
  end

  always_comb begin
    for (int j = 0; j < NumJob; j++) begin
      logic [EntryWidth-1:0] entry;
      logic [  TagWidth-1:0] tag;
      logic                  live;
      logic                  finished;
      inserting[j] = accept_valid && free_job == JobWidth'(j);
      entry = inserting[j] ? insert_entry : job_entry[j];
      tag = inserting[j] ? accept.rec.tag : job_tag[j];
      live = (job_valid[j] || inserting[j]) && !job_recorded[j];
      finished       = !inserting[j] && job_sent[j] == job_expected[j] &&
                       (job_expected[j] != '0 || job_final_done[j]);
      status_next[j] = !inserting[j] ? job_status[j] :
                       flush_active || accept_aborted ? ST_ABORTED : ST_OK;
      if (live && status_next[j] == ST_OK) begin
        if (missing_now[entry]) status_next[j] = ST_SLOT_MISSING;
        else if (corrupt_now[entry]) status_next[j] = ST_INPUT_ERROR;
        else if ((table_error_valid && table_error_job == JobWidth'(j)) ||
                 (spill_write_error_valid && spill_write_error_job == JobWidth'(j)) ||
                 (spill_read_error_valid && spill_read_error_job == JobWidth'(j))) begin
          status_next[j] = ST_AXI_ERROR;
        end else if ((abort_all || flush_rise || (abort_tag_valid && abort_tag == tag)) &&
                     !finished) begin
          status_next[j] = ST_ABORTED;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid      <= '0;
      job_passed     <= '0;
      job_table_busy <= '0;
      job_has_store  <= '0;
      job_has_stats  <= '0;
      job_recorded   <= '0;
      job_sent       <= '0;
      job_final_done <= '0;
      job_fb_wait    <= '0;
      for (int j = 0; j < NumJob; j++) job_status[j] <= ST_OK;
    end else begin
      for (int j = 0; j < NumJob; j++) begin
        job_status[j] <= status_next[j];

        if (inserting[j]) begin
          job_valid[j]      <= 1'b1;
          job_passed[j]     <= 1'b0;
          job_table_busy[j] <= 1'b0;
          job_has_store[j]  <= 1'b0;
          job_has_stats[j]  <= 1'b0;
          job_recorded[j]   <= 1'b0;
          job_sent[j]       <= '0;
          job_final_done[j] <= 1'b0;
          job_fb_wait[j]    <= 1'b0;
        end else begin
          if (reader_take && reader_job == JobWidth'(j)) begin
            job_passed[j]     <= 1'b1;
            job_table_busy[j] <= !reader_skip;
          end
          if (gram_done.valid && store_job == JobWidth'(j)) job_has_store[j] <= 1'b1;
          if (first_stats_fire && stats_job == JobWidth'(j)) begin
            job_has_stats[j]  <= 1'b1;
            job_table_busy[j] <= 1'b0;
          end
          if (block_valid && block_job == JobWidth'(j)) job_sent[j] <= job_sent[j] + 1'b1;
          if (done_take && done_job == JobWidth'(j)) job_recorded[j] <= 1'b1;
          if (job_valid[j] && job_recorded[j] && job_passed[j] && !job_table_busy[j] &&
              !job_fb_wait[j] && !job_named[j]) begin
            job_valid[j] <= 1'b0;
          end
          if ((seq_done && job_entry[j] == seq_current && job_last_pass[j] == 2'd0) ||
              (fb_pass_end && job_entry[j] == fb_entry && job_last_pass[j] == fb_pass)) begin
            job_final_done[j] <= 1'b1;
          end
          if (fb_announce_valid && fb_announce_job == JobWidth'(j)) job_fb_wait[j] <= 1'b1;
          if (fb_stats_fire && fb_stats_job == JobWidth'(j)) job_fb_wait[j] <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pass state of each job
  // --------------------------------------------------------------------------
  // A job that has failed when one of its passes begins takes that pass as
  // its final pass. A job without a masked symbol sends no block and gets
  // no Delta record, so its first pass is its final pass.
  function automatic logic [SymbolWidth-1:0] last_symbol(logic [NumSymbol-1:0] mask);
    last_symbol = '0;
    for (int s = 0; s < NumSymbol; s++) begin
      if (mask[s]) last_symbol = SymbolWidth'(s);
    end
  endfunction

  logic accept_blockless;

  assign accept_blockless = accept.rec.empty || accept.rec.symbol_mask == '0;

  always_comb begin
    for (int j = 0; j < NumJob; j++) job_final[j] = job_last_pass[j] == 2'd0;
    for (int e = 0; e < NumEntry; e++) begin
      entry_feedback[e] = 1'b0;
      for (int j = 0; j < NumJob; j++) begin
        if (job_valid[j] && job_entry[j] == EntryWidth'(e) && job_last_pass[j] != 2'd0) begin
          entry_feedback[e] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NumJob; j++) begin
      if (inserting[j]) begin
        job_passes[j]       <= accept.rec.passes;
        job_last_pass[j]    <= accept_blockless ? 2'd0 : 2'(accept.rec.passes - 1'b1);
        job_pass[j]         <= 2'd0;
        job_passes_done[j]  <= '0;
        job_last_symbol[j]  <= last_symbol(accept.rec.symbol_mask);
        job_delta_seen[j]   <= '0;
        job_has_fb_stats[j] <= 1'b0;
        job_soft_ready[j]   <= '0;
        job_has_delta[j]    <= 1'b0;
      end else begin
        if (seq_begin && job_entry[j] == seq_entry && job_failed[j]) job_last_pass[j] <= 2'd0;
        if (fb_begin && job_entry[j] == fb_entry && job_last_pass[j] >= fb_pass) begin
          job_pass[j]       <= fb_pass;
          job_delta_seen[j] <= '0;
          if (job_failed[j]) job_last_pass[j] <= fb_pass;
        end
        if (delta_write && delta_write_job == JobWidth'(j)) begin
          job_delta_seen[j][delta_write_layer] <= 1'b1;
        end
        if ((seq_done && job_entry[j] == seq_current && job_last_pass[j] != 2'd0 &&
             !job_failed[j]) ||
            (fb_pass_end && job_entry[j] == fb_entry && job_last_pass[j] > fb_pass &&
             !job_failed[j])) begin
          job_passes_done[j] <= job_passes_done[j] + 1'b1;
        end
        if (fb_announce_valid && fb_announce_job == JobWidth'(j)) begin
          job_has_fb_stats[j] <= 1'b0;
          job_has_delta[j]    <= 1'b1;
        end
        if (fb_stats_fire && fb_stats_job == JobWidth'(j)) job_has_fb_stats[j] <= 1'b1;
        if (soft_fire && soft_job == JobWidth'(j)) job_soft_ready[j][soft_symbol] <= 1'b1;
        if (soft_take_valid && soft_take_job == JobWidth'(j)) begin
          job_soft_ready[j][soft_take_symbol] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NumJob; j++) begin
      if (accept_valid && free_job == JobWidth'(j)) begin
        job_entry[j]     <= insert_entry;
        job_tag[j]       <= accept.rec.tag;
        job_slot[j]      <= accept.rec.slot_num;
        job_prb_first[j] <= accept.rec.prb_start;
        job_prb_last[j]  <= accept.prb_last;
        job_empty[j]     <= accept.rec.empty;
        job_layers[j]    <= accept.rec.num_layers;
        job_expected[j]  <= accept.blocks;
      end
      if (gram_done.valid && store_job == JobWidth'(j)) begin
        job_store_exp[j] <= gram_done.data.chan_store_exp;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Buffer hand-over
  // --------------------------------------------------------------------------
  // First-pass commands of each entry that have not ended
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_commands <= '0;
    end else begin
      for (int e = 0; e < NumEntry; e++) begin
        entry_commands[e] <= entry_commands[e] +
            6'(seq_push && seq_current == EntryWidth'(e)) -
            6'(seq_final_sent && seq_final_entry == EntryWidth'(e)) -
            6'(seq_soft_seen && seq_soft_seen_entry == EntryWidth'(e));
      end
    end
  end

  // A bound entry hands its buffer's tables on once its first pass is over,
  // its final first-pass blocks have left and its table work has ended
  logic [NumEntry-1:0] hand_over;
  logic [  NumJob-1:0] job_holds_buffer;

  always_comb begin
    for (int j = 0; j < NumJob; j++) begin
      job_holds_buffer[j] = job_table_busy[j] ||
                            (job_last_pass[j] == 2'd0 && job_sent[j] != job_expected[j]);
    end
    for (int e = 0; e < NumEntry; e++) begin
      hand_over[e] = entry_state[e] == ENTRY_BOUND && entry_owns[e] && !entry_handed[e] &&
                     entry_first_done[e] && entry_read[e] && entry_commands[e] == '0 &&
                     !(|(entry_jobs(EntryWidth'(e)) & job_holds_buffer));
    end
  end

  // --------------------------------------------------------------------------
  // Entry table update
  // --------------------------------------------------------------------------
  // An entry retires as soon as its own work is done, so a slot that ends
  // early frees its buffer for an older slot still waiting behind a newer one
  logic [NumEntry-1:0] retire;
  logic [EntryWidth:0] retire_count;
  logic                head_skip;

  function automatic logic [NumJob-1:0] entry_jobs(logic [EntryWidth-1:0] entry);
    for (int j = 0; j < NumJob; j++) entry_jobs[j] = job_valid[j] && job_entry[j] == entry;
  endfunction

  always_comb begin
    retire_count = '0;
    for (int e = 0; e < NumEntry; e++) begin
      retire[e] = entry_state[e] != ENTRY_FREE && entry_sequenced[e] && entry_read[e] &&
                  !(|entry_jobs(EntryWidth'(e))) && !entry_regions[e];
      retire_count += (EntryWidth + 1)'(retire[e]);
    end
  end

  // An entry frees its spill set once it has no feedback pass left
  always_comb begin
    for (int e = 0; e < NumEntry; e++) begin
      set_free[e] = retire[e] || lost_now[e] || (fb_run_end && fb_entry == EntryWidth'(e)) ||
                    (seq_done && seq_current == EntryWidth'(e) && !entry_feedback[e]);
    end
  end

  assign head_skip = entry_state[entry_head] == ENTRY_FREE && entry_used != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NumEntry; e++) entry_state[e] <= ENTRY_FREE;
      entry_owns      <= '0;
      entry_handed    <= '0;
      entry_first_done <= '0;
      entry_started   <= '0;
      entry_sequenced <= '0;
      entry_corrupt   <= '0;
      entry_read      <= '0;
      entry_last      <= '0;
      entry_count     <= '0;
      entry_head      <= '0;
      entry_tail      <= '0;
      entry_used      <= '0;
    end else begin
      for (int e = 0; e < NumEntry; e++) begin
        if (lost_now[e]) entry_state[e] <= ENTRY_LOST;
        if (corrupt_now[e]) entry_corrupt[e] <= 1'b1;
      end

      if (accept_valid) begin
        entry_count[insert_entry] <= entry_count[insert_entry] + 1'b1;
        entry_read[insert_entry]  <= 1'b0;
        if (accept.last_in_slot) entry_last[insert_entry] <= 1'b1;
        if (accept_new_entry) begin
          entry_state[entry_tail]     <= ENTRY_QUEUED;
          entry_owns[entry_tail]      <= 1'b0;
          entry_handed[entry_tail]    <= 1'b0;
          entry_first_done[entry_tail] <= 1'b0;
          entry_started[entry_tail]   <= 1'b0;
          entry_sequenced[entry_tail] <= 1'b0;
          entry_corrupt[entry_tail]   <= 1'b0;
          entry_read[entry_tail]      <= 1'b0;
          entry_last[entry_tail]      <= accept.last_in_slot;
          entry_count[entry_tail]     <= PosWidth'(1);
          entry_tail                  <= entry_tail + 1'b1;
        end
      end

      if (owner_found && !(&owned)) begin
        entry_owns[owner_entry] <= 1'b1;
      end
      if (bind_valid) entry_state[answer_entry] <= ENTRY_BOUND;
      if (seq_found && seq_ready) entry_started[seq_entry] <= 1'b1;
      if (seq_done) entry_first_done[seq_current] <= 1'b1;
      for (int e = 0; e < NumEntry; e++) begin
        if (hand_over[e]) entry_handed[e] <= 1'b1;
      end
      if (seq_done && !entry_feedback[seq_current]) entry_sequenced[seq_current] <= 1'b1;
      if (fb_run_end) entry_sequenced[fb_entry] <= 1'b1;
      for (int e = 0; e < NumEntry; e++) begin
        if (read_done[e]) entry_read[e] <= 1'b1;
      end

      for (int e = 0; e < NumEntry; e++) begin
        if (retire[e]) entry_state[e] <= ENTRY_FREE;
      end
      if (head_skip) entry_head <= entry_head + 1'b1;
      entry_used <= entry_used + (EntryWidth + 1)'(accept_valid && accept_new_entry) - retire_count;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_valid) begin
      entry_list[insert_entry][insert_position] <= free_job;
      if (accept.last_in_slot) entry_last_job[insert_entry] <= free_job;
      if (accept_new_entry) entry_slot[entry_tail] <= accept.rec.slot_num;
    end
    if (owner_found && !(&owned)) entry_buffer[owner_entry] <= free_buffer;
  end

  // --------------------------------------------------------------------------
  // Flush
  // --------------------------------------------------------------------------
  assign flush_rise = flush_req && !flush_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_seen   <= 1'b0;
      flush_active <= 1'b0;
      flush_done   <= 1'b0;
    end else begin
      flush_seen <= flush_req;
      flush_done <= 1'b0;
      if (flush_rise) flush_active <= 1'b1;
      else if (flush_active && sched_idle && !flush_done) begin
        flush_active <= 1'b0;
        flush_done   <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Events and counters
  // --------------------------------------------------------------------------
  logic [          31:0]       cycle_count;
  logic [NumSlotBuf-1:0][31:0] slot_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count       <= '0;
      ev_slot_drop      <= 1'b0;
      ev_input_err      <= 1'b0;
      ev_ul_job_done    <= 1'b0;
      ev_in_stall       <= 1'b0;
      slot_cycles_valid <= 1'b0;
    end else begin
      cycle_count       <= cycle_count + 1'b1;
      ev_slot_drop      <= slot_event_valid && slot_event.kind == SLOT_DROPPED;
      ev_input_err      <= slot_event_valid && slot_event.kind == SLOT_CORRUPT;
      ev_ul_job_done    <= record_sent;
      ev_in_stall       <= ul_valid && !ul_ready;
      slot_cycles_valid <= symbol_done_valid && symbol_done.symbol == SymbolWidth'(NumSymbol - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (slot_event_valid && slot_event.kind == SLOT_ACCEPTED) begin
      slot_start[slot_event.buffer] <= cycle_count;
    end
    if (symbol_done_valid) slot_cycles <= cycle_count - slot_start[symbol_done.buffer];
  end

  assign sched_idle = !(|job_valid) && !intake_busy && !out_busy && !tables_busy && !seq_busy &&
                      !fb_busy && !spill_busy;

  logic unused_inputs;
  assign unused_inputs = ^{enable, seq_busy, gram_done.last, weight_stats.last,
                           weight_stats.data.pass, weight_stats.data.buffer, delta.data.delta, delta.last, slot_query.last,
                           newest_age[6:0], fb_stage.tag, fb_stage.buffer, fb_stage.pass,
                           fb_weight_stats.last, soft_done.data.tag, soft_done.data.buffer,
                           soft_done.data.symbol, soft_done.last};

endmodule
