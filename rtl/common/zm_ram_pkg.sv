// ============================================================================
// zm_ram_pkg.sv : macro shapes and tiling choice for the RAM wrappers
// ============================================================================

package zm_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FlopLimit = 4096;

  typedef enum int unsigned {
    MACRO_FLOP        = 0,
    MACRO_RAM_256X256 = 1,
    MACRO_RAM_64X256  = 2,
    MACRO_RAM_2048X39 = 3,
    MACRO_RAM_128X64  = 4,
    MACRO_RAM_256X32  = 5,
    MACRO_FILE_128X64 = 6,
    MACRO_FILE_64X64  = 7,
    MACRO_FILE_32X46  = 8
  } macro_e;

  // --------------------------------------------------------------------------
  // Candidate ranges
  // --------------------------------------------------------------------------
  // Single-port arrays take the fakeram macros, one-read one-write arrays the
  // fakeregfile macros
  localparam macro_e SinglePortFirst = MACRO_RAM_256X256;
  localparam macro_e SinglePortLast = MACRO_RAM_256X32;
  localparam macro_e RegisterFileFirst = MACRO_FILE_128X64;
  localparam macro_e RegisterFileLast = MACRO_FILE_32X46;

  // --------------------------------------------------------------------------
  // Macro shapes
  // --------------------------------------------------------------------------
  // Footprint with the 2 um placement halo, in um^2
  function automatic int unsigned macro_cost(macro_e kind);
    case (kind)
      MACRO_RAM_256X256: return 3278;
      MACRO_RAM_64X256:  return 1892;
      MACRO_RAM_2048X39: return 4151;
      MACRO_RAM_128X64:  return 530;
      MACRO_RAM_256X32:  return 569;
      MACRO_FILE_128X64: return 465;
      MACRO_FILE_64X64:  return 396;
      MACRO_FILE_32X46:  return 210;
      default:           return 0;
    endcase
  endfunction

  // A flop array is one tile of the whole depth and width
  function automatic int unsigned macro_depth(macro_e kind, int unsigned depth);
    case (kind)
      MACRO_RAM_256X256: return 256;
      MACRO_RAM_64X256:  return 64;
      MACRO_RAM_2048X39: return 2048;
      MACRO_RAM_128X64:  return 128;
      MACRO_RAM_256X32:  return 256;
      MACRO_FILE_128X64: return 128;
      MACRO_FILE_64X64:  return 64;
      MACRO_FILE_32X46:  return 32;
      default:           return depth;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e kind, int unsigned width);
    case (kind)
      MACRO_RAM_256X256: return 256;
      MACRO_RAM_64X256:  return 256;
      MACRO_RAM_2048X39: return 39;
      MACRO_RAM_128X64:  return 64;
      MACRO_RAM_256X32:  return 32;
      MACRO_FILE_128X64: return 64;
      MACRO_FILE_64X64:  return 64;
      MACRO_FILE_32X46:  return 46;
      default:           return width;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Tiling
  // --------------------------------------------------------------------------
  function automatic int unsigned tile_rows(macro_e kind, int unsigned depth);
    return (depth + macro_depth(kind, depth) - 1) / macro_depth(kind, depth);
  endfunction

  function automatic int unsigned tile_cols(macro_e kind, int unsigned width);
    return (width + macro_width(kind, width) - 1) / macro_width(kind, width);
  endfunction

  // Smallest tiled footprint among first to last, the earlier macro on a tie
  function automatic macro_e pick_macro(macro_e first, macro_e last, int unsigned depth,
                                        int unsigned width);
    macro_e      best;
    int unsigned best_cost;
    int unsigned cost;
    best      = MACRO_FLOP;
    best_cost = 0;
    if (depth * width <= FlopLimit) return MACRO_FLOP;
    for (int kind = first; kind <= last; kind++) begin
      cost = macro_cost(macro_e'(kind)) * tile_rows(macro_e'(kind), depth) *
          tile_cols(macro_e'(kind), width);
      if (best == MACRO_FLOP || cost < best_cost) begin
        best      = macro_e'(kind);
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
