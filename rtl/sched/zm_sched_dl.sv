// ============================================================================
// zm_sched_dl.sv : downlink job queue and completion records
// ============================================================================

module zm_sched_dl
  import zm_pkg::*;
  import zm_dlw_pkg::dlw_job_t;
  import zm_dlw_pkg::dlw_done_t;
  import zm_prec_pkg::prec_event_t;
  import zm_prec_pkg::slot_older;
(
    input logic clk,
    input logic rst_n,

    // Descriptors, weight jobs and their results
    zm_stream_if.sink   dl_desc,
    zm_stream_if.source job_out,
    zm_stream_if.sink   dlw_done,
    zm_stream_if.sink   prec_event,
    input logic         dlw_slot_open,

    // Precoder view
    input  logic                    weight_job_taken,
    input  logic [    TagWidth-1:0] weight_job_tag,
    input  logic                    head_start,
    input  logic [SlotNumWidth-1:0] query_slot,
    output logic                    query_queued,
    input  logic                    slot_seen,

    // Completion records
          zm_stream_if.source cpl,
    input logic               cpl_room,

    // Control
    input  logic                abort_all,
    input  logic                abort_tag_valid,
    input  logic [TagWidth-1:0] abort_tag,
    output logic                abort_out_valid,
    output logic [TagWidth-1:0] abort_out_tag,
    input  logic                flush_req,
    input  logic                ul_flush_done,
    output logic                flush_done,
    output logic                dl_idle,
    output logic                ev_dl_job_done
);

  localparam int unsigned NumDlJob = 2 * MaxJobPerSlot;
  localparam int unsigned DlJobWidth = $clog2(NumDlJob);
  localparam int unsigned CountWidth = $clog2(MaxJobPerSlot + 1);
  localparam int unsigned QueueWidth = $bits(dlw_job_t) + DlJobWidth;

  // --------------------------------------------------------------------------
  // Job table
  // --------------------------------------------------------------------------
  logic    [NumDlJob-1:0]                   entry_valid;
  logic    [NumDlJob-1:0][    TagWidth-1:0] entry_tag;
  logic    [NumDlJob-1:0][SlotNumWidth-1:0] entry_slot;
  logic    [NumDlJob-1:0][    PrbWidth-1:0] entry_prb_first;
  logic    [NumDlJob-1:0][      PrbWidth:0] entry_prb_last;
  logic    [NumDlJob-1:0]                   entry_sent;
  logic    [NumDlJob-1:0]                   entry_dropped;
  logic    [NumDlJob-1:0]                   entry_loaded;
  logic    [NumDlJob-1:0]                   entry_done;
  logic    [NumDlJob-1:0]                   entry_event;
  logic    [NumDlJob-1:0]                   entry_aborted;
  logic    [NumDlJob-1:0]                   entry_error;
  logic    [NumDlJob-1:0]                   entry_recorded;
  logic    [NumDlJob-1:0]                   entry_abort_owed;
  status_e [NumDlJob-1:0]                   entry_status;
  logic    [NumDlJob-1:0][            15:0] entry_singular;
  logic    [NumDlJob-1:0][            15:0] entry_residual;
  logic    [NumDlJob-1:0][            15:0] entry_fallback;
  logic    [NumDlJob-1:0]                   entry_live;
  logic    [NumDlJob-1:0]                   entry_ended;

  for (genvar e = 0; e < NumDlJob; e++) begin : g_entry_view
    assign entry_live[e]  = entry_valid[e] && !entry_recorded[e];
    assign entry_ended[e] = entry_recorded[e] || entry_error[e] || entry_event[e];
  end

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------
  logic                    start_valid;
  logic [SlotNumWidth-1:0] start_slot;
  logic                    tail_valid;
  logic [SlotNumWidth-1:0] tail_slot;
  logic                    tail_closed;
  logic [  CountWidth-1:0] tail_count;
  logic                    head_closes_tail;
  logic                    start_moves;

  assign head_closes_tail = head_start && tail_valid && (query_slot == tail_slot || slot_older(
      tail_slot, query_slot
  ));
  assign start_moves = slot_seen && (!start_valid || slot_older(start_slot, query_slot));

  // --------------------------------------------------------------------------
  // Intake stage A: descriptor against the table
  // --------------------------------------------------------------------------
  logic                                  a_valid;
  zm_dma_pkg::desc_item_t                a_item;
  dl_desc_t                              a_desc;
  logic                   [  PrbWidth:0] a_prb_last;
  logic                                  a_aborted;
  logic                                  b_valid;
  zm_dma_pkg::desc_item_t                b_item;
  dl_desc_t                              b_desc;
  logic                   [  PrbWidth:0] b_prb_last;
  logic                   [NumDlJob-1:0] b_duplicate;
  logic                   [NumDlJob-1:0] b_overlap;
  logic                                  b_aborted;
  logic                                  b_done;
  logic                                  flush_active;
  logic                                  flush_rise;
  logic                                  flush_seen;
  dl_desc_t                              load_desc;
  logic                                  load_hit;

  assign a_desc = dl_desc_t'(a_item.desc);
  assign b_desc = dl_desc_t'(b_item.desc);
  assign load_desc = dl_desc_t'(dl_desc.data.desc);
  assign a_prb_last = {1'b0, a_desc.prb_start} + {1'b0, a_desc.prb_count} - 1'b1;

  // One descriptor is validated at a time, so the table view of stage B
  // never misses a job accepted behind it
  assign dl_desc.ready = rst_n && !a_valid && !b_valid;
  assign load_hit = abort_all || flush_rise || flush_active ||
                    (abort_tag_valid && abort_tag == load_desc.tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid   <= 1'b0;
      a_aborted <= 1'b0;
    end else if (dl_desc.valid && dl_desc.ready) begin
      a_valid   <= 1'b1;
      a_aborted <= load_hit;
    end else begin
      a_valid   <= 1'b0;
      a_aborted <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dl_desc.valid && dl_desc.ready) a_item <= dl_desc.data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid   <= 1'b0;
      b_aborted <= 1'b0;
    end else if (a_valid) begin
      b_valid <= 1'b1;
      b_aborted <= a_aborted || abort_all || flush_active ||
                   (abort_tag_valid && abort_tag == a_desc.tag);
    end else if (b_done) begin
      b_valid   <= 1'b0;
      b_aborted <= 1'b0;
    end else if (b_valid) begin
      b_aborted <= b_aborted || abort_all || flush_active ||
                   (abort_tag_valid && abort_tag == b_desc.tag);
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_item     <= a_item;
      b_prb_last <= a_prb_last;
      for (int e = 0; e < NumDlJob; e++) begin
        b_duplicate[e] <= entry_tag[e] == a_desc.tag;
        b_overlap[e] <= entry_slot[e] == a_desc.slot_num &&
                        {1'b0, entry_prb_first[e]} <= a_prb_last &&
                        {1'b0, a_desc.prb_start} <= entry_prb_last[e];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Intake stage B: checks and decision
  // --------------------------------------------------------------------------
  logic                     duplicate;
  logic                     overlap;
  logic                     same_tail;
  logic                     second_last;
  logic                     too_many;
  logic                     slot_done;
  status_e                  status;
  logic                     free_found;
  logic    [DlJobWidth-1:0] free_entry;
  logic                     accept;
  logic                     reject;
  logic                     hold_room;
  logic                     reject_room;
  logic                     out_tag_busy;
  logic    [  TagWidth-1:0] out_tag;

  always_comb begin
    free_found = 1'b0;
    free_entry = '0;
    for (int e = NumDlJob - 1; e >= 0; e--) begin
      if (!entry_valid[e]) begin
        free_found = 1'b1;
        free_entry = DlJobWidth'(e);
      end
    end
  end

  assign same_tail = tail_valid && tail_slot == b_desc.slot_num;
  assign duplicate = |(b_duplicate & entry_live) || (out_tag_busy && out_tag == b_desc.tag);
  assign overlap = |(b_overlap & entry_live);
  assign second_last = same_tail && tail_closed;
  assign too_many = same_tail && tail_count == CountWidth'(MaxJobPerSlot);
  assign slot_done = (start_valid && !slot_older(
      start_slot, b_desc.slot_num
  )) || (tail_valid && slot_older(
      b_desc.slot_num, tail_slot
  ));

  always_comb begin
    if (b_item.status != ST_OK) status = b_item.status;
    else if (duplicate) status = ST_REJ_DUPLICATE;
    else if (overlap) status = ST_REJ_OVERLAP;
    else if (second_last) status = ST_REJ_LAST;
    else if (too_many) status = ST_REJ_JOB_COUNT;
    else if (slot_done) status = ST_REJ_SLOT_DONE;
    else status = ST_OK;
  end

  // A slot start or a slot number moving in this cycle changes the checks
  assign accept = b_valid && status == ST_OK && free_found && hold_room &&
                  !head_closes_tail && !start_moves;
  assign reject = b_valid && status != ST_OK && reject_room && !head_closes_tail && !start_moves;
  assign b_done = accept || reject;

  // --------------------------------------------------------------------------
  // Held tail job and queue to zm_dlw
  // --------------------------------------------------------------------------
  // The last job of a slot is known only when the slot closes, so the newest
  // job waits here until a later job, its own flag or its slot start. An
  // aborted job waits in the same way, because zm_prec must learn of it when
  // its slot has other jobs. Only in a flush does it leave at once.
  logic                      hold_valid;
  logic                      hold_closed;
  dlw_job_t                  hold_job;
  logic     [DlJobWidth-1:0] hold_entry;
  logic                      hold_aborted;
  logic                      hold_push;
  logic                      queue_in_ready;
  logic                      queue_out_valid;
  logic                      queue_out_ready;
  logic     [QueueWidth-1:0] queue_in_data;
  logic     [QueueWidth-1:0] queue_out_data;
  dlw_job_t                  head_job;
  logic     [DlJobWidth-1:0] head_entry;
  logic                      head_drop;
  dlw_job_t                  new_job;

  assign hold_aborted = hold_valid && entry_aborted[hold_entry] && flush_active;
  assign hold_push = hold_valid && queue_in_ready &&
                     (hold_closed || head_closes_tail || accept || hold_aborted);
  assign hold_room = !hold_valid || queue_in_ready;

  dlw_job_t push_job;

  always_comb begin
    push_job = hold_job;
    push_job.last_in_slot = hold_closed || head_closes_tail ||
                            (accept && b_desc.slot_num != hold_job.slot_num);
  end

  assign queue_in_data = {push_job, hold_entry};

  always_comb begin
    new_job.tag             = b_desc.tag;
    new_job.slot_num        = b_desc.slot_num;
    new_job.last_in_slot    = 1'b0;
    new_job.aborted         = 1'b0;
    new_job.inv_mode        = b_desc.inv_mode;
    new_job.neumann_factors = b_desc.neumann_factors;
    new_job.prb_start       = b_desc.prb_start;
    new_job.prb_count       = b_desc.prb_count;
    new_job.num_layers      = b_desc.num_layers;
    new_job.alpha           = '{exp: b_desc.alpha_exp, mant: b_desc.alpha_mant};
    new_job.chan_exp        = b_desc.chan_exp;
    new_job.layer_power     = b_desc.layer_power;
    new_job.chan_addr       = b_desc.chan_addr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid  <= 1'b0;
      hold_closed <= 1'b0;
    end else if (accept) begin
      hold_valid  <= 1'b1;
      hold_closed <= b_desc.last_in_slot;
    end else if (hold_push) begin
      hold_valid  <= 1'b0;
      hold_closed <= 1'b0;
    end else if (head_closes_tail) begin
      hold_closed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      hold_job   <= new_job;
      hold_entry <= free_entry;
    end
  end

  zm_fifo #(
      .WIDTH(QueueWidth),
      .DEPTH(MaxJobPerSlot)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hold_push),
      .in_ready (queue_in_ready),
      .in_data  (queue_in_data),
      .out_valid(queue_out_valid),
      .out_ready(queue_out_ready),
      .out_data (queue_out_data),
      .count    ()
  );

  assign {head_job, head_entry} = queue_out_data;

  // An aborted job that has not been offered to zm_dlw is sent with aborted
  // set, and zm_dlw passes only its job record on, so that zm_prec fails the
  // slot and closes it when the job carries the flag. It is dropped here when
  // it is the whole of its slot in zm_dlw or in a flush. One aborted while it
  // is offered is sent as it is and aborted by tag once it is there.
  logic     offered;
  logic     offered_aborted;
  logic     head_keep;
  logic     send_aborted;
  dlw_job_t out_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offered         <= 1'b0;
      offered_aborted <= 1'b0;
    end else begin
      offered         <= job_out.valid && !job_out.ready;
      offered_aborted <= send_aborted && !job_out.ready;
    end
  end

  // The flag is fixed at the first cycle of an offer, because an offer does not change
  assign head_keep = !flush_req && (!head_job.last_in_slot || dlw_slot_open);
  assign send_aborted = job_out.valid && (offered ? offered_aborted : entry_aborted[head_entry]);
  assign head_drop = queue_out_valid && !offered && entry_aborted[head_entry] && !head_keep;
  assign job_out.valid = queue_out_valid && (offered || !entry_aborted[head_entry] || head_keep);

  always_comb begin
    out_job         = head_job;
    out_job.aborted = send_aborted;
  end

  assign job_out.data = out_job;
  assign job_out.last = head_job.last_in_slot;
  assign queue_out_ready = head_drop || job_out.ready;

  // --------------------------------------------------------------------------
  // Results of zm_dlw and zm_prec
  // --------------------------------------------------------------------------
  logic                  done_found;
  logic [DlJobWidth-1:0] done_entry;
  logic                  event_found;
  logic [DlJobWidth-1:0] event_entry;
  logic                  load_found;
  logic [DlJobWidth-1:0] load_entry;

  zm_sched_dl_match #(
      .NUM_DL_JOB(NumDlJob)
  ) u_match (
      .entry_valid   (entry_valid),
      .entry_sent    (entry_sent),
      .entry_loaded  (entry_loaded),
      .entry_done    (entry_done),
      .entry_event   (entry_event),
      .entry_recorded(entry_recorded),
      .entry_tag     (entry_tag),
      .done_tag      (dlw_done.data.tag),
      .event_tag     (prec_event.data.tag),
      .load_tag      (weight_job_tag),
      .done_found    (done_found),
      .done_entry    (done_entry),
      .event_found   (event_found),
      .event_entry   (event_entry),
      .load_found    (load_found),
      .load_entry    (load_entry)
  );

  assign dlw_done.ready   = rst_n;
  assign prec_event.ready = rst_n;

  // --------------------------------------------------------------------------
  // Reports owed by retired jobs
  // --------------------------------------------------------------------------
  // A recorded job that zm_prec has loaded leaves the table and is counted
  // against its tag until its done record and event arrive. Every counted job
  // is older than a job in the table with the same tag, because the tag is
  // taken again only after the record, so a report goes to the counts first.
  logic done_to_owed;
  logic event_to_owed;
  logic done_owner;
  logic event_owner;
  logic owed_empty;
  logic done_owed_empty;

  assign done_owner  = done_found || done_to_owed;
  assign event_owner = event_found || event_to_owed;

  logic done_take;
  logic event_take;
  logic load_take;

  assign done_take  = dlw_done.valid && done_found && !done_to_owed;
  assign event_take = prec_event.valid && event_found && !event_to_owed;
  assign load_take  = weight_job_taken && load_found;

  logic                  retire;
  logic [DlJobWidth-1:0] retire_entry;
  logic                  retire_room;

  zm_sched_dl_owed #(
      .NUM_DL_JOB(NumDlJob)
  ) u_owed (
      .clk             (clk),
      .rst_n           (rst_n),
      .entry_valid     (entry_valid),
      .entry_recorded  (entry_recorded),
      .entry_loaded    (entry_loaded),
      .entry_done      (entry_done),
      .entry_event     (entry_event),
      .entry_abort_owed(entry_abort_owed),
      .entry_tag       (entry_tag),
      .done_valid      (dlw_done.valid),
      .done_tag        (dlw_done.data.tag),
      .done_take       (done_take),
      .done_entry      (done_entry),
      .done_owed_hit   (done_to_owed),
      .event_valid     (prec_event.valid),
      .event_tag       (prec_event.data.tag),
      .event_take      (event_take),
      .event_entry     (event_entry),
      .event_owed_hit  (event_to_owed),
      .retire          (retire),
      .retire_entry    (retire_entry),
      .retire_room     (retire_room),
      .owed_empty      (owed_empty),
      .done_owed_empty (done_owed_empty)
  );

  // Weights still to come for the slot at the head, or for an older slot. An
  // aborted job counts until it is sent or dropped, because it may fail the slot.
  always_comb begin
    query_queued = 1'b0;
    for (int e = 0; e < NumDlJob; e++) begin
      if (entry_valid[e] && !entry_loaded[e] && !entry_dropped[e] &&
          (entry_slot[e] == query_slot || slot_older(
              entry_slot[e], query_slot
          ))) begin
        query_queued = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Aborts passed on to zm_dlw and zm_prec
  // --------------------------------------------------------------------------
  logic                  owed_found;
  logic [DlJobWidth-1:0] owed_entry;
  logic                  owed_send;

  always_comb begin
    owed_found = 1'b0;
    owed_entry = '0;
    for (int e = NumDlJob - 1; e >= 0; e--) begin
      if (entry_abort_owed[e] && entry_sent[e]) begin
        owed_found = 1'b1;
        owed_entry = DlJobWidth'(e);
      end
    end
  end

  // A register abort goes first, and an owed one waits a cycle
  assign owed_send       = owed_found && !abort_tag_valid;
  assign abort_out_valid = abort_tag_valid || owed_send;
  assign abort_out_tag   = abort_tag_valid ? abort_tag : entry_tag[owed_entry];

  // --------------------------------------------------------------------------
  // Record choice
  // --------------------------------------------------------------------------
  logic                        reject_valid;
  status_e                     reject_status;
  logic     [    TagWidth-1:0] reject_tag;
  logic     [SlotNumWidth-1:0] reject_slot;
  logic     [    NumDlJob-1:0] record_ready;
  logic                        record_found;
  logic     [  DlJobWidth-1:0] record_entry;
  logic                        out_valid;
  cpl_rec_t                    out_rec;
  logic                        out_load;
  logic                        out_reject;

  for (genvar e = 0; e < NumDlJob; e++) begin : g_ready
    assign record_ready[e] = entry_live[e] && (entry_aborted[e] || (entry_done[e] && entry_event[e]));
  end

  always_comb begin
    record_found = 1'b0;
    record_entry = '0;
    for (int e = NumDlJob - 1; e >= 0; e--) begin
      if (record_ready[e]) begin
        record_found = 1'b1;
        record_entry = DlJobWidth'(e);
      end
    end
  end

  assign reject_room = !reject_valid;
  assign out_load    = !out_valid && cpl_room && (reject_valid || record_found);
  assign out_reject  = reject_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reject_valid <= 1'b0;
    end else if (reject) begin
      reject_valid <= 1'b1;
    end else if (out_load && out_reject) begin
      reject_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (reject) begin
      reject_status <= status;
      reject_tag    <= b_desc.tag;
      reject_slot   <= b_desc.slot_num;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_load) begin
      out_valid <= 1'b1;
    end else if (cpl.valid && cpl.ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_rec           <= '0;
      out_rec.desc_type <= DESC_DL_CPL;
      if (out_reject) begin
        out_rec.tag      <= reject_tag;
        out_rec.slot_num <= reject_slot;
        out_rec.status   <= reject_status;
      end else begin
        out_rec.tag            <= entry_tag[record_entry];
        out_rec.slot_num       <= entry_slot[record_entry];
        out_rec.status         <= entry_status[record_entry];
        out_rec.singular_count <= entry_singular[record_entry];
        out_rec.residual_count <= entry_residual[record_entry];
        out_rec.fallback_count <= entry_fallback[record_entry];
      end
    end
  end

  assign out_tag_busy = out_valid;
  assign out_tag      = out_rec.tag;
  assign cpl.valid    = out_valid;
  assign cpl.data     = out_rec;
  assign cpl.last     = 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) ev_dl_job_done <= 1'b0;
    else ev_dl_job_done <= cpl.valid && cpl.ready;
  end

  // --------------------------------------------------------------------------
  // Entry updates
  // --------------------------------------------------------------------------
  logic abort_every;

  assign abort_every = abort_all || flush_rise;

  for (genvar e = 0; e < NumDlJob; e++) begin : g_entry
    logic new_entry;
    logic abort_hit;
    logic free_now;

    assign new_entry = accept && free_entry == DlJobWidth'(e);
    assign abort_hit = entry_live[e] && !entry_ended[e] &&
                       (abort_every || (abort_tag_valid && abort_tag == entry_tag[e]));
    // A job that zm_prec never loaded, which only a flush leaves, is owed no event
    assign free_now = entry_valid[e] && entry_recorded[e] &&
                      (entry_dropped[e] || (entry_done[e] && (entry_event[e] || !entry_loaded[e])) ||
                       (retire && retire_entry == DlJobWidth'(e)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entry_valid[e]      <= 1'b0;
        entry_sent[e]       <= 1'b0;
        entry_dropped[e]    <= 1'b0;
        entry_loaded[e]     <= 1'b0;
        entry_done[e]       <= 1'b0;
        entry_event[e]      <= 1'b0;
        entry_aborted[e]    <= 1'b0;
        entry_error[e]      <= 1'b0;
        entry_recorded[e]   <= 1'b0;
        entry_abort_owed[e] <= 1'b0;
      end else if (new_entry) begin
        entry_valid[e]      <= 1'b1;
        entry_sent[e]       <= 1'b0;
        entry_dropped[e]    <= 1'b0;
        entry_loaded[e]     <= 1'b0;
        entry_done[e]       <= 1'b0;
        entry_event[e]      <= 1'b0;
        entry_aborted[e]    <= b_aborted;
        entry_error[e]      <= 1'b0;
        entry_recorded[e]   <= 1'b0;
        entry_abort_owed[e] <= 1'b0;
      end else if (free_now) begin
        entry_valid[e] <= 1'b0;
      end else if (entry_valid[e]) begin
        if (job_out.valid && job_out.ready && head_entry == DlJobWidth'(e)) begin
          entry_sent[e] <= 1'b1;
          if (!send_aborted && (entry_aborted[e] || abort_hit)) entry_abort_owed[e] <= 1'b1;
        end
        if (head_drop && head_entry == DlJobWidth'(e)) begin
          entry_dropped[e] <= 1'b1;
        end
        if (load_take && load_entry == DlJobWidth'(e)) begin
          entry_loaded[e] <= 1'b1;
        end
        if (done_take && done_entry == DlJobWidth'(e)) begin
          entry_done[e] <= 1'b1;
          // zm_prec learns of the failure from the weight rows, so no abort is owed
          if (dlw_done.data.error && !entry_ended[e] && !abort_hit) begin
            entry_error[e] <= 1'b1;
          end
        end
        if (event_take && event_entry == DlJobWidth'(e)) begin
          entry_event[e] <= 1'b1;
        end
        if (abort_hit) begin
          entry_aborted[e] <= 1'b1;
          // A register abort reaches zm_dlw and zm_prec on its own
          if (abort_every) entry_abort_owed[e] <= 1'b1;
        end
        if (owed_send && owed_entry == DlJobWidth'(e)) begin
          entry_abort_owed[e] <= 1'b0;
        end
        if (head_drop && head_entry == DlJobWidth'(e)) begin
          entry_abort_owed[e] <= 1'b0;
        end
        if (out_load && !out_reject && record_entry == DlJobWidth'(e)) begin
          entry_recorded[e] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (new_entry) begin
        entry_tag[e]       <= b_desc.tag;
        entry_slot[e]      <= b_desc.slot_num;
        entry_prb_first[e] <= b_desc.prb_start;
        entry_prb_last[e]  <= b_prb_last;
        entry_status[e]    <= b_aborted ? ST_ABORTED : ST_OK;
        entry_singular[e]  <= '0;
        entry_residual[e]  <= '0;
        entry_fallback[e]  <= '0;
      end else begin
        if (done_take && done_entry == DlJobWidth'(e)) begin
          entry_singular[e] <= dlw_done.data.singular_count;
          entry_residual[e] <= dlw_done.data.residual_count;
          entry_fallback[e] <= dlw_done.data.fallback_count;
        end
        // The first status reached is kept
        if (abort_hit) begin
          entry_status[e] <= ST_ABORTED;
        end else if (done_take && done_entry == DlJobWidth'(e) && dlw_done.data.error &&
                     !entry_ended[e]) begin
          entry_status[e] <= ST_AXI_ERROR;
        end else if (event_take && event_entry == DlJobWidth'(e) && !entry_ended[e]) begin
          entry_status[e] <= prec_event.data.status;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot state updates
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_valid <= 1'b0;
      start_slot  <= '0;
    end else if (start_moves) begin
      start_valid <= 1'b1;
      start_slot  <= query_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid  <= 1'b0;
      tail_slot   <= '0;
      tail_closed <= 1'b0;
      tail_count  <= '0;
    end else if (flush_rise || flush_active) begin
      tail_valid  <= 1'b0;
      tail_closed <= 1'b0;
      tail_count  <= '0;
    end else if (accept) begin
      tail_valid  <= 1'b1;
      tail_slot   <= b_desc.slot_num;
      tail_closed <= b_desc.last_in_slot;
      tail_count  <= same_tail ? tail_count + 1'b1 : CountWidth'(1);
    end else begin
      if (head_closes_tail) tail_closed <= 1'b1;
      // A started slot is history, and slot_done covers it from then on
      if (start_moves && tail_valid && (query_slot == tail_slot || slot_older(
              tail_slot, query_slot
          ))) begin
        tail_valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flush
  // --------------------------------------------------------------------------
  logic ul_done_seen;
  logic dl_drained;

  assign flush_rise = flush_req && !flush_seen;
  assign dl_drained = !(|entry_valid) && owed_empty && !a_valid && !b_valid &&
                      !reject_valid && !out_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_seen   <= 1'b0;
      flush_active <= 1'b0;
      ul_done_seen <= 1'b0;
      flush_done   <= 1'b0;
    end else begin
      flush_seen <= flush_req;
      flush_done <= 1'b0;
      if (flush_rise) begin
        flush_active <= 1'b1;
        ul_done_seen <= 1'b0;
      end else if (flush_active) begin
        if (ul_flush_done) ul_done_seen <= 1'b1;
        if ((ul_done_seen || ul_flush_done) && dl_drained && !flush_done) begin
          flush_active <= 1'b0;
          flush_done   <= 1'b1;
        end
      end
    end
  end

  // Idle leaves out the aborted jobs that wait only for a slot to close or to
  // start. Such a job is recorded and either sits in the holding register or
  // has its done record, and a retired one owes no done record.
  logic [NumDlJob-1:0] entry_waits;

  for (genvar e = 0; e < NumDlJob; e++) begin : g_waits
    assign entry_waits[e] = entry_recorded[e] &&
        (entry_sent[e] ? entry_done[e] && entry_loaded[e] :
                         hold_valid && hold_entry == DlJobWidth'(e) && !hold_closed &&
                         !hold_aborted);
  end

  assign dl_idle = &(~entry_valid | entry_waits) && done_owed_empty && !a_valid && !b_valid &&
                   !reject_valid && !out_valid && !flush_active;

  logic unused_inputs;
  assign unused_inputs = ^{dl_desc.last, dlw_done.last, dlw_done.data.slot_num, prec_event.last,
                           prec_event.data.slot_num, b_desc.reserved, b_desc.reserved0a,
                           b_desc.reserved0b, b_desc.reserved1, b_desc.reserved1c,
                           b_desc.flags_reserved, b_desc.desc_type, a_desc, load_desc};

endmodule
