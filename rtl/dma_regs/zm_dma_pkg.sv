// ============================================================================
// zm_dma_pkg.sv : DMA and register unit types
// ============================================================================

package zm_dma_pkg;

  import zm_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned DescBits = DescBytes * 8;
  localparam int unsigned BeatBits = AxiDataWidth;
  localparam int unsigned NumRdClients = 6;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned RobSlots = AxiMaxReads;
  localparam int unsigned SlotWidth = $clog2(RobSlots);
  localparam int unsigned BeatAddrWidth = AxiAddrWidth - 6;
  localparam int unsigned MaxWrBursts = 16;
  localparam int unsigned WriteSource = 7;

  // --------------------------------------------------------------------------
  // Descriptor stream item
  // --------------------------------------------------------------------------
  typedef struct packed {
    status_e             status;
    logic [DescBits-1:0] desc;
  } desc_item_t;

  // --------------------------------------------------------------------------
  // AXI error report
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                    write;
    logic [2:0]              source;
    logic [1:0]              resp;
    logic [AxiAddrWidth-1:0] addr;
  } axi_err_t;

  // --------------------------------------------------------------------------
  // Ring registers as seen by a ring engine
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [BeatAddrWidth-1:0] base;
    logic [15:0]              mask;
    logic                     size_ok;
    logic [15:0]              head;
    logic [15:0]              tail;
    logic                     halted;
  } ring_view_t;

  localparam int unsigned RingUl = 0;
  localparam int unsigned RingDl = 1;
  localparam int unsigned RingCpl = 2;

endpackage
