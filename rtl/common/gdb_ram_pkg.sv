// -----------------------------------------------------------------------------
// gdb_ram_pkg.sv : ASAP7 memory macro choice for the RAM wrappers
// -----------------------------------------------------------------------------

package gdb_ram_pkg;

  // Arrays up to this size stay in flops. The layout configuration puts its
  // analysis history banks (4,096 bits each) and ingress delay lines on
  // macros, because as flops they would hold about 47,000 cells.
`ifdef GDB_REDUCED
  localparam int unsigned FlopMaxBits = 3072;
`else
  localparam int unsigned FlopMaxBits = 4096;
`endif

  // Area proxy for macro periphery, in bit cells
  localparam int unsigned MacroOverhead = 4096;

  localparam int unsigned NumSpMacros = 11;
  localparam int unsigned NumRfMacros = 3;

  // Single-port fakeram shapes
  function automatic int unsigned sp_depth(input int unsigned index);
    case (index)
      0:       return 2048;
      1:       return 256;
      2:       return 256;
      3:       return 256;
      4:       return 256;
      5:       return 256;
      6:       return 128;
      7:       return 64;
      8:       return 64;
      9:       return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned sp_width(input int unsigned index);
    case (index)
      0:       return 39;
      1:       return 256;
      2:       return 128;
      3:       return 64;
      4:       return 34;
      5:       return 32;
      6:       return 64;
      7:       return 256;
      8:       return 28;
      9:       return 25;
      default: return 21;
    endcase
  endfunction

  // Two-port fakeregfile shapes
  function automatic int unsigned rf_depth(input int unsigned index);
    case (index)
      0:       return 128;
      1:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned rf_width(input int unsigned index);
    case (index)
      0:       return 64;
      1:       return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned ceil_div(input int unsigned num, input int unsigned den);
    return (num + den - 1) / den;
  endfunction

  function automatic int unsigned tile_cost(input int unsigned depth, input int unsigned width,
                                            input int unsigned macro_depth,
                                            input int unsigned macro_width);
    int unsigned tiles;
    tiles = ceil_div(depth, macro_depth) * ceil_div(width, macro_width);
    return tiles * (macro_depth * macro_width + MacroOverhead);
  endfunction

  // Cheapest single-port macro for a depth and width
  function automatic int unsigned pick_sp(input int unsigned depth, input int unsigned width);
    int unsigned best;
    int unsigned best_cost;
    best = 0;
    best_cost = tile_cost(depth, width, sp_depth(0), sp_width(0));
    for (int unsigned index = 1; index < NumSpMacros; index++) begin
      if (tile_cost(depth, width, sp_depth(index), sp_width(index)) < best_cost) begin
        best = index;
        best_cost = tile_cost(depth, width, sp_depth(index), sp_width(index));
      end
    end
    return best;
  endfunction

  // Cheapest two-port macro for a depth and width
  function automatic int unsigned pick_rf(input int unsigned depth, input int unsigned width);
    int unsigned best;
    int unsigned best_cost;
    best = 0;
    best_cost = tile_cost(depth, width, rf_depth(0), rf_width(0));
    for (int unsigned index = 1; index < NumRfMacros; index++) begin
      if (tile_cost(depth, width, rf_depth(index), rf_width(index)) < best_cost) begin
        best = index;
        best_cost = tile_cost(depth, width, rf_depth(index), rf_width(index));
      end
    end
    return best;
  endfunction

endpackage
