// ============================================================================
// zm_ingest_pkg.sv : slot store geometry and slot binding records
// ============================================================================

package zm_ingest_pkg;

  import zm_pkg::*;

  // --------------------------------------------------------------------------
  // Store geometry
  // --------------------------------------------------------------------------
  localparam int unsigned NumRegion = NumSlotBuf * NumSymbol;
  localparam int unsigned RegionWidth = $clog2(NumRegion);
  localparam int unsigned GroupExpWidth = AntPerBeat * BfpExpWidth;
  localparam int unsigned ExpIndexWidth = $clog2(NumRegion * NumPrb);

  // --------------------------------------------------------------------------
  // Slot binding and credits
  // --------------------------------------------------------------------------
  typedef struct packed {logic [SlotNumWidth-1:0] slot_num;} slot_query_t;

  typedef struct packed {
    logic accept;
    logic buffer;
  } slot_answer_t;

  typedef struct packed {
    logic                   buffer;
    logic [SymbolWidth-1:0] symbol;
  } region_t;

  typedef enum logic [1:0] {
    SLOT_ACCEPTED = 2'd0,
    SLOT_DROPPED  = 2'd1,
    SLOT_CORRUPT  = 2'd2,
    SLOT_STRAY    = 2'd3
  } slot_event_e;

  typedef struct packed {
    slot_event_e             kind;
    logic                    buffer;
    logic [SlotNumWidth-1:0] slot_num;
  } slot_event_t;

  // --------------------------------------------------------------------------
  // One accepted beat on its way into the store
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [RegionWidth-1:0]      region;
    logic [SampleGroupWidth-1:0] group;
    logic [ScWidth-1:0]          subcarrier;
    logic                        exp_write;
    logic [ExpIndexWidth-1:0]    exp_index;
    logic [GroupExpWidth-1:0]    exponent;
  } beat_write_t;

endpackage
