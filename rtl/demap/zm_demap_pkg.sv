// ============================================================================
// zm_demap_pkg.sv : demapper constants, level tables and records
// ============================================================================

package zm_demap_pkg;

  import zm_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned Lanes = 2;
  localparam int unsigned BitsPerSym = 8;
  localparam int unsigned BufWords = MaxDftSize * BitsPerSym * LlrWidth / AxisWidth;
  localparam int unsigned BufDepth = 2 * BufWords;
  localparam int unsigned BufAddrWidth = $clog2(BufDepth);
  localparam int unsigned WordCntWidth = $clog2(BufWords + 1);
  localparam int unsigned LlrLatency = 10;
  localparam int unsigned SoftLatency = 20;
  localparam int unsigned SoftFifoDepth = 40;
  localparam int unsigned OutFifoDepth = 4;
  localparam int unsigned DescDepth = 2 * MaxLayer;
  localparam int unsigned DescCntWidth = $clog2(DescDepth + 1);
  localparam int unsigned DeltaEntries = 1 << (TagWidth + LayerWidth);
  localparam int unsigned DeltaKeyWidth = TagWidth + LayerWidth;
  localparam int unsigned SampleCntWidth = 16;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  typedef logic signed [LlrWidth-1:0] llr_code_t;

  typedef struct packed {
    cplx16_t [DftLanes-1:0]    mean;
    logic [DftLanes-1:0][15:0] variance;
    block_tag_t                block;
  } soft_beat_t;

  typedef struct packed {
    logic [TagWidth-1:0]    tag;
    logic [SymbolWidth-1:0] symbol;
    logic [LayerWidth-1:0]  layer;
    logic [1:0]             pass;
    ufloat_t                delta;
  } delta_rec_t;

  typedef struct packed {
    logic [TagWidth-1:0]    tag;
    logic [SymbolWidth-1:0] symbol;
    logic [LayerWidth-1:0]  layer;
    logic [1:0]             pass;
    logic [PrbWidth-1:0]    prb_count;
  } delta_key_t;

  typedef struct packed {
    logic [BufAddrWidth-1:0] start;
    logic [WordCntWidth-1:0] words;
    logic [6:0]              keep;
    llr_user_t               user;
  } block_desc_t;

  // --------------------------------------------------------------------------
  // Per-modulation constants (index = Qm/2 - 1)
  // --------------------------------------------------------------------------
  typedef logic [1:0] mod_index_t;

  function automatic mod_index_t mod_index(modulation_e modulation);
    case (modulation)
      MOD_QAM16:  return 2'd1;
      MOD_QAM64:  return 2'd2;
      MOD_QAM256: return 2'd3;
      default:    return 2'd0;
    endcase
  endfunction

  // Block store words times 16, prb_count * 3 * Qm
  function automatic logic [13:0] block_product(logic [PrbWidth-1:0] prb_count,
                                                modulation_e modulation);
    return 14'(prb_count) * (14'(mod_index(modulation)) * 14'd6 + 14'd6);
  endfunction

  // C * 2^-q approximates sqrt(2), sqrt(10), sqrt(42), sqrt(170)
  localparam logic [15:0] ScaleC[4] = '{16'd23170, 16'd25905, 16'd26545, 16'd26703};
  localparam logic [3:0] ScaleShift[4] = '{4'd6, 4'd5, 4'd4, 4'd3};

  // K * 2^-(16+k) approximates 1/c^2
  localparam logic [15:0] InvPowerK[4] = '{16'd32768, 16'd52429, 16'd49932, 16'd49345};
  localparam logic [2:0] InvPowerExp[4] = '{3'd0, 3'd3, 3'd5, 3'd7};

  // R * 2^-(15+m) approximates 1/c, m = Qm/2
  localparam logic [15:0] InvRootR[4] = '{16'd46341, 16'd41449, 16'd40450, 16'd40211};

  // Soft levels carry 16-m fraction bits, variance sum and result shifts
  localparam logic [3:0] LevelFrac[4] = '{4'd15, 4'd14, 4'd13, 4'd12};
  localparam logic [4:0] SumShift[4] = '{5'd14, 5'd15, 5'd15, 5'd16};
  localparam logic [4:0] VarShift[4] = '{5'd16, 5'd16, 5'd16, 5'd15};

  // --------------------------------------------------------------------------
  // Gray PAM level tables
  // --------------------------------------------------------------------------
  // Level of an m-bit dimension code, bit j of the code being dimension bit j
  function automatic int pam_level(int m, int code);
    int value;
    value = 1 - 2 * ((code >> (m - 1)) & 1);
    for (int j = m - 2; j >= 0; j--) begin
      value = (1 - 2 * ((code >> j) & 1)) * ((1 << (m - 1 - j)) - value);
    end
    return value;
  endfunction

  function automatic int pam_code(int m, int level);
    for (int code = 0; code < (1 << m); code++) begin
      if (pam_level(m, code) == level) return code;
    end
    return 0;
  endfunction

  // Nearest level to a_r whose bit j is 0 (side 0) or 1 (side 1)
  function automatic int nearest_level(int m, int region, int j, int bit_value);
    int levels;
    int own;
    int candidate;
    levels = 1 << m;
    own    = 2 * region - levels + 1;
    for (int step = 0; step < levels; step++) begin
      for (int side = -1; side <= 1; side += 2) begin
        candidate = own + side * 2 * step;
        if (candidate >= -(levels - 1) && candidate <= levels - 1 && ((pam_code(
                m, candidate
            ) >> j) & 1) == bit_value) begin
          return candidate;
        end
      end
    end
    return own;
  endfunction

  // Packed entry per (modulation, bit, region): {D < 0, |D|/2 (4 b), S (6 b)}
  localparam int unsigned LevelEntryWidth = 11;
  typedef logic [4*4*16*LevelEntryWidth-1:0] level_table_t;

  function automatic level_table_t build_level_table();
    level_table_t                       table_bits;
    int                                 m;
    int                                 level0;
    int                                 level1;
    int                                 diff;
    logic         [                5:0] total;
    logic         [LevelEntryWidth-1:0] entry;
    table_bits = '0;
    for (int mod = 0; mod < 4; mod++) begin
      m = mod + 1;
      for (int j = 0; j < m; j++) begin
        for (int region = 0; region < (1 << m); region++) begin
          level0 = nearest_level(m, region, j, 0);
          level1 = nearest_level(m, region, j, 1);
          diff = level0 - level1;
          total = 6'(level0 + level1);
          entry = {diff < 0, 4'((diff < 0 ? -diff : diff) / 2), total};
          table_bits[((mod*4+j)*16+region)*LevelEntryWidth+:LevelEntryWidth] = entry;
        end
      end
    end
    return table_bits;
  endfunction

  localparam level_table_t LevelTable = build_level_table();

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic logic [4:0] lzc31(logic [30:0] value);
    for (int i = 30; i >= 0; i--) begin
      if (value[i]) return 5'(30 - i);
    end
    return 5'd31;
  endfunction

  function automatic logic [5:0] lzc32(logic [31:0] value);
    for (int i = 31; i >= 0; i--) begin
      if (value[i]) return 6'(31 - i);
    end
    return 6'd32;
  endfunction

  function automatic logic [4:0] lzc16(logic [15:0] value);
    for (int i = 15; i >= 0; i--) begin
      if (value[i]) return 5'(15 - i);
    end
    return 5'd16;
  endfunction

endpackage
