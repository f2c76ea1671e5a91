// ============================================================================
// zm_inv_pkg.sv : inverter payloads, slot format and arithmetic helpers
// ============================================================================

package zm_inv_pkg;

  import zm_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned SlotWidth = 32;
  localparam int unsigned WideWidth = 34;
  localparam int unsigned ShiftWidth = 8;
  localparam int unsigned RecipLatency = 10;
  localparam int unsigned RsqrtLatency = 14;
  localparam int unsigned GuardShift = 4;
  localparam int unsigned ResidFrac = 24;
  localparam int unsigned SlotFrac = 16;
  localparam int unsigned FactorWidth = 3;
  localparam int unsigned MaxFactors = 4;
  localparam int unsigned NeumannIssueLatency = 7;

  // --------------------------------------------------------------------------
  // Payloads
  // --------------------------------------------------------------------------
  // Kind of a Neumann product, carried with its rows through an engine
  typedef struct packed {
    logic factor;
    logic first;
    logic last;
  } product_kind_t;

  typedef struct packed {
    client_e                 client;
    logic [TagWidth-1:0]     job;
    logic [GranuleWidth-1:0] granule;
    logic                    slot_buf;
  } inv_tag_t;

  // One beat is one row p of the upper triangle, entry (p, q) in lane q
  // The mode fields lead so that the exact-mode fields keep their bit positions
  typedef struct packed {
    inv_mode_e                 inv_mode;
    logic [FactorWidth-1:0]    neumann_factors;
    inv_tag_t                  tag;
    logic [LayerCntWidth-1:0]  num_layers;
    logic signed [7:0]         gram_exp;
    ufloat_t                   diag_load;
    logic [MaxLayer-1:0][15:0] layer_scale;
    cplx16_t [MaxLayer-1:0]    gram_row;
  } inv_req_t;

  // One beat is one row p of X, rows leave from the last layer down to 0
  typedef struct packed {
    logic                     fallback;
    inv_tag_t                 tag;
    logic [LayerWidth-1:0]    row;
    logic signed [7:0]        row_exp;
    ufloat_t                  diag;
    logic [LayerCntWidth-1:0] singular_count;
    logic                     ill_conditioned;
    ufloat_t                  residual;
    cplx16_t [MaxLayer-1:0]   x_row;
  } inv_resp_t;

  typedef struct packed {
    logic signed [SlotWidth-1:0] im;
    logic signed [SlotWidth-1:0] re;
  } slot_t;

  typedef logic signed [WideWidth-1:0] wide_t;
  typedef logic signed [ShiftWidth-1:0] shift_t;

  localparam logic signed [2*WideWidth+1:0] StepMax = (2*WideWidth+2)'((70'sd1 <<< WideWidth) - 1);
  localparam logic signed [2*WideWidth+1:0] StepMin = -((70'sd1 <<< WideWidth));

  // --------------------------------------------------------------------------
  // Bit counting
  // --------------------------------------------------------------------------
  function automatic logic [5:0] msb_index(logic [WideWidth-1:0] value);
    msb_index = '0;
    for (int i = 0; i < WideWidth; i++) begin
      if (value[i]) begin
        msb_index = 6'(i);
      end
    end
  endfunction

  // Width of the shortest two's complement field that holds value
  function automatic logic [5:0] signed_bits(wide_t value);
    logic [WideWidth-1:0] folded;
    folded = value[WideWidth-1] ? ~value : value;
    signed_bits = (folded == '0) ? 6'd1 : msb_index(folded) + 6'd2;
  endfunction

  // --------------------------------------------------------------------------
  // Scaling by 2^ls with round-half-up, in two pipeline steps
  // --------------------------------------------------------------------------
  // The first step keeps one extra fraction bit and clamps to WideWidth + 1
  // bits, which never changes a result that is later saturated to 32 bits.
  function automatic logic signed [WideWidth:0] scale_step(wide_t value, shift_t ls);
    logic signed [2*WideWidth+1:0] shifted;
    shift_t                        amount;
    if (ls >= 0) begin
      amount  = (ls > 31) ? shift_t'(32) : ls + shift_t'(1);
      shifted = (2 * WideWidth + 2)'(value) <<< amount;
    end else begin
      amount  = (ls < -40) ? shift_t'(39) : -ls - shift_t'(1);
      shifted = (2 * WideWidth + 2)'(value) >>> amount;
    end
    if (shifted > StepMax) begin
      scale_step = StepMax[WideWidth:0];
    end else if (shifted < StepMin) begin
      scale_step = StepMin[WideWidth:0];
    end else begin
      scale_step = shifted[WideWidth:0];
    end
  endfunction

  function automatic logic signed [31:0] round_sat32(logic signed [WideWidth:0] half);
    logic signed [WideWidth:0] rounded;
    rounded = (half + (WideWidth + 1)'(1)) >>> 1;
    if (rounded > (WideWidth + 1)'(32'sh7fff_ffff)) begin
      round_sat32 = 32'sh7fff_ffff;
    end else if (rounded < -(WideWidth + 1)'(33'sh0_8000_0000)) begin
      round_sat32 = 32'sh8000_0000;
    end else begin
      round_sat32 = rounded[31:0];
    end
  endfunction

  // Saturates to the symmetric range so that a later conjugate cannot wrap
  function automatic logic signed [15:0] round_sat16(logic signed [WideWidth:0] half);
    logic signed [WideWidth:0] rounded;
    rounded = (half + (WideWidth + 1)'(1)) >>> 1;
    if (rounded > (WideWidth + 1)'(32767)) begin
      round_sat16 = 16'sh7fff;
    end else if (rounded < -(WideWidth + 1)'(32767)) begin
      round_sat16 = -16'sh7fff;
    end else begin
      round_sat16 = rounded[15:0];
    end
  endfunction

  function automatic logic signed [31:0] sat32(logic signed [WideWidth-1:0] value);
    if (value > WideWidth'(32'sh7fff_ffff)) begin
      sat32 = 32'sh7fff_ffff;
    end else if (value < -WideWidth'(33'sh0_8000_0000)) begin
      sat32 = 32'sh8000_0000;
    end else begin
      sat32 = value[31:0];
    end
  endfunction

endpackage
