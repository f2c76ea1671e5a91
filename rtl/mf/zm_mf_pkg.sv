// ============================================================================
// zm_mf_pkg.sv : matched filter request and store formats
// ============================================================================

package zm_mf_pkg;

  import zm_pkg::*;

  // --------------------------------------------------------------------------
  // Group size
  // --------------------------------------------------------------------------
  localparam int unsigned RePerGroup = 4;

  // --------------------------------------------------------------------------
  // One job on one symbol
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic signed [7:0]      chan_store_exp;
    logic [3:0]             granule;
    logic [PrbWidth-1:0]    prb_count;
    logic [PrbWidth-1:0]    prb_start;
    logic [NumSymbol-1:0]   symbol_mask;
    logic [SymbolWidth-1:0] symbol;
    logic                   buffer;
    logic [TagWidth-1:0]    job_tag;
  } mf_req_t;

  typedef struct packed {
    logic                   skipped;
    logic [SymbolWidth-1:0] symbol;
    logic                   buffer;
    logic [TagWidth-1:0]    job_tag;
  } mf_done_t;

  // --------------------------------------------------------------------------
  // Group of four resource elements on their way through the array
  // --------------------------------------------------------------------------
  typedef struct packed {
    slot_row_addr_t    row;
    logic              new_prb;
    logic              job_last;
    logic signed [7:0] chan_store_exp;
  } mf_group_t;

endpackage
