// ============================================================================
// zm_sched_pkg.sv : scheduler job, slot entry and command types
// ============================================================================

package zm_sched_pkg;

  import zm_pkg::*;

  // --------------------------------------------------------------------------
  // Queue geometry
  // --------------------------------------------------------------------------
  localparam int unsigned NumJob = UlQueueDepth;
  localparam int unsigned JobWidth = $clog2(NumJob);
  localparam int unsigned NumEntry = 4;
  localparam int unsigned EntryWidth = $clog2(NumEntry);
  localparam int unsigned PosWidth = $clog2(MaxJobPerSlot + 1);
  localparam int unsigned BlockWidth = 8;
  localparam int unsigned NumRegion = NumSlotBuf * NumSymbol;
  localparam int unsigned RegionWidth = $clog2(NumRegion);
  localparam int unsigned BeatCntWidth = 16;
  localparam int unsigned CmdDepth = 8;
  localparam int unsigned EqDepth = 16;
  localparam int unsigned RejectDepth = 4;
  localparam int unsigned ReadBeats = 256;
  localparam int unsigned SoftDepth = 16;
  localparam int unsigned ReaderWidth = 6;

  // Layer scale 1.0 in the weight job, unsigned Q1.15
  localparam logic [15:0] UnitScale = 16'h8000;

  // --------------------------------------------------------------------------
  // Job record, kept in RAM
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                     empty;
    logic [TagWidth-1:0]      tag;
    logic [SlotNumWidth-1:0]  slot_num;
    waveform_e                waveform;
    inv_mode_e                inv_mode;
    logic [PrbWidth-1:0]      prb_start;
    logic [PrbWidth-1:0]      prb_count;
    logic [LayerCntWidth-1:0] num_layers;
    logic [PassWidth-1:0]     passes;
    logic [3:0]               granule;
    logic [2:0]               neumann_factors;
    logic [NumSymbol-1:0]     symbol_mask;
    logic signed [7:0]        chan_exp;
    logic [MaxLayer*4-1:0]    modulation;
    logic [63:0]              chan_addr;
    logic [63:0]              noise_addr;
  } job_rec_t;

  localparam int unsigned JobRecWidth = $bits(job_rec_t);

  // --------------------------------------------------------------------------
  // Slot entries
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ENTRY_FREE   = 2'd0,
    ENTRY_QUEUED = 2'd1,
    ENTRY_BOUND  = 2'd2,
    ENTRY_LOST   = 2'd3
  } entry_state_e;

  // --------------------------------------------------------------------------
  // Intake decision
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [TagWidth-1:0]     tag;
    logic [SlotNumWidth-1:0] slot_num;
    status_e                 status;
  } reject_t;

  typedef struct packed {
    job_rec_t              rec;
    logic                  last_in_slot;
    logic [BlockWidth-1:0] blocks;
    logic [PrbWidth:0]     prb_last;
  } intake_t;

  // --------------------------------------------------------------------------
  // Weight figures of one job, kept in RAM
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [15:0]               singular_count;
    logic [15:0]               residual_count;
    logic [15:0]               fallback_count;
    logic [MaxLayer-1:0][15:0] kappa;
    logic [MaxLayer-1:0][15:0] gamma;
    logic [MaxLayer-1:0][15:0] sinr_log2;
  } stats_t;

  localparam int unsigned StatsWidth = $bits(stats_t);

  // --------------------------------------------------------------------------
  // First-pass command queue
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  wait_mf;
    logic [EntryWidth-1:0] entry;
    logic [JobWidth-1:0]   job;
    eq_cmd_t               cmd;
  } cmd_entry_t;

  typedef struct packed {
    logic                   counted;
    logic [RegionWidth-1:0] region;
  } eq_track_t;

  // Non-final command waiting for its soft rows
  typedef struct packed {
    logic                   counted;
    logic [RegionWidth-1:0] region;
    logic [EntryWidth-1:0]  entry;
    logic [JobWidth-1:0]    job;
    logic [SymbolWidth-1:0] symbol;
  } soft_track_t;

  // --------------------------------------------------------------------------
  // Delta table entry of one job and layer
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [15:0] field;
    logic [15:0] scale;
  } scale_entry_t;

  // --------------------------------------------------------------------------
  // Feedback command queue
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [EntryWidth-1:0] entry;
    logic [JobWidth-1:0]   job;
    eq_cmd_t               cmd;
  } fb_entry_t;

  // Region index of buffer b, symbol s
  function automatic logic [RegionWidth-1:0] region_of(logic buffer,
                                                       logic [SymbolWidth-1:0] symbol);
    return buffer ? RegionWidth'(NumSymbol) + RegionWidth'(symbol) : RegionWidth'(symbol);
  endfunction

endpackage
