// ============================================================================
// zm_ingest.sv : uplink antenna stream into the slot store
// ============================================================================

module zm_ingest
  import zm_pkg::*;
  import zm_ingest_pkg::*;
#(
    parameter int unsigned NUM_ANT        = 64,
    parameter int unsigned NUM_SUBCARRIER = NumSubcarrier
) (
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink   ul,
    zm_stream_if.source query,
    zm_stream_if.sink   answer,

    input logic    release_valid,
    input region_t release_region,

    output logic        symbol_done_valid,
    output region_t     symbol_done,
    output logic        slot_event_valid,
    output slot_event_t slot_event,

    zm_mem_if.responder ant_rd,
    zm_mem_if.responder exp_rd,
    zm_mem_if.responder mf_wr,
    zm_mem_if.responder mf_rd,
    zm_mem_if.responder fb_mf_rd,
    zm_mem_if.responder soft_wr,
    zm_mem_if.responder soft_rd
);

  logic                          write_valid;
  beat_write_t                   write_beat;
  logic        [  NumRegion-1:0] region_released;
  logic                          open_valid;
  logic        [RegionWidth-1:0] open_region;

  if (NUM_ANT != 64 && NUM_ANT != 32) begin : g_ant_check
    $error("zm_ingest: NUM_ANT must be 64 or 32");
  end

  if (NUM_SUBCARRIER % ScPerPrb != 0 || NUM_SUBCARRIER > NumSubcarrier) begin : g_sc_check
    $error("zm_ingest: NUM_SUBCARRIER must be a multiple of 12 up to 3276");
  end

  zm_ingest_frame #(
      .NUM_ANT       (NUM_ANT),
      .NUM_SUBCARRIER(NUM_SUBCARRIER)
  ) u_frame (
      .clk              (clk),
      .rst_n            (rst_n),
      .ul               (ul),
      .query            (query),
      .answer           (answer),
      .release_valid    (release_valid),
      .release_region   (release_region),
      .symbol_done_valid(symbol_done_valid),
      .symbol_done      (symbol_done),
      .slot_event_valid (slot_event_valid),
      .slot_event       (slot_event),
      .write_valid      (write_valid),
      .write_beat       (write_beat),
      .region_released  (region_released),
      .open_valid       (open_valid),
      .open_region      (open_region)
  );

  zm_ingest_store #(
      .NUM_ANT       (NUM_ANT),
      .NUM_SUBCARRIER(NUM_SUBCARRIER)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_valid    (write_valid),
      .write_beat     (write_beat),
      .region_released(region_released),
      .open_valid     (open_valid),
      .open_region    (open_region),
      .ant_rd         (ant_rd),
      .exp_rd         (exp_rd),
      .mf_wr          (mf_wr),
      .mf_rd          (mf_rd),
      .fb_mf_rd       (fb_mf_rd),
      .soft_wr        (soft_wr),
      .soft_rd        (soft_rd)
  );

endmodule
