// ============================================================================
// zm_sched_regions_checker.sv : region credit and ownership assertions
// ============================================================================

module zm_sched_regions_checker
  import zm_pkg::*;
  import zm_sched_pkg::*;
#(
    parameter int unsigned NUM_SYMBOL   = zm_pkg::NumSymbol,
    parameter int unsigned READER_WIDTH = zm_sched_pkg::ReaderWidth
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [RegionWidth-1:0] current_region,
    input logic [ EntryWidth-1:0] current_entry,
    input logic                   current_ready,
    input logic                   current_finished,
    input logic                   first_add_valid,
    input logic                   fb_add_valid,
    input logic [RegionWidth-1:0] fb_add_region,
    input logic                   eq_remove_valid,
    input logic [RegionWidth-1:0] eq_remove_region,
    input logic                   soft_remove_valid,
    input logic [RegionWidth-1:0] soft_remove_region,
    input logic                   fb_done_valid,
    input logic [RegionWidth-1:0] fb_done_region,
    input logic                   fb_soft_valid,
    input logic [RegionWidth-1:0] fb_soft_region,
    input logic                   fb_sequenced_valid,
    input logic [RegionWidth-1:0] fb_sequenced_region,
    input logic [ EntryWidth-1:0] fb_sequenced_entry,
    input logic                   bind_valid,
    input logic                   bind_buffer,
    input logic [ EntryWidth-1:0] bind_entry,
    input logic                   symbol_done_valid,
    input logic                   done_buffer,
    input logic [RegionWidth-1:0] done_region,
    input logic                   release_valid,
    input logic                   release_buffer,
    input logic [SymbolWidth-1:0] release_symbol,
    input logic [   NumEntry-1:0] entry_regions
);

  localparam int unsigned Regions = NumSlotBuf * NUM_SYMBOL;
  localparam int unsigned RefWidth = READER_WIDTH + 2;
  localparam int unsigned MaxReaders = (1 << READER_WIDTH) - 1;

  typedef logic [RefWidth-1:0] refs_t;

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  // free_q is the credit of zm_ingest, which holds a region from reset and
  // from its release until its symbol_done. An entry is inside a region from
  // its first reader until it finishes the symbol, and done with it from
  // then until it binds again.
  logic  [RegionWidth-1:0]                 released;
  logic  [    Regions-1:0]                 free_q;
  logic  [ NumSlotBuf-1:0]                 writer_valid_q;
  logic  [ NumSlotBuf-1:0][EntryWidth-1:0] writer_q;
  logic  [    Regions-1:0][EntryWidth-1:0] written_q;
  refs_t                                   refs_q         [Regions];
  refs_t                                   adds           [Regions];
  refs_t                                   removes        [Regions];
  logic  [    Regions-1:0][  NumEntry-1:0] inside_q;
  logic  [    Regions-1:0][  NumEntry-1:0] done_q;
  logic  [    Regions-1:0]                 unread;
  logic  [    Regions-1:0]                 readers_end;
  logic  [    Regions-1:0]                 readers_fit;
  logic  [   NumEntry-1:0]                 inside_entries;

  assign released = release_buffer ? RegionWidth'(NUM_SYMBOL) + RegionWidth'(release_symbol) :
                                     RegionWidth'(release_symbol);

  always_comb begin
    inside_entries = '0;
    for (int r = 0; r < Regions; r++) begin
      adds[r] = refs_t'(first_add_valid && current_region == RegionWidth'(r)) +
                refs_t'(fb_add_valid && fb_add_region == RegionWidth'(r));
      removes[r] = refs_t'(eq_remove_valid && eq_remove_region == RegionWidth'(r)) +
                   refs_t'(soft_remove_valid && soft_remove_region == RegionWidth'(r)) +
                   refs_t'(fb_done_valid && fb_done_region == RegionWidth'(r)) +
                   refs_t'(fb_soft_valid && fb_soft_region == RegionWidth'(r));
      unread[r] = !free_q[r] || (refs_q[r] == '0 && inside_q[r] == '0);
      readers_end[r] = removes[r] <= refs_q[r];
      readers_fit[r] = refs_q[r] + adds[r] <= refs_t'(MaxReaders);
      inside_entries |= inside_q[r];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_q         <= '1;
      writer_valid_q <= '0;
      inside_q       <= '0;
      done_q         <= '0;
      for (int r = 0; r < Regions; r++) refs_q[r] <= '0;
    end else begin
      if (bind_valid) begin
        writer_valid_q[bind_buffer] <= 1'b1;
        writer_q[bind_buffer]       <= bind_entry;
      end
      for (int r = 0; r < Regions; r++) begin
        refs_q[r] <= refs_q[r] + adds[r] - removes[r];
        if (symbol_done_valid && done_region == RegionWidth'(r)) begin
          free_q[r]    <= 1'b0;
          written_q[r] <= writer_q[done_buffer];
        end
        if (release_valid && released == RegionWidth'(r)) free_q[r] <= 1'b1;
        for (int e = 0; e < NumEntry; e++) begin
          if (first_add_valid && current_region == RegionWidth'(r) &&
              current_entry == EntryWidth'(e)) begin
            inside_q[r][e] <= 1'b1;
          end
          if ((current_finished && current_region == RegionWidth'(r) &&
               current_entry == EntryWidth'(e)) ||
              (fb_sequenced_valid && fb_sequenced_region == RegionWidth'(r) &&
               fb_sequenced_entry == EntryWidth'(e))) begin
            inside_q[r][e] <= 1'b0;
            done_q[r][e]   <= 1'b1;
          end
          if (bind_valid && bind_entry == EntryWidth'(e)) begin
            inside_q[r][e] <= 1'b0;
            done_q[r][e]   <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Partners of the region owners
  // --------------------------------------------------------------------------
  // Assumed by the proof of the region owners
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      symbol_done_valid |-> writer_valid_q[done_buffer] && free_q[done_region])
  else $error("zm_sched: symbol_done of region %0d that zm_ingest does not hold", done_region);

  a_bind_free :
  assert property (@(posedge clk) disable iff (!rst_n) bind_valid |-> !entry_regions[bind_entry])
  else $error("zm_sched: entry %0d binds while it holds a region", bind_entry);

  a_first_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_add_valid |-> current_region < RegionWidth'(Regions) && current_ready &&
                          !done_q[current_region][current_entry] && !current_finished)
  else $error("zm_sched: first-pass reader of region %0d not ready", current_region);

  a_feedback_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
      fb_add_valid |-> inside_q[fb_add_region][fb_sequenced_entry])
  else $error("zm_sched: feedback reader of region %0d its first pass did not read", fb_add_region);

  a_readers :
  assert property (@(posedge clk) disable iff (!rst_n) &readers_end && &readers_fit)
  else $error("zm_sched: region reader count below zero or past its width");

  // --------------------------------------------------------------------------
  // Region credits and owners
  // --------------------------------------------------------------------------
  a_release_credit :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> !free_q[released])
  else $error("zm_sched: region %0d released twice without a symbol_done", released);

  a_ready_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      current_region < RegionWidth'(Regions) && current_ready |->
          !free_q[current_region] && written_q[current_region] == current_entry)
  else
    $error(
        "zm_sched: region %0d ready but not written by entry %0d", current_region, current_entry
    );

  a_free_unread :
  assert property (@(posedge clk) disable iff (!rst_n) &unread)
  else $error("zm_sched: region held by zm_ingest while it has a reader");

  a_inside_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (inside_entries & ~entry_regions) == '0)
  else $error("zm_sched: entry inside a region holds none");

endmodule

bind zm_sched_regions zm_sched_regions_checker #(
    .NUM_SYMBOL  (NUM_SYMBOL),
    .READER_WIDTH(READER_WIDTH)
) u_zm_sched_regions_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .current_region     (current_region),
    .current_entry      (current_entry),
    .current_ready      (current_ready),
    .current_finished   (current_finished),
    .first_add_valid    (first_add_valid),
    .fb_add_valid       (fb_add_valid),
    .fb_add_region      (fb_add_region),
    .eq_remove_valid    (eq_remove_valid),
    .eq_remove_region   (eq_remove_region),
    .soft_remove_valid  (soft_remove_valid),
    .soft_remove_region (soft_remove_region),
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
    .done_buffer        (symbol_done.buffer),
    .done_region        (done_region),
    .release_valid      (release_valid),
    .release_buffer     (release_region.buffer),
    .release_symbol     (release_region.symbol),
    .entry_regions      (entry_regions)
);
