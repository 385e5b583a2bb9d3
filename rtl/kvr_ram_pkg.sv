// -----------------------------------------------------------------------------
// kvr_ram_pkg.sv : ASAP7 memory macro table and tile choice
// -----------------------------------------------------------------------------

package kvr_ram_pkg;

  // ===========================================================================
  // Macro table
  // ===========================================================================

  localparam int unsigned NumMacros = 6;

  localparam int unsigned Regfile32x46 = 0;
  localparam int unsigned Regfile64x64 = 1;
  localparam int unsigned Regfile128x64 = 2;
  localparam int unsigned Ram64x25 = 3;
  localparam int unsigned Ram512x8 = 4;
  localparam int unsigned Ram2048x39 = 5;

  // Register files are 1R1W, the others single-port with no write mask
  localparam int unsigned MacroDepth[NumMacros] = '{32, 64, 128, 64, 512, 2048};
  localparam int unsigned MacroWidth[NumMacros] = '{46, 64, 64, 25, 8, 39};
  localparam bit MacroTwoPort[NumMacros] = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0};

  // LEF outlines in units of 10 nm
  localparam longint unsigned MacroSizeX[NumMacros] = '{608, 836, 836, 1311, 418, 2033};
  localparam longint unsigned MacroSizeY[NumMacros] = '{1680, 2800, 3360, 600, 4200, 16660};

  // Placement halo on each side, as set in the flow
  localparam longint unsigned MacroHalo = 200;

  // Arrays above this size are tiled from macros
  localparam int unsigned MaxFlopBits = 4096;

  // ===========================================================================
  // Tile choice
  // ===========================================================================

  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // Smallest placed area including halos, the first macro winning a tie
  function automatic int unsigned select_macro(int unsigned depth, int unsigned width,
                                               bit two_port);
    int unsigned best;
    longint unsigned best_cost;
    longint unsigned tiles;
    longint unsigned cost;
    best = NumMacros;
    best_cost = '1;
    for (int unsigned macro = 0; macro < NumMacros; macro++) begin
      tiles = longint'(ceil_div(depth, MacroDepth[macro])) * ceil_div(width, MacroWidth[macro]);
      cost  = tiles * (MacroSizeX[macro] + 2 * MacroHalo) * (MacroSizeY[macro] + 2 * MacroHalo);
      if ((MacroTwoPort[macro] || !two_port) && cost < best_cost) begin
        best = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
