// ib_tech_pkg: ASAP7 RAM macro shapes and the constant functions with which the RAM wrappers
// (ib_ram_sp, ib_ram_1r1w) choose a macro for an array.
// Arrays of up to FlopMaxBits bits are built from flops. Larger arrays are tiled in depth and
// width onto copies of one macro shape: the shape with the lowest estimated placed area, that is
// tiles x (macro area with a 2 um halo on every side + a fixed cost per instance for pins and
// routing). Ties go to the shape with fewer tiles. Macro sizes are taken from the platform's LEF
// files (width x height in units of 10 nm). Constants and pure functions only: no logic.
package ib_tech_pkg;

  // Arrays above this many bits are mapped to macros (the flow refuses larger flop memories).
  localparam int unsigned FlopMaxBits = 4096;

  // Halo on every side of a macro (MACRO_PLACE_HALO) and per-instance cost, in 10 nm and
  // (10 nm)^2 units.
  localparam longint unsigned MacroHalo10nm = 200;
  localparam longint unsigned MacroInstCost = 1_000_000;  // 100 um^2

  typedef struct packed {
    int unsigned depth;   // words
    int unsigned width;   // bits per word
    int unsigned size_x;  // LEF width, 10 nm
    int unsigned size_y;  // LEF height, 10 nm
  } ib_macro_shape_t;

  // One-port macros without write mask (pins clk, ce_in, we_in, addr_in, wd_in, rd_out).
  typedef enum int unsigned {
    SP_FAKERAM7_2048X39 = 0,
    SP_FAKERAM7_256X32  = 1,
    SP_FAKERAM7_256X34  = 2,
    SP_FAKERAM7_128X64  = 3,
    SP_FAKERAM7_64X21   = 4,
    SP_FAKERAM7_64X25   = 5,
    SP_FAKERAM7_64X28   = 6,
    SP_FAKERAM7_256X256 = 7,
    SP_FAKERAM7_64X256  = 8,
    SP_FAKERAM_256X128  = 9,
    SP_FAKERAM_256X64   = 10,
    SP_FAKERAM_32X46    = 11,
    SP_FAKERAM_512X8    = 12,
    SP_FAKERAM_64X20    = 13,
    SP_FAKERAM_64X22    = 14
  } ib_sp_macro_e;

  localparam int unsigned NumSpMacros = 15;

  localparam ib_macro_shape_t SpMacros[NumSpMacros] = '{
      '{depth: 2048, width: 39, size_x: 2033, size_y: 16660},
      '{depth: 256, width: 32, size_x: 836, size_y: 4200},
      '{depth: 256, width: 34, size_x: 893, size_y: 4200},
      '{depth: 128, width: 64, size_x: 1672, size_y: 2160},
      '{depth: 64, width: 21, size_x: 551, size_y: 1120},
      '{depth: 64, width: 25, size_x: 1311, size_y: 600},
      '{depth: 64, width: 28, size_x: 1463, size_y: 600},
      '{depth: 256, width: 256, size_x: 3325, size_y: 8400},
      '{depth: 64, width: 256, size_x: 3325, size_y: 4680},
      '{depth: 256, width: 128, size_x: 1672, size_y: 8400},
      '{depth: 256, width: 64, size_x: 1672, size_y: 4200},
      '{depth: 32, width: 46, size_x: 608, size_y: 1120},
      '{depth: 512, width: 8, size_x: 418, size_y: 4200},
      '{depth: 64, width: 20, size_x: 532, size_y: 1120},
      '{depth: 64, width: 22, size_x: 589, size_y: 1120}
  };

  // One-read-one-write register-file macros (pins rclk, ren_in, raddr_in, rdata_out, wclk, wen_in,
  // waddr_in, wdata_in, wmask_in).
  typedef enum int unsigned {
    RF_FAKEREGFILE_128X64 = 0,
    RF_FAKEREGFILE_32X46  = 1,
    RF_FAKEREGFILE_64X64  = 2
  } ib_rf_macro_e;

  localparam int unsigned NumRfMacros = 3;

  localparam ib_macro_shape_t RfMacros[NumRfMacros] = '{
      '{depth: 128, width: 64, size_x: 836, size_y: 3360},
      '{depth: 32, width: 46, size_x: 608, size_y: 1680},
      '{depth: 64, width: 64, size_x: 836, size_y: 2800}
  };

  function automatic int unsigned ib_ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  // Number of macro tiles needed for a depth x width array on one shape.
  function automatic int unsigned ib_tiles(int unsigned macro_depth, int unsigned macro_width,
                                           int unsigned depth, int unsigned width);
    return ib_ceil_div(depth, macro_depth) * ib_ceil_div(width, macro_width);
  endfunction

  // Estimated placed area of one macro instance, (10 nm)^2.
  function automatic longint unsigned ib_macro_cost(int unsigned size_x, int unsigned size_y);
    longint unsigned sx;
    longint unsigned sy;
    sx = longint'(size_x) + 2 * MacroHalo10nm;
    sy = longint'(size_y) + 2 * MacroHalo10nm;
    return sx * sy + MacroInstCost;
  endfunction

  // True when a depth x width array is built from macros rather than flops.
  function automatic bit ib_use_macro(int unsigned depth, int unsigned width);
    return longint'(depth) * longint'(width) > longint'(FlopMaxBits);
  endfunction

  // Index into SpMacros of the cheapest one-port shape for a depth x width array.
  function automatic int unsigned ib_sp_select(int unsigned depth, int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    int unsigned     best_tiles;
    best       = 0;
    best_tiles = ib_tiles(SpMacros[0].depth, SpMacros[0].width, depth, width);
    best_cost  = longint'(best_tiles) * ib_macro_cost(SpMacros[0].size_x, SpMacros[0].size_y);
    for (int unsigned i = 1; i < NumSpMacros; i++) begin
      int unsigned     tiles;
      longint unsigned cost;
      tiles = ib_tiles(SpMacros[i].depth, SpMacros[i].width, depth, width);
      cost  = longint'(tiles) * ib_macro_cost(SpMacros[i].size_x, SpMacros[i].size_y);
      if (cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        best       = i;
        best_cost  = cost;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  // Index into RfMacros of the cheapest register-file shape for a depth x width array.
  function automatic int unsigned ib_rf_select(int unsigned depth, int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    int unsigned     best_tiles;
    best       = 0;
    best_tiles = ib_tiles(RfMacros[0].depth, RfMacros[0].width, depth, width);
    best_cost  = longint'(best_tiles) * ib_macro_cost(RfMacros[0].size_x, RfMacros[0].size_y);
    for (int unsigned i = 1; i < NumRfMacros; i++) begin
      int unsigned     tiles;
      longint unsigned cost;
      tiles = ib_tiles(RfMacros[i].depth, RfMacros[i].width, depth, width);
      cost  = longint'(tiles) * ib_macro_cost(RfMacros[i].size_x, RfMacros[i].size_y);
      if (cost < best_cost || (cost == best_cost && tiles < best_tiles)) begin
        best       = i;
        best_cost  = cost;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

endpackage : ib_tech_pkg
