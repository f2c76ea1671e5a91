// ============================================================================
// zm_dlw_pkg.sv : downlink weight records, sizes and number helpers
// ============================================================================
package zm_dlw_pkg;
  import zm_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned NumPrbSlot = 8;
  localparam int unsigned PrbSlotWidth = $clog2(NumPrbSlot);
  localparam int unsigned NumJobSlot = 4;
  localparam int unsigned JobSlotWidth = $clog2(NumJobSlot);
  localparam int unsigned NumGramBank = 2;
  localparam int unsigned ColumnsPerCycle = 4;
  localparam int unsigned TermShift = 5;
  localparam int unsigned SumWidth = 32;
  localparam int unsigned BitsWidth = 6;
  localparam int unsigned EnergyWidth = 30;
  localparam int unsigned WideExpWidth = 12;
  localparam int unsigned OutQueueDepth = 8;
  localparam int unsigned GainShiftWidth = 7;

  typedef logic signed [WideExpWidth-1:0] wide_exp_t;

  // --------------------------------------------------------------------------
  // Job record from the scheduler
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [TagWidth-1:0]       tag;
    logic [SlotNumWidth-1:0]   slot_num;
    logic                      last_in_slot;
    logic                      aborted;
    inv_mode_e                 inv_mode;
    logic [2:0]                neumann_factors;
    logic [PrbWidth-1:0]       prb_start;
    logic [PrbWidth-1:0]       prb_count;
    logic [LayerCntWidth-1:0]  num_layers;
    ufloat_t                   alpha;
    logic signed [7:0]         chan_exp;
    logic [MaxLayer-1:0][15:0] layer_power;
    logic [AxiAddrWidth-1:0]   chan_addr;
  } dlw_job_t;

  // --------------------------------------------------------------------------
  // Done record to the scheduler
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [TagWidth-1:0]     tag;
    logic [SlotNumWidth-1:0] slot_num;
    logic                    error;
    logic [15:0]             singular_count;
    logic [15:0]             residual_count;
    logic [15:0]             fallback_count;
  } dlw_done_t;

  // --------------------------------------------------------------------------
  // One PRB in flight
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [JobSlotWidth-1:0]  job;
    logic [PrbWidth-1:0]      prb;
    logic                     first;
    logic                     last;
    logic [LayerCntWidth-1:0] num_layers;
  } prb_meta_t;

  // Complex sum of the W array
  typedef struct packed {
    logic signed [SumWidth-1:0] im;
    logic signed [SumWidth-1:0] re;
  } sum_t;

  // ufloat with an exponent of unlimited range for the norm steps
  typedef struct packed {
    wide_exp_t   exp;
    logic [15:0] mant;
  } wide_float_t;

  // --------------------------------------------------------------------------
  // Bit counting
  // --------------------------------------------------------------------------
  function automatic logic [BitsWidth-1:0] msb32(logic [31:0] value);
    msb32 = '0;
    for (int i = 0; i < 32; i++) begin
      if (value[i]) begin
        msb32 = BitsWidth'(i);
      end
    end
  endfunction

  function automatic logic [BitsWidth-1:0] signed_bits32(logic signed [31:0] value);
    logic [31:0] folded;
    folded = value[31] ? ~value : value;
    signed_bits32 = (folded == '0) ? BitsWidth'(1) : msb32(folded) + BitsWidth'(2);
  endfunction

  // --------------------------------------------------------------------------
  // ufloat helpers
  // --------------------------------------------------------------------------
  // Unsigned integer with frac fraction bits, rounded half up to 16 bits
  function automatic wide_float_t to_wide_float(logic [31:0] value, wide_exp_t frac);
    logic      [BitsWidth-1:0] top;
    logic      [         16:0] mant;
    wide_exp_t                 exponent;
    to_wide_float = '0;
    if (value != '0) begin
      top = msb32(value);
      if (top > BitsWidth'(15)) begin
        mant = 17'((33'(value >> (top - BitsWidth'(16))) + 33'd1) >> 1);
      end else begin
        mant = 17'({1'b0, value} << (BitsWidth'(15) - top));
      end
      exponent = wide_exp_t'(top) - frac;
      if (mant[16]) begin
        to_wide_float.mant = 16'h8000;
        to_wide_float.exp  = exponent + wide_exp_t'(1);
      end else begin
        to_wide_float.mant = mant[15:0];
        to_wide_float.exp  = exponent;
      end
    end
  endfunction

  // Second step of a product of two normalized mantissas
  function automatic wide_float_t product_normalize(logic [31:0] product, wide_exp_t exponent);
    logic [16:0] mant;
    wide_exp_t exp_sum;
    if (product == '0) begin
      product_normalize = '0;
    end else begin
      if (product[31]) begin
        mant    = 17'((33'(product >> 15) + 33'd1) >> 1);
        exp_sum = exponent + wide_exp_t'(1);
      end else begin
        mant    = 17'((33'(product >> 14) + 33'd1) >> 1);
        exp_sum = exponent;
      end
      if (mant[16]) begin
        mant    = 17'h08000;
        exp_sum = exp_sum + wide_exp_t'(1);
      end
      product_normalize = '{exp: exp_sum, mant: mant[15:0]};
    end
  endfunction

  // Limits of ufloat_t
  function automatic ufloat_t narrow_float(wide_float_t value);
    if (value.mant == '0 || value.exp < -wide_exp_t'(128)) begin
      narrow_float = '0;
    end else if (value.exp > wide_exp_t'(127)) begin
      narrow_float = '{exp: 8'sd127, mant: 16'hffff};
    end else begin
      narrow_float = '{exp: 8'(value.exp), mant: value.mant};
    end
  endfunction

  // Round half up by shift bits (0 to 16) and saturate to +-32767
  function automatic logic signed [15:0] round_sat16s(logic signed [31:0] value, logic [4:0] shift);
    logic signed [32:0] half;
    logic signed [32:0] rounded;
    if (shift == '0) begin
      rounded = 33'(value);
    end else begin
      half    = 33'(value) >>> (shift - 5'd1);
      rounded = (half + 33'sd1) >>> 1;
    end
    if (rounded > 33'sd32767) begin
      round_sat16s = 16'sh7fff;
    end else if (rounded < -33'sd32767) begin
      round_sat16s = -16'sh7fff;
    end else begin
      round_sat16s = rounded[15:0];
    end
  endfunction

endpackage
