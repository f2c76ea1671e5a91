// ============================================================================
// zm_sched_dl_match.sv : downlink job entries matched to their reports
// ============================================================================

module zm_sched_dl_match
  import zm_pkg::*;
#(
    parameter int unsigned NUM_DL_JOB = 64
) (
    // Job table view
    input logic [NUM_DL_JOB-1:0]               entry_valid,
    input logic [NUM_DL_JOB-1:0]               entry_sent,
    input logic [NUM_DL_JOB-1:0]               entry_loaded,
    input logic [NUM_DL_JOB-1:0]               entry_done,
    input logic [NUM_DL_JOB-1:0]               entry_event,
    input logic [NUM_DL_JOB-1:0]               entry_recorded,
    input logic [NUM_DL_JOB-1:0][TagWidth-1:0] entry_tag,

    // Tags of the reports
    input logic [TagWidth-1:0] done_tag,
    input logic [TagWidth-1:0] event_tag,
    input logic [TagWidth-1:0] load_tag,

    output logic                          done_found,
    output logic [$clog2(NUM_DL_JOB)-1:0] done_entry,
    output logic                          event_found,
    output logic [$clog2(NUM_DL_JOB)-1:0] event_entry,
    output logic                          load_found,
    output logic [$clog2(NUM_DL_JOB)-1:0] load_entry
);

  localparam int unsigned EntryWidth = $clog2(NUM_DL_JOB);

  // A job recorded early by an abort still owes its done record and event,
  // and its entry is matched first, because it was sent before any live job
  // with the same tag
  always_comb begin
    done_found  = 1'b0;
    done_entry  = '0;
    event_found = 1'b0;
    event_entry = '0;
    load_found  = 1'b0;
    load_entry  = '0;
    for (int e = NUM_DL_JOB - 1; e >= 0; e--) begin
      if (entry_valid[e] && entry_sent[e] && !entry_done[e] && !entry_recorded[e] &&
          entry_tag[e] == done_tag) begin
        done_found = 1'b1;
        done_entry = EntryWidth'(e);
      end
      if (entry_valid[e] && entry_loaded[e] && !entry_event[e] && !entry_recorded[e] &&
          entry_tag[e] == event_tag) begin
        event_found = 1'b1;
        event_entry = EntryWidth'(e);
      end
      if (entry_valid[e] && entry_sent[e] && !entry_loaded[e] && !entry_recorded[e] &&
          entry_tag[e] == load_tag) begin
        load_found = 1'b1;
        load_entry = EntryWidth'(e);
      end
    end
    for (int e = NUM_DL_JOB - 1; e >= 0; e--) begin
      if (entry_valid[e] && entry_sent[e] && !entry_done[e] && entry_recorded[e] &&
          entry_tag[e] == done_tag) begin
        done_found = 1'b1;
        done_entry = EntryWidth'(e);
      end
      if (entry_valid[e] && entry_loaded[e] && !entry_event[e] && entry_recorded[e] &&
          entry_tag[e] == event_tag) begin
        event_found = 1'b1;
        event_entry = EntryWidth'(e);
      end
      if (entry_valid[e] && entry_sent[e] && !entry_loaded[e] && entry_recorded[e] &&
          entry_tag[e] == load_tag) begin
        load_found = 1'b1;
        load_entry = EntryWidth'(e);
      end
    end
  end

endmodule
