// ============================================================================
// zm_sched_intake.sv : descriptor intake and slot-level checks
// ============================================================================

module zm_sched_intake
  import zm_pkg::*;
  import zm_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink ul_desc,

    // Queue view
    input logic         [      NumJob-1:0]                   job_valid,
    input logic         [      NumJob-1:0]                   job_live,
    input logic         [      NumJob-1:0]                   job_empty,
    input logic         [      NumJob-1:0]                   job_unqueued,
    input logic         [      NumJob-1:0][    TagWidth-1:0] job_tag,
    input logic         [      NumJob-1:0][SlotNumWidth-1:0] job_slot,
    input logic         [      NumJob-1:0][    PrbWidth-1:0] job_prb_first,
    input logic         [      NumJob-1:0][      PrbWidth:0] job_prb_last,
    input entry_state_e [    NumEntry-1:0]                   entry_state,
    input logic         [    NumEntry-1:0][SlotNumWidth-1:0] entry_slot,
    input logic         [    NumEntry-1:0][    PosWidth-1:0] entry_count,
    input logic         [    NumEntry-1:0]                   entry_last,
    input logic         [  EntryWidth-1:0]                   entry_tail,
    input logic                                              job_room,
    input logic                                              newest_valid,
    input logic         [SlotNumWidth-1:0]                   newest_slot,
    input logic                                              binding_valid,
    input logic         [SlotNumWidth-1:0]                   binding_slot,
    input logic                                              abort_all,
    input logic                                              abort_tag_valid,
    input logic         [    TagWidth-1:0]                   abort_tag,

    // Decision
    output logic                     accept_valid,
    input  logic    [  JobWidth-1:0] accept_job,
    output intake_t                  accept,
    output logic                     accept_aborted,
    output logic                     accept_new_entry,
    output logic    [EntryWidth-1:0] accept_entry,
    output logic                     reject_valid,
    input  logic                     reject_ready,
    output reject_t                  reject,
    output logic                     binding_wait,
    output logic                     busy
);

  // --------------------------------------------------------------------------
  // Stage A: descriptor against every queued job
  // --------------------------------------------------------------------------
  logic                                      a_valid;
  zm_dma_pkg::desc_item_t                    a_item;
  ul_desc_t                                  a_desc;
  logic                                      a_empty;
  logic                   [      PrbWidth:0] a_prb_last;
  logic                   [      NumJob-1:0] a_duplicate;
  logic                   [      NumJob-1:0] a_overlap;
  logic                                      a_advance;

  logic                                      b_valid;
  zm_dma_pkg::desc_item_t                    b_item;
  ul_desc_t                                  b_desc;
  logic                                      b_empty;
  logic                   [      PrbWidth:0] b_prb_last;
  logic                   [      NumJob-1:0] b_duplicate;
  logic                   [      NumJob-1:0] b_overlap;
  logic                                      b_done;

  logic                                      bypass_valid;
  logic                   [    JobWidth-1:0] bypass_job;
  logic                   [    TagWidth-1:0] bypass_tag;
  logic                   [SlotNumWidth-1:0] bypass_slot;
  logic                                      bypass_empty;
  logic                   [    PrbWidth-1:0] bypass_prb_first;
  logic                   [      PrbWidth:0] bypass_prb_last;

  assign a_desc     = ul_desc_t'(a_item.desc);
  assign a_empty    = a_desc.desc_type == DESC_UL_EMPTY;
  assign a_prb_last = {1'b0, a_desc.prb_start} + {1'b0, a_desc.prb_count} - 1'b1;

  always_comb begin
    for (int j = 0; j < NumJob; j++) begin
      a_duplicate[j] = job_live[j] && job_tag[j] == a_desc.tag;
      a_overlap[j] = job_valid[j] && !job_empty[j] && !a_empty &&
          job_slot[j] == a_desc.slot_num &&
          {1'b0, job_prb_first[j]} <= a_prb_last &&
          {1'b0, a_desc.prb_start} <= job_prb_last[j];
    end
  end

  assign ul_desc.ready = rst_n && (!a_valid || a_advance);
  assign a_advance     = !b_valid || b_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else if (ul_desc.valid && ul_desc.ready) begin
      a_valid <= 1'b1;
    end else if (a_advance) begin
      a_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ul_desc.valid && ul_desc.ready) a_item <= ul_desc.data;
  end

  // A descriptor held in either intake stage is a job already taken from the
  // ring, so an abort marks it here and it enters the queue as ABORTED
  ul_desc_t load_desc;
  logic     load_hit;
  logic     a_hit;
  logic     b_hit;
  logic     a_aborted;
  logic     b_aborted;

  assign load_desc = ul_desc_t'(ul_desc.data.desc);
  assign load_hit  = abort_all || (abort_tag_valid && abort_tag == load_desc.tag);
  assign a_hit     = abort_all || (abort_tag_valid && abort_tag == a_desc.tag);
  assign b_hit     = abort_all || (abort_tag_valid && abort_tag == b_desc.tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_aborted <= 1'b0;
      b_aborted <= 1'b0;
    end else begin
      if (ul_desc.valid && ul_desc.ready) a_aborted <= load_hit;
      else if (a_valid) a_aborted <= a_aborted || a_hit;
      if (a_advance) b_aborted <= a_valid && (a_aborted || a_hit);
      else if (b_valid) b_aborted <= b_aborted || b_hit;
    end
  end

  // --------------------------------------------------------------------------
  // Stage B registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid      <= 1'b0;
      bypass_valid <= 1'b0;
    end else if (a_advance) begin
      b_valid      <= a_valid;
      bypass_valid <= accept_valid;
    end
  end

  // The job accepted while this descriptor was compared in stage A is not
  // yet in the queue view, so it is compared here
  always_ff @(posedge clk) begin
    if (a_advance) begin
      b_item           <= a_item;
      b_empty          <= a_empty;
      b_prb_last       <= a_prb_last;
      b_duplicate      <= a_duplicate;
      b_overlap        <= a_overlap;
      bypass_job       <= accept_job;
      bypass_tag       <= accept.rec.tag;
      bypass_slot      <= accept.rec.slot_num;
      bypass_empty     <= accept.rec.empty;
      bypass_prb_first <= accept.rec.prb_start;
      bypass_prb_last  <= accept.prb_last;
    end
  end

  // --------------------------------------------------------------------------
  // Descriptors taken before a slot start
  // --------------------------------------------------------------------------
  // A descriptor in either stage when a slot start of its number begins to be
  // decided counts as a queued job of that slot, so the decision waits until
  // it has entered the queue or been rejected
  logic                    binding_seen;
  logic                    binding_first;
  logic                    binding_newer;
  logic [SlotNumWidth-1:0] binding_newest_age;
  logic                    a_before;
  logic                    b_before;
  logic                    a_early;
  logic                    b_early;
  logic                    a_late;
  logic                    b_late;
  logic                    a_counted;
  logic                    b_counted;
  logic                    room_stuck;

  assign binding_first      = binding_valid && !binding_seen;
  assign binding_newest_age = newest_slot - binding_slot;
  assign binding_newer      = !newest_valid || binding_newest_age[SlotNumWidth-1];
  assign a_early            = a_valid && (binding_first || a_before);
  assign b_early            = b_valid && (binding_first || b_before);
  assign a_counted          = binding_valid && binding_newer && a_early && !a_late &&
                              a_desc.slot_num == binding_slot;
  assign b_counted          = binding_valid && binding_newer && b_early && !b_late &&
                              b_desc.slot_num == binding_slot;
  assign binding_wait       = a_counted || b_counted;

  // A counted descriptor that waits for room held only by queued jobs of its
  // own or newer slots would stall the stream for good, so it is given up and
  // rejected as late. The flag is registered to keep the descriptor checks
  // out of the decision path, so the decision waits one cycle longer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      binding_seen <= 1'b0;
      a_before     <= 1'b0;
      b_before     <= 1'b0;
      a_late       <= 1'b0;
      b_late       <= 1'b0;
    end else begin
      binding_seen <= binding_valid;

      if (ul_desc.valid && ul_desc.ready) a_before <= 1'b0;
      else a_before <= a_early;
      if (a_advance) b_before <= a_early;
      else b_before <= b_early;

      if (ul_desc.valid && ul_desc.ready) a_late <= 1'b0;
      else if (a_valid) a_late <= a_late || (room_stuck && a_counted);
      if (a_advance) b_late <= a_valid && (a_late || (room_stuck && a_counted));
      else if (b_valid) b_late <= b_late || (room_stuck && b_counted);
    end
  end

  // --------------------------------------------------------------------------
  // Stage B: checks against the slot entry and decision
  // --------------------------------------------------------------------------
  logic                     entry_found;
  logic    [EntryWidth-1:0] entry_index;
  logic                     same_slot;
  logic                     duplicate;
  logic                     overlap;
  logic                     second_last;
  logic                     too_many;
  logic                     slot_done;
  logic                     age_done;
  logic                     slot_hold;
  logic                     entry_room;
  logic                     room_wait;
  logic    [  NumEntry-1:0] entry_blocks;
  logic                     jobs_block;
  logic    [           7:0] age;
  logic    [           7:0] binding_age;
  status_e                  status;
  logic    [           3:0] active_symbols;

  assign b_desc = ul_desc_t'(b_item.desc);

  // A lost entry takes no further job, so a descriptor of its slot that is
  // still to come opens a new entry
  always_comb begin
    entry_found = 1'b0;
    entry_index = '0;
    for (int e = 0; e < NumEntry; e++) begin
      if ((entry_state[e] == ENTRY_QUEUED || entry_state[e] == ENTRY_BOUND) &&
          entry_slot[e] == b_desc.slot_num) begin
        entry_found = 1'b1;
        entry_index = EntryWidth'(e);
      end
    end
  end

  assign same_slot = bypass_valid && bypass_slot == b_desc.slot_num;
  assign duplicate = |(b_duplicate & job_live) || (bypass_valid && bypass_tag == b_desc.tag);
  assign overlap     = |(b_overlap & job_valid & ~job_unqueued) ||
      (same_slot && !job_unqueued[bypass_job] && !bypass_empty && !b_empty &&
       {1'b0, bypass_prb_first} <= b_prb_last && {1'b0, b_desc.prb_start} <= bypass_prb_last);
  assign second_last = entry_found && entry_last[entry_index];
  assign too_many = entry_found && entry_count[entry_index] == PosWidth'(MaxJobPerSlot);
  assign age = newest_slot - b_desc.slot_num;
  assign age_done = newest_valid && !age[7];
  assign slot_done = age_done || b_late ||
      (entry_found && entry_state[entry_index] != ENTRY_QUEUED);

  // Hold a descriptor taken after the slot start being decided when it is of
  // that slot or an older one, because the decision may move the newest slot
  // past it. A descriptor taken before goes on while the decision waits for a
  // counted one, which keeps the newest slot where it is.
  assign binding_age = binding_slot - b_desc.slot_num;
  assign slot_hold   = binding_valid && !binding_age[7] && !(b_early && (a_counted || b_counted));

  // Room that only queued jobs of the decided slot or newer slots hold
  assign entry_room = entry_state[entry_tail] == ENTRY_FREE;
  assign room_wait  = b_valid && !slot_hold && status == ST_OK &&
                      !(job_room && (entry_found || entry_room));

  always_comb begin
    jobs_block = 1'b1;
    for (int e = 0; e < NumEntry; e++) begin
      automatic logic [7:0] entry_age = binding_slot - entry_slot[e];
      entry_blocks[e] = entry_state[e] == ENTRY_QUEUED &&
                        (entry_age == 8'd0 || entry_age[7]);
      if (entry_state[e] != ENTRY_FREE && !entry_blocks[e]) jobs_block = 1'b0;
    end
  end

  assign room_stuck = binding_valid && room_wait &&
                      ((!job_room && jobs_block) ||
                       (!entry_found && !entry_room && entry_blocks[entry_tail]));

  always_comb begin
    if (b_item.status != ST_OK) status = b_item.status;
    else if (duplicate) status = ST_REJ_DUPLICATE;
    else if (overlap) status = ST_REJ_OVERLAP;
    else if (second_last) status = ST_REJ_LAST;
    else if (too_many) status = ST_REJ_JOB_COUNT;
    else if (slot_done) status = ST_REJ_SLOT_DONE;
    else status = ST_OK;
  end

  always_comb begin
    active_symbols = '0;
    for (int s = 0; s < NumSymbol; s++) active_symbols += 4'(b_desc.symbol_mask[s]);
  end

  assign accept_valid     = b_valid && !slot_hold && status == ST_OK && job_room &&
                            (entry_found || entry_room);
  assign accept_aborted   = b_aborted;
  assign accept_new_entry = !entry_found;
  assign accept_entry     = entry_index;
  assign reject_valid     = b_valid && !slot_hold && status != ST_OK;
  assign b_done           = accept_valid || (reject_valid && reject_ready);
  assign busy             = a_valid || b_valid;

  assign reject.tag       = b_desc.tag;
  assign reject.slot_num  = b_desc.slot_num;
  assign reject.status    = status;

  // --------------------------------------------------------------------------
  // Job record
  // --------------------------------------------------------------------------
  always_comb begin
    accept.rec.empty = b_empty;
    accept.rec.tag = b_desc.tag;
    accept.rec.slot_num = b_desc.slot_num;
    accept.rec.waveform = b_desc.waveform;
    accept.rec.inv_mode = b_desc.inv_mode;
    accept.rec.prb_start = b_desc.prb_start;
    accept.rec.prb_count = b_desc.prb_count;
    accept.rec.num_layers = b_desc.num_layers;
    accept.rec.passes = b_desc.passes;
    accept.rec.granule = b_desc.granule;
    accept.rec.neumann_factors = b_desc.neumann_factors;
    accept.rec.symbol_mask = b_empty ? '0 : b_desc.symbol_mask;
    accept.rec.chan_exp = b_desc.chan_exp;
    accept.rec.modulation = b_desc.modulation;
    accept.rec.chan_addr = b_desc.chan_addr;
    accept.rec.noise_addr = b_desc.noise_addr;
    accept.last_in_slot = b_desc.last_in_slot;
    accept.prb_last = b_prb_last;
    accept.blocks = b_empty ? '0 : BlockWidth'(b_desc.num_layers) * BlockWidth'(active_symbols);
  end

  logic unused_desc;
  assign unused_desc = ^{b_desc.reserved, b_desc.reserved0a, b_desc.reserved0b, b_desc.reserved1,
                         b_desc.reserved1a, b_desc.reserved1b, b_desc.reserved1c, b_desc.reserved2,
                         b_desc.reserved3, b_desc.flags_reserved, b_desc.desc_type, a_desc,
                         load_desc, ul_desc.last, age[6:0], binding_age[6:0],
                         binding_newest_age[SlotNumWidth-2:0]};

endmodule
