// ============================================================================
// zm_ingest_frame_checker.sv : region credit and beat order assertions
// ============================================================================

module zm_ingest_frame_checker
  import zm_pkg::*;
  import zm_ingest_pkg::*;
#(
    parameter int unsigned NUM_ANT        = 64,
    parameter int unsigned NUM_SUBCARRIER = NumSubcarrier
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ul_valid,
    input logic                           ul_ready,
    input logic                           ul_misframed,
    input logic                           ul_slot_start,
    input logic                           writing,
    input logic                           waiting,
    input logic                           querying,
    input logic                           discarding,
    input logic                           symbol_start,
    input logic    [     RegionWidth-1:0] region,
    input logic                           release_valid,
    input region_t                        release_region,
    input logic                           write_valid,
    input logic    [SampleGroupWidth-1:0] write_group,
    input logic    [         ScWidth-1:0] write_subcarrier,
    input logic    [     RegionWidth-1:0] write_region,
    input logic                           symbol_done_valid,
    input logic                           corrupt_event
);

  localparam int unsigned NumGroup = NUM_ANT / AntPerBeat;

  logic [       NumRegion-1:0] released;
  logic                        open_valid;
  logic [     RegionWidth-1:0] open_region;
  logic [SampleGroupWidth-1:0] last_group;
  logic [         ScWidth-1:0] last_subcarrier;
  logic                        first_write;
  logic [     RegionWidth-1:0] release_index;

  assign first_write = write_valid && write_group == '0 && write_subcarrier == '0;
  assign release_index = release_region.buffer ?
      RegionWidth'(NumSymbol) + RegionWidth'(release_region.symbol) :
      RegionWidth'(release_region.symbol);

  // --------------------------------------------------------------------------
  // Own model of the region credits
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released   <= '1;
      open_valid <= 1'b0;
    end else begin
      if (release_valid) released[release_index] <= 1'b1;
      if (corrupt_event && open_valid) begin
        released[open_region] <= 1'b1;
        open_valid            <= 1'b0;
      end
      if (symbol_done_valid) open_valid <= 1'b0;
      if (first_write) begin
        released[write_region] <= 1'b0;
        open_valid             <= 1'b1;
        open_region            <= write_region;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      last_group      <= write_group;
      last_subcarrier <= write_subcarrier;
    end
  end

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  a_write_released :
  assert property (@(posedge clk) disable iff (!rst_n) first_write |-> released[write_region])
  else $error("zm_ingest: region %0d opened while not released", write_region);

  a_write_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !first_write |-> open_valid && open_region == write_region)
  else $error("zm_ingest: write into region %0d that is not open", write_region);

  a_release_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> !(open_valid && open_region == release_index))
  else $error("zm_ingest: region %0d released while it is being written", release_index);

  // --------------------------------------------------------------------------
  // No beat lost
  // --------------------------------------------------------------------------
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !first_write |->
      (write_subcarrier == last_subcarrier + 1'b1 && write_group == last_group) ||
      (write_subcarrier == '0 && last_subcarrier == ScWidth'(NUM_SUBCARRIER - 1) &&
       write_group == last_group + 1'b1))
  else
    $error(
        "zm_ingest: write out of order at group %0d subcarrier %0d", write_group, write_subcarrier
    );

  a_symbol_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      symbol_done_valid |-> write_valid && write_group == SampleGroupWidth'(NumGroup - 1) &&
      write_subcarrier == ScWidth'(NUM_SUBCARRIER - 1))
  else $error("zm_ingest: symbol reported before its last beat");

  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> 32'(write_group) < NumGroup &&
      32'(write_subcarrier) < NUM_SUBCARRIER)
  else $error("zm_ingest: write outside the region");

  // --------------------------------------------------------------------------
  // Line rate
  // --------------------------------------------------------------------------
  a_line_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      writing && ul_valid && (!symbol_start || released[region]) |-> ul_ready)
  else $error("zm_ingest: beat refused while its region is free");

  a_discard_rate :
  assert property (@(posedge clk) disable iff (!rst_n) discarding |-> ul_ready)
  else $error("zm_ingest: beat refused while discarding");

  a_wait_hold :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |-> !ul_ready)
  else $error("zm_ingest: beat taken while the binding is open");

  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      writing && ul_valid && ul_ready && ul_slot_start |=> querying)
  else $error("zm_ingest: slot start inside a slot not queried");

  a_credit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      writing && symbol_start && !released[region] && !ul_misframed |-> !ul_ready)
  else $error("zm_ingest: beat taken for region %0d that is not released", region);

endmodule

bind zm_ingest_frame zm_ingest_frame_checker #(
    .NUM_ANT       (NUM_ANT),
    .NUM_SUBCARRIER(NUM_SUBCARRIER)
) u_zm_ingest_frame_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ul_valid         (ul.valid),
    .ul_ready         (ul.ready),
    .ul_misframed     (error_start || error_last),
    .ul_slot_start    (ul.data.user.slot_start),
    .writing          (state == ST_WRITE),
    .waiting          (state == ST_QUERY || state == ST_ANSWER || state == ST_FIRST),
    .querying         (state == ST_QUERY),
    .discarding       (state == ST_IDLE || state == ST_DISCARD),
    .symbol_start     (symbol_start),
    .region           (region_q),
    .release_valid    (release_valid),
    .release_region   (release_region),
    .write_valid      (write_valid),
    .write_group      (write_beat.group),
    .write_subcarrier (write_beat.subcarrier),
    .write_region     (write_beat.region),
    .symbol_done_valid(symbol_done_valid),
    .corrupt_event    (slot_event_valid && slot_event.kind == SLOT_CORRUPT)
);
