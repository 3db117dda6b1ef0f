// ----------------------------------------------------------------------------
// hrs_macro_pkg.sv : ASAP7 memory macro shapes and tiling choice
// ----------------------------------------------------------------------------

package hrs_macro_pkg;

  // ==========================================================================
  // Limits
  // ==========================================================================

  // Arrays up to this size stay in flops
  localparam int FLOP_LIMIT_BITS = 4096;

  // Rows of macros behind one read mux
  localparam int SP_MAX_ROWS = 16;
  localparam int RF_MAX_ROWS = 4;

  localparam int SP_SHAPES = 15;
  localparam int RF_SHAPES = 3;

  // ==========================================================================
  // One-port macros
  // ==========================================================================

  // Areas are the Liberty cell areas in units of 0.001 um2
  function automatic int sp_depth(input int shape);
    case (shape)
      0:       return 2048;
      1:       return 256;
      2:       return 256;
      3:       return 256;
      4:       return 128;
      5:       return 64;
      6:       return 64;
      7:       return 64;
      8:       return 64;
      9:       return 256;
      10:      return 256;
      11:      return 512;
      12:      return 32;
      13:      return 64;
      14:      return 64;
      default: return 0;
    endcase
  endfunction

  function automatic int sp_width(input int shape);
    case (shape)
      0:       return 39;
      1:       return 256;
      2:       return 32;
      3:       return 34;
      4:       return 64;
      5:       return 256;
      6:       return 21;
      7:       return 25;
      8:       return 28;
      9:       return 128;
      10:      return 64;
      11:      return 8;
      12:      return 46;
      13:      return 20;
      14:      return 22;
      default: return 0;
    endcase
  endfunction

  function automatic longint sp_area(input int shape);
    case (shape)
      0:       return 3353857;
      1:       return 2751883;
      2:       return 343985;
      3:       return 365484;
      4:       return 343985;
      5:       return 1517411;
      6:       return 56435;
      7:       return 67185;
      8:       return 75247;
      9:       return 1375941;
      10:      return 687971;
      11:      return 171993;
      12:      return 61810;
      13:      return 53748;
      14:      return 59122;
      default: return 0;
    endcase
  endfunction

  // ==========================================================================
  // Register files, one read and one write port
  // ==========================================================================

  function automatic int rf_depth(input int shape);
    case (shape)
      0:       return 128;
      1:       return 64;
      2:       return 32;
      default: return 0;
    endcase
  endfunction

  function automatic int rf_width(input int shape);
    case (shape)
      0:       return 64;
      1:       return 64;
      2:       return 46;
      default: return 0;
    endcase
  endfunction

  function automatic longint rf_area(input int shape);
    case (shape)
      0:       return 275188;
      1:       return 229324;
      2:       return 82413;
      default: return 0;
    endcase
  endfunction

  // ==========================================================================
  // Tiling choice
  // ==========================================================================

  function automatic int tiles(input int size, input int tile);
    return (size + tile - 1) / tile;
  endfunction

  // Smallest total area among shapes within the row limit, or -1
  function automatic int sp_best_shape(input int depth, input int width);
    int     best;
    longint best_area;
    longint area;
    best = -1;
    best_area = 0;
    for (int shape = 0; shape < SP_SHAPES; shape++) begin
      area = longint'(tiles(depth, sp_depth(shape))) * longint'(tiles(width, sp_width(shape))) *
          sp_area(shape);
      if (tiles(depth, sp_depth(shape)) <= SP_MAX_ROWS && (best < 0 || area < best_area)) begin
        best = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

  function automatic int rf_best_shape(input int depth, input int width);
    int     best;
    longint best_area;
    longint area;
    best = -1;
    best_area = 0;
    for (int shape = 0; shape < RF_SHAPES; shape++) begin
      area = longint'(tiles(depth, rf_depth(shape))) * longint'(tiles(width, rf_width(shape))) *
          rf_area(shape);
      if (tiles(depth, rf_depth(shape)) <= RF_MAX_ROWS && (best < 0 || area < best_area)) begin
        best = shape;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
