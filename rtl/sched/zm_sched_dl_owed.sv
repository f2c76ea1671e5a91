// ============================================================================
// zm_sched_dl_owed.sv : reports owed by retired downlink jobs
// ============================================================================

module zm_sched_dl_owed
  import zm_pkg::*;
#(
    parameter int unsigned NUM_DL_JOB = 64
) (
    input logic clk,
    input logic rst_n,

    // Job table view
    input logic [NUM_DL_JOB-1:0]               entry_valid,
    input logic [NUM_DL_JOB-1:0]               entry_recorded,
    input logic [NUM_DL_JOB-1:0]               entry_loaded,
    input logic [NUM_DL_JOB-1:0]               entry_done,
    input logic [NUM_DL_JOB-1:0]               entry_event,
    input logic [NUM_DL_JOB-1:0]               entry_abort_owed,
    input logic [NUM_DL_JOB-1:0][TagWidth-1:0] entry_tag,

    // Reports of zm_dlw and zm_prec
    input  logic                          done_valid,
    input  logic [          TagWidth-1:0] done_tag,
    input  logic                          done_take,
    input  logic [$clog2(NUM_DL_JOB)-1:0] done_entry,
    output logic                          done_owed_hit,
    input  logic                          event_valid,
    input  logic [          TagWidth-1:0] event_tag,
    input  logic                          event_take,
    input  logic [$clog2(NUM_DL_JOB)-1:0] event_entry,
    output logic                          event_owed_hit,

    // Retirement
    output logic                          retire,
    output logic [$clog2(NUM_DL_JOB)-1:0] retire_entry,
    output logic                          retire_room,
    output logic                          owed_empty,
    output logic                          done_owed_empty
);

  localparam int unsigned EntryWidth = $clog2(NUM_DL_JOB);
  localparam int unsigned NumTag = 2 ** TagWidth;
  localparam int unsigned OwedWidth = 2;
  localparam int unsigned OwedMax = 2 ** OwedWidth - 1;
  localparam int unsigned TotalWidth = $clog2(2 * NumTag * OwedMax + 1);

  // --------------------------------------------------------------------------
  // Retire choice
  // --------------------------------------------------------------------------
  logic [NUM_DL_JOB-1:0] retire_ready;
  logic                  retire_found;
  logic [EntryWidth-1:0] retire_choice;
  logic                  retire_pending;
  logic [  TagWidth-1:0] retire_tag;
  logic                  retire_still;
  logic                  retire_owes_done;
  logic                  retire_owes_event;

  for (genvar e = 0; e < NUM_DL_JOB; e++) begin : g_retire_ready
    assign retire_ready[e] = entry_valid[e] && entry_recorded[e] && entry_loaded[e] &&
                             !(entry_done[e] && entry_event[e]) && !entry_abort_owed[e] &&
                             !(retire_pending && retire_entry == EntryWidth'(e));
  end

  always_comb begin
    retire_found  = 1'b0;
    retire_choice = '0;
    for (int e = NUM_DL_JOB - 1; e >= 0; e--) begin
      if (retire_ready[e]) begin
        retire_found  = 1'b1;
        retire_choice = EntryWidth'(e);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) retire_pending <= 1'b0;
    else retire_pending <= retire_found;
  end

  always_ff @(posedge clk) begin
    retire_entry <= retire_choice;
    retire_tag   <= entry_tag[retire_choice];
  end

  // --------------------------------------------------------------------------
  // Retirement
  // --------------------------------------------------------------------------
  // A report that reaches the chosen entry in the same cycle skips the
  // retirement, which is then chosen again
  assign retire_still = retire_pending && entry_valid[retire_entry] &&
                        entry_recorded[retire_entry] &&
                        !(entry_done[retire_entry] && entry_event[retire_entry]) &&
                        !(done_take && done_entry == retire_entry) &&
                        !(event_take && event_entry == retire_entry);
  assign retire_owes_done = !entry_done[retire_entry];
  assign retire_owes_event = !entry_event[retire_entry];
  assign retire = retire_still && retire_room;

  // --------------------------------------------------------------------------
  // Counts per tag
  // --------------------------------------------------------------------------
  logic [    NumTag-1:0][OwedWidth-1:0] done_owed;
  logic [    NumTag-1:0][OwedWidth-1:0] event_owed;
  logic [TotalWidth-1:0]                owed_total;
  logic [TotalWidth-1:0]                done_total;

  assign done_owed_hit = done_valid && done_owed[done_tag] != '0;
  assign event_owed_hit = event_valid && event_owed[event_tag] != '0;
  assign owed_empty = owed_total == '0;
  assign done_owed_empty = done_total == '0;

  // A tag whose counts are full keeps its job in the table
  assign retire_room = (!retire_owes_done || done_owed[retire_tag] != OwedWidth'(OwedMax)) &&
                       (!retire_owes_event || event_owed[retire_tag] != OwedWidth'(OwedMax));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_owed  <= '0;
      event_owed <= '0;
      owed_total <= '0;
      done_total <= '0;
    end else begin
      for (int t = 0; t < NumTag; t++) begin
        done_owed[t] <= done_owed[t] +
                        OwedWidth'(retire && retire_owes_done && retire_tag == TagWidth'(t)) -
                        OwedWidth'(done_owed_hit && done_tag == TagWidth'(t));
        event_owed[t] <= event_owed[t] +
                         OwedWidth'(retire && retire_owes_event && retire_tag == TagWidth'(t)) -
                         OwedWidth'(event_owed_hit && event_tag == TagWidth'(t));
      end
      owed_total <= owed_total + TotalWidth'(retire && retire_owes_done) +
                    TotalWidth'(retire && retire_owes_event) - TotalWidth'(done_owed_hit) -
                    TotalWidth'(event_owed_hit);
      done_total <= done_total + TotalWidth'(retire && retire_owes_done) -
                    TotalWidth'(done_owed_hit);
    end
  end

endmodule
