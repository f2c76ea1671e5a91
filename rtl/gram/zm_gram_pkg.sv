// ============================================================================
// zm_gram_pkg.sv : Gram unit request, output and store formats
// ============================================================================

package zm_gram_pkg;

  import zm_pkg::*;

  // --------------------------------------------------------------------------
  // Array shape
  // --------------------------------------------------------------------------
  localparam int unsigned AntPerGroup = 8;
  localparam int unsigned MaxEntryBeat = MaxAnt / AntPerGroup;
  localparam int unsigned MaxEntryGroups = MaxLayer * (MaxLayer + 1) / 2 / MaxEntryBeat;
  localparam int unsigned BeatIdxWidth = $clog2(MaxEntryGroups);
  localparam int unsigned WordsPerBeat = AxiDataWidth / 32;

  // Three slots let the array hold two full antenna groups while a new uplink
  // job reads its noise table and refills the weighting pipeline
  localparam int unsigned MaxSlot = 3;
  localparam int unsigned SlotIdxWidth = $clog2(MaxSlot);

  // --------------------------------------------------------------------------
  // Channel store
  // --------------------------------------------------------------------------
  localparam int unsigned RowWidth = MaxLayer * CplxWidth;
  localparam int unsigned RowsPerWord = 4;
  localparam int unsigned StoreWidth = RowsPerWord * RowWidth;
  localparam int unsigned StoreGranules = MaxGranule;
  localparam int unsigned StoreDepth = NumSlotBuf * StoreGranules * MaxAnt / RowsPerWord;
  localparam int unsigned StoreAddrWidth = $clog2(StoreDepth);

  // --------------------------------------------------------------------------
  // Request from the first-pass context or the downlink
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0]               granule;
    logic [GranuleWidth-1:0]  num_granules;
    logic [GranuleWidth-1:0]  first_granule;
    logic signed [7:0]        chan_exp;
    logic [LayerCntWidth-1:0] num_layers;
    logic                     buffer;
    logic [TagWidth-1:0]      job_tag;
  } gram_req_t;

  // --------------------------------------------------------------------------
  // Gram output beat
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                     error;
    logic [LayerCntWidth-1:0] num_layers;
    logic                     buffer;
    logic [GranuleWidth-1:0]  granule;
    logic [TagWidth-1:0]      job_tag;
    client_e                  client;
  } gram_tag_t;

  typedef struct packed {
    gram_tag_t                  tag;
    logic signed [7:0]          exp;
    logic [BeatIdxWidth-1:0]    beat;
    cplx16_t [MaxEntryBeat-1:0] entry;
  } gram_beat_t;

  // --------------------------------------------------------------------------
  // End of an uplink job's channel store writes
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [7:0]   chan_store_exp;
    logic                buffer;
    logic [TagWidth-1:0] job_tag;
  } gram_done_t;

endpackage
