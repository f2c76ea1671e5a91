// ============================================================================
// zm_sched_regions_formal.sv : region credit and ownership proof harness
// ============================================================================

module zm_sched_regions_formal
  import zm_pkg::*;
  import zm_sched_pkg::*;
#(
    parameter int unsigned NUM_SYMBOL   = 2,
    parameter int unsigned READER_WIDTH = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [RegionWidth-1:0] current_region,
    input logic [ EntryWidth-1:0] current_entry,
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
    input logic [SymbolWidth-1:0] done_symbol
);

  localparam int unsigned Regions = NumSlotBuf * NUM_SYMBOL;
  localparam int unsigned RefWidth = READER_WIDTH + 2;
  localparam int unsigned MaxReaders = (1 << READER_WIDTH) - 1;

  typedef logic [RefWidth-1:0] refs_t;

  // ==========================================================================
  // Unit
  // ==========================================================================
  zm_ingest_pkg::region_t                symbol_done;
  logic                                  current_ready;
  logic                                  release_valid;
  zm_ingest_pkg::region_t                release_region;
  logic                   [NumEntry-1:0] entry_regions;

  assign symbol_done.buffer = done_buffer;
  assign symbol_done.symbol = done_symbol;

  zm_sched_regions #(
      .NUM_SYMBOL  (NUM_SYMBOL),
      .READER_WIDTH(READER_WIDTH)
  ) dut (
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
      .symbol_done        (symbol_done),
      .release_valid      (release_valid),
      .release_region     (release_region),
      .entry_regions      (entry_regions)
  );

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================
  logic [RegionWidth-1:0] done_region;
  logic [RegionWidth-1:0] released;

  assign done_region = done_buffer ? RegionWidth'(NUM_SYMBOL) + RegionWidth'(done_symbol) :
                                     RegionWidth'(done_symbol);
  assign released = release_region.buffer ?
      RegionWidth'(NUM_SYMBOL) + RegionWidth'(release_region.symbol) :
      RegionWidth'(release_region.symbol);

  // zm_ingest holds a region from reset and from its release until its
  // symbol_done. free_q is that credit.
  logic  [   Regions-1:0]                 free_q;
  logic  [NumSlotBuf-1:0]                 writer_valid_q;
  logic  [NumSlotBuf-1:0][EntryWidth-1:0] writer_q;
  logic  [   Regions-1:0][EntryWidth-1:0] written_q;
  refs_t                                  refs_q         [Regions];
  refs_t                                  adds           [Regions];
  refs_t                                  removes        [Regions];
  // An entry is inside a region from its first reader until it finishes the
  // symbol, and done with it from then until it binds again
  logic  [   Regions-1:0][  NumEntry-1:0] inside_q;
  logic  [   Regions-1:0][  NumEntry-1:0] done_q;

  always_comb begin
    for (int r = 0; r < Regions; r++) begin
      adds[r] = refs_t'(first_add_valid && current_region == RegionWidth'(r)) +
                refs_t'(fb_add_valid && fb_add_region == RegionWidth'(r));
      removes[r] = refs_t'(eq_remove_valid && eq_remove_region == RegionWidth'(r)) +
                   refs_t'(soft_remove_valid && soft_remove_region == RegionWidth'(r)) +
                   refs_t'(fb_done_valid && fb_done_region == RegionWidth'(r)) +
                   refs_t'(fb_soft_valid && fb_soft_region == RegionWidth'(r));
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

  // ==========================================================================
  // Environment
  // ==========================================================================
  // zm_ingest writes a region only while it holds it, for the slot bound last
  // to its buffer. An entry binds only once it holds no region. The first
  // pass reads a region only after it is ready and before the entry finishes
  // it, the feedback context only a region its entry's first pass read, and
  // every reader ends once.
  always_comb begin
    if (rst_n) begin
      assume (!(first_add_valid || current_finished) || current_region < RegionWidth'(Regions));
      assume (!fb_add_valid || fb_add_region < RegionWidth'(Regions));
      assume (!eq_remove_valid || eq_remove_region < RegionWidth'(Regions));
      assume (!soft_remove_valid || soft_remove_region < RegionWidth'(Regions));
      assume (!fb_done_valid || fb_done_region < RegionWidth'(Regions));
      assume (!fb_soft_valid || fb_soft_region < RegionWidth'(Regions));
      assume (!fb_sequenced_valid || fb_sequenced_region < RegionWidth'(Regions));
      assume (done_symbol < SymbolWidth'(NUM_SYMBOL));
      assume (!symbol_done_valid || (writer_valid_q[done_buffer] && free_q[done_region]));
      assume (!bind_valid || !entry_regions[bind_entry]);
      assume (!first_add_valid || (current_ready && !done_q[current_region][current_entry]));
      assume (!(first_add_valid && current_finished));
      assume (!fb_add_valid || inside_q[fb_add_region][fb_sequenced_entry]);
      for (int r = 0; r < Regions; r++) begin
        assume (removes[r] <= refs_q[r]);
        assume (refs_q[r] + adds[r] <= refs_t'(MaxReaders));
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // A region goes back to zm_ingest once per symbol_done, only with no
  // reader and no entry inside it, and a symbol is read only from a region
  // that its own slot wrote and that zm_ingest does not hold.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      release_once : assert (!release_valid || !free_q[released]);
      ready_written :
      assert (!(current_region < RegionWidth'(Regions) && current_ready) ||
              (!free_q[current_region] && written_q[current_region] == current_entry));
      for (int r = 0; r < Regions; r++) begin
        assert (!free_q[r] || (refs_q[r] == '0 && inside_q[r] == '0));
        for (int e = 0; e < NumEntry; e++) begin
          assert (!inside_q[r][e] || entry_regions[e]);
        end
      end
    end
  end

endmodule
