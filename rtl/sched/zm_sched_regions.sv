// ============================================================================
// zm_sched_regions.sv : slot-store region owners, readers and releases
// ============================================================================

module zm_sched_regions
  import zm_pkg::*;
  import zm_sched_pkg::*;
#(
    parameter int unsigned NUM_SYMBOL   = zm_pkg::NumSymbol,
    parameter int unsigned READER_WIDTH = zm_sched_pkg::ReaderWidth
) (
    input logic clk,
    input logic rst_n,

    // Region of the first-pass symbol
    input  logic [RegionWidth-1:0] current_region,
    input  logic [ EntryWidth-1:0] current_entry,
    output logic                   current_ready,
    input  logic                   current_finished,

    // Readers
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

    // Symbols finished by the feedback context
    input logic                   fb_sequenced_valid,
    input logic [RegionWidth-1:0] fb_sequenced_region,
    input logic [ EntryWidth-1:0] fb_sequenced_entry,

    // Binding, arrivals and releases
    input  logic                                    bind_valid,
    input  logic                                    bind_buffer,
    input  logic                   [EntryWidth-1:0] bind_entry,
    input  logic                                    symbol_done_valid,
    input  zm_ingest_pkg::region_t                  symbol_done,
    output logic                                    release_valid,
    output zm_ingest_pkg::region_t                  release_region,
    output logic                   [  NumEntry-1:0] entry_regions
);

  localparam int unsigned Regions = NumSlotBuf * NUM_SYMBOL;

  logic [    Regions-1:0]                   arrived;
  logic [    Regions-1:0]                   sequenced;
  logic [    Regions-1:0][READER_WIDTH-1:0] pending;
  logic [    Regions-1:0]                   claimed;
  logic [    Regions-1:0][  EntryWidth-1:0] owner;
  logic [    Regions-1:0]                   heir_valid;
  logic [    Regions-1:0][  EntryWidth-1:0] heir;
  logic [    Regions-1:0]                   heir_sequenced;
  logic [    Regions-1:0]                   heir_arrived;
  logic [ NumSlotBuf-1:0]                   writer_valid;
  logic [ NumSlotBuf-1:0][  EntryWidth-1:0] writer;
  logic [RegionWidth-1:0]                   done_region;
  logic [ EntryWidth-1:0]                   done_writer;

  assign current_ready = claimed[current_region] && owner[current_region] == current_entry &&
                         arrived[current_region];

  // --------------------------------------------------------------------------
  // Readers per region
  // --------------------------------------------------------------------------
  // A region counts a reader from the push of its mf request until the
  // eq_done of its command, so the gap between mf_done and the command
  // never looks like a free region
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int r = 0; r < Regions; r++) begin
        pending[r] <= pending[r] +
            READER_WIDTH'(first_add_valid && current_region == RegionWidth'(r)) +
            READER_WIDTH'(fb_add_valid && fb_add_region == RegionWidth'(r)) -
            READER_WIDTH'(eq_remove_valid && eq_remove_region == RegionWidth'(r)) -
            READER_WIDTH'(soft_remove_valid && soft_remove_region == RegionWidth'(r)) -
            READER_WIDTH'(fb_done_valid && fb_done_region == RegionWidth'(r)) -
            READER_WIDTH'(fb_soft_valid && fb_soft_region == RegionWidth'(r));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot writer of each buffer
  // --------------------------------------------------------------------------
  // zm_ingest writes only the slot it bound last, so a symbol_done belongs to
  // the entry last bound to its buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_valid <= '0;
    end else if (bind_valid) begin
      writer_valid[bind_buffer] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bind_valid) writer[bind_buffer] <= bind_entry;
  end

  assign done_region = symbol_done.buffer ?
      RegionWidth'(NUM_SYMBOL) + RegionWidth'(symbol_done.symbol) :
      RegionWidth'(symbol_done.symbol);
  assign done_writer = writer[symbol_done.buffer];

  // --------------------------------------------------------------------------
  // Region owners
  // --------------------------------------------------------------------------
  // A region is claimed by the entry bound to its buffer. An entry that binds
  // while an older one still holds the region becomes its heir and takes it
  // over at the release, so two entries can share a buffer. An owner that
  // has finished a region its slot never wrote gives it up without a release,
  // because zm_ingest still holds that region as released.
  logic                   release_found;
  logic [RegionWidth-1:0] release_index;
  logic [    Regions-1:0] finished;
  logic [    Regions-1:0] unwritten;
  logic [    Regions-1:0] handing;

  always_comb begin
    release_found = 1'b0;
    release_index = '0;
    for (int r = Regions - 1; r >= 0; r--) begin
      finished[r]  = claimed[r] && sequenced[r] && pending[r] == '0;
      unwritten[r] = finished[r] && !arrived[r];
      if (arrived[r] && pending[r] == '0 && (sequenced[r] || !claimed[r])) begin
        release_found = 1'b1;
        release_index = RegionWidth'(r);
      end
    end
    for (int r = 0; r < Regions; r++) begin
      handing[r] = unwritten[r] || (release_found && release_index == RegionWidth'(r));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claimed        <= '0;
      arrived        <= '0;
      sequenced      <= '0;
      heir_valid     <= '0;
      heir_sequenced <= '0;
      heir_arrived   <= '0;
      release_valid  <= 1'b0;
    end else begin
      for (int r = 0; r < Regions; r++) begin
        logic bind_here;
        logic first_here;
        logic fb_here;
        logic done_here;
        logic owner_done;
        logic heir_done;
        bind_here = bind_valid && bind_buffer == (r >= NUM_SYMBOL);
        first_here = current_finished && current_region == RegionWidth'(r);
        fb_here = fb_sequenced_valid && fb_sequenced_region == RegionWidth'(r);
        done_here = symbol_done_valid && done_region == RegionWidth'(r);
        owner_done = done_here && (!claimed[r] ||
                                   (writer_valid[symbol_done.buffer] && owner[r] == done_writer));
        heir_done = done_here && heir_valid[r] && heir[r] == done_writer;

        // Finished symbols, for the owner or the heir
        if (claimed[r] && ((first_here && owner[r] == current_entry) ||
                           (fb_here && owner[r] == fb_sequenced_entry))) begin
          sequenced[r] <= 1'b1;
        end
        if (heir_valid[r] && ((first_here && heir[r] == current_entry) ||
                              (fb_here && heir[r] == fb_sequenced_entry))) begin
          heir_sequenced[r] <= 1'b1;
        end
        // A symbol_done of an unclaimed region goes back to zm_ingest at once.
        // The heir's slot may write a region that the owner's slot never
        // wrote, and the heir keeps that arrival until it takes the region.
        // One that names neither owner nor heir is ignored.
        if (owner_done) arrived[r] <= 1'b1;
        if (heir_done) heir_arrived[r] <= 1'b1;

        // Release, hand-over to the heir, or a new claim. An owner whose slot
        // writes the region in the cycle it gives it up leaves it unclaimed
        // and arrived, so that it is released.
        if (handing[r]) begin
          arrived[r]      <= !bind_here && (heir_valid[r] ? heir_arrived[r] || heir_done :
                                                             unwritten[r] && owner_done);
          claimed[r] <= heir_valid[r] || bind_here;
          owner[r] <= bind_here ? bind_entry : heir[r];
          sequenced[r] <= bind_here ? 1'b0 : heir_sequenced[r];
          heir_valid[r] <= 1'b0;
          heir_arrived[r] <= 1'b0;
        end else if (bind_here && claimed[r]) begin
          heir_valid[r]     <= 1'b1;
          heir[r]           <= bind_entry;
          heir_sequenced[r] <= 1'b0;
          heir_arrived[r]   <= 1'b0;
        end else if (bind_here) begin
          claimed[r]   <= 1'b1;
          owner[r]     <= bind_entry;
          sequenced[r] <= 1'b0;
          arrived[r]   <= 1'b0;
        end
      end
      release_valid <= release_found;
    end
  end

  // An entry keeps its index while it owns or inherits a region
  always_comb begin
    entry_regions = '0;
    for (int r = 0; r < Regions; r++) begin
      if (claimed[r]) entry_regions[owner[r]] = 1'b1;
      if (heir_valid[r]) entry_regions[heir[r]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (release_found) begin
      release_region.buffer <= release_index >= RegionWidth'(NUM_SYMBOL);
      release_region.symbol <= release_index >= RegionWidth'(NUM_SYMBOL) ?
          SymbolWidth'(release_index - RegionWidth'(NUM_SYMBOL)) : SymbolWidth'(release_index);
    end
  end

endmodule
