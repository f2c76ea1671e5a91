// ============================================================================
// zm_dft_pkg.sv : zm_dft widths and records
// ============================================================================

package zm_dft_pkg;

  import zm_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes and stores
  // --------------------------------------------------------------------------
  localparam int unsigned NumSlots = 6;
  localparam int unsigned MaxRadix = 5;
  localparam int unsigned SizeIdxWidth = 6;
  localparam int unsigned QuarterWidth = 10;
  localparam int unsigned WordDepth = 2560;
  localparam int unsigned WordAddrWidth = 12;
  localparam int unsigned SampleDepth = 10240;
  localparam int unsigned BankRows = SampleDepth / 8;
  localparam int unsigned SampleWidth = 14;
  localparam int unsigned QueueDepth = 512;
  localparam int unsigned GuardBits = 3;
  localparam int unsigned ExpWidth = 8;
  localparam int unsigned LaneWidth = DftLanes * CplxWidth;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  // Twiddle exponent split by the Chinese remainder theorem
  typedef struct packed {
    logic [9:0] pow2;
    logic [9:0] pow3;
    logic [6:0] pow5;
  } crt_t;

  // Block record carried from store to store
  typedef struct packed {
    logic [SizeIdxWidth-1:0]    size;
    logic                       inverse;
    block_tag_t                 block;
    logic signed [ExpWidth-1:0] exponent;
  } dft_info_t;

  typedef cplx16_t [DftLanes-1:0] lanes_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic crt_t crt_add(input crt_t a, input crt_t b);
    crt_t        sum;
    logic [10:0] pow3;
    logic [ 7:0] pow5;
    sum.pow2 = a.pow2 + b.pow2;
    pow3     = 11'(a.pow3) + 11'(b.pow3);
    pow5     = 8'(a.pow5) + 8'(b.pow5);
    sum.pow3 = (pow3 >= 11'd729) ? 10'(pow3 - 11'd729) : pow3[9:0];
    sum.pow5 = (pow5 >= 8'd125) ? 7'(pow5 - 8'd125) : pow5[6:0];
    return sum;
  endfunction

  // Block normalization, rounding half to even on right shifts
  function automatic logic signed [IqWidth-1:0] normalize(input logic signed [IqWidth-1:0] value,
                                                          input logic signed [4:0] shift);
    logic signed [IqWidth-1:0] floor_value;
    logic        [        2:0] right;
    logic        [        3:0] remainder;
    logic        [        3:0] half;
    if (shift >= 0) return value <<< shift;
    right       = 3'(-shift);
    floor_value = value >>> right;
    remainder   = 4'(value) & ((4'd1 << right) - 4'd1);
    half        = 4'd1 << (right - 3'd1);
    if (remainder > half || (remainder == half && floor_value[0])) return floor_value + 1'b1;
    return floor_value;
  endfunction

  // Word address inside a ring of WordDepth words
  function automatic logic [WordAddrWidth-1:0] word_wrap(input logic [WordAddrWidth:0] sum);
    if (sum >= (WordAddrWidth + 1)'(WordDepth))
      return WordAddrWidth'(sum - (WordAddrWidth + 1)'(WordDepth));
    return sum[WordAddrWidth-1:0];
  endfunction

  function automatic cplx16_t conjugate(input cplx16_t value);
    cplx16_t result;
    result.re = value.re;
    result.im = -value.im;
    return result;
  endfunction

endpackage
