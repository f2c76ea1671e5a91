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

  localparam int unsigned InputDepth = 8;
  localparam int unsigned InputWidth = $bits(ul_beat_t) + 1;

  logic                                   write_valid;
  beat_write_t                            write_beat;
  logic        [           AxisWidth-1:0] write_data         [NumRegion];
  logic        [           NumRegion-1:0] region_released;
  logic                                   open_valid;
  logic        [         RegionWidth-1:0] open_region;
  logic        [          InputWidth-1:0] input_head;
  logic        [$clog2(InputDepth+1)-1:0] unused_input_count;

  if (NUM_ANT != 64 && NUM_ANT != 32) begin : g_ant_check
    $error("zm_ingest: NUM_ANT must be 64 or 32");
  end

  if (NUM_SUBCARRIER % ScPerPrb != 0 || NUM_SUBCARRIER > NumSubcarrier) begin : g_sc_check
    $error("zm_ingest: NUM_SUBCARRIER must be a multiple of 12 up to 3276");
  end

  // --------------------------------------------------------------------------
  // Input FIFO
  // --------------------------------------------------------------------------
  // The FIFO takes the beats that arrive while the framer waits for a slot's
  // binding, so the port's ready is the FIFO's room alone. A refusal of R
  // cycles within a burst fills R + 1 entries and a full FIFO closes the
  // port, so the depth must be at least R + 2. The binding round trip is
  // four cycles, and eight entries leave two cycles for a slower answer.
  zm_stream_if #(
      .payload_t(ul_beat_t)
  ) frame_ul (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_fifo #(
      .WIDTH(InputWidth),
      .DEPTH(InputDepth)
  ) u_input_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ul.valid),
      .in_ready (ul.ready),
      .in_data  ({ul.last, ul.data}),
      .out_valid(frame_ul.valid),
      .out_ready(frame_ul.ready),
      .out_data (input_head),
      .count    (unused_input_count)
  );

  assign frame_ul.last = input_head[InputWidth-1];
  assign frame_ul.data = input_head[InputWidth-2:0];

  // --------------------------------------------------------------------------
  // Framer and store
  // --------------------------------------------------------------------------
  zm_ingest_frame #(
      .NUM_ANT       (NUM_ANT),
      .NUM_SUBCARRIER(NUM_SUBCARRIER)
  ) u_frame (
      .clk              (clk),
      .rst_n            (rst_n),
      .ul               (frame_ul),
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
      .write_data       (write_data),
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
      .write_data     (write_data),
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
