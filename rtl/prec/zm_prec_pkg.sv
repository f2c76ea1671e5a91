// ============================================================================
// zm_prec_pkg.sv : precoder weight, event and buffer formats
// ============================================================================

package zm_prec_pkg;

  import zm_pkg::*;

  localparam int unsigned WeightExpWidth = 4;
  localparam int unsigned JobIndexWidth = $clog2(MaxJobPerSlot);
  localparam int unsigned JobCountWidth = $clog2(MaxJobPerSlot + 1);

  // --------------------------------------------------------------------------
  // Weight stream from zm_dlw
  // --------------------------------------------------------------------------
  typedef enum logic {
    WEIGHT_ROW = 1'b0,
    WEIGHT_JOB = 1'b1
  } weight_kind_e;

  typedef struct packed {
    logic [TagWidth-1:0]      tag;
    logic [SlotNumWidth-1:0]  slot_num;
    logic [PrbWidth-1:0]      prb_start;
    logic [PrbWidth-1:0]      prb_count;
    logic [LayerCntWidth-1:0] num_layers;
    logic                     aborted;
  } prec_job_t;

  typedef struct packed {
    weight_kind_e              kind;
    prec_job_t                 job;
    logic [PrbWidth-1:0]       prb;
    logic [AntWidth-1:0]       antenna;
    logic [WeightExpWidth-1:0] exponent;
    cplx16_t [MaxLayer-1:0]    row;
  } weight_beat_t;

  // --------------------------------------------------------------------------
  // Job completion events to the scheduler
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [TagWidth-1:0]     tag;
    logic [SlotNumWidth-1:0] slot_num;
    status_e                 status;
  } prec_event_t;

  // --------------------------------------------------------------------------
  // Weight buffer states
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    BUF_FREE    = 3'd0,
    BUF_LOADING = 3'd1,
    BUF_READY   = 3'd2,
    BUF_ACTIVE  = 3'd3,
    BUF_RELEASE = 3'd4
  } buf_state_e;

  // Per-PRB entry of the layer count and weight exponent
  typedef struct packed {
    logic [LayerCntWidth-1:0]  num_layers;
    logic [WeightExpWidth-1:0] exponent;
  } prb_info_t;

  // Position token that travels with the array pipeline
  typedef struct packed {
    logic                      zero;
    logic                      error;
    logic                      last;
    logic                      slot_start;
    logic [SlotNumWidth-1:0]   slot_num;
    logic [WeightExpWidth-1:0] exponent;
  } prec_token_t;

  // Slot number s is older than n when (n - s) mod 256 lies in 1 to 127
  function automatic logic slot_older(input logic [SlotNumWidth-1:0] s,
                                      input logic [SlotNumWidth-1:0] n);
    logic [SlotNumWidth-1:0] distance;
    distance = n - s;
    return distance != '0 && !distance[SlotNumWidth-1];
  endfunction

endpackage
