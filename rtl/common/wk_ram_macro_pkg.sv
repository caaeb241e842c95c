// wk_ram_macro_pkg: table of the ASAP7 RAM macros and the rule that tiles an array from them.
// Used by wk_ram_1p and wk_ram_1r1w above FlopBitsMax bits. For each macro of the right kind the
// cost of an array is (columns x rows) x (macro footprint including the placement halo); the
// cheapest macro wins, then the one with fewer tiles, then the first in the table.
// Sizes are the macros' LEF sizes in nanometres. No logic: constants and constant functions.
package wk_ram_macro_pkg;

  // Largest array, in bits, that the wrappers build from flops (the flow's memory limit).
  localparam int unsigned FlopBitsMax = 4096;
  // Placement halo on each side of a macro, in nanometres (MACRO_PLACE_HALO of the flow).
  localparam int unsigned HaloNm = 2000;

  typedef struct packed {
    int unsigned width;      // bits per word
    int unsigned depth;      // words
    int unsigned size_x_nm;  // LEF width
    int unsigned size_y_nm;  // LEF height
  } macro_shape_t;

  // Single-port RAMs: fakeram7_* and fakeram_* (ports clk, ce_in, we_in, addr_in, wd_in, rd_out).
  typedef enum int unsigned {
    Fakeram7_64x21,
    Fakeram7_64x25,
    Fakeram7_64x28,
    Fakeram7_64x256,
    Fakeram7_128x64,
    Fakeram7_256x32,
    Fakeram7_256x34,
    Fakeram7_256x256,
    Fakeram7_2048x39,
    Fakeram_32x46,
    Fakeram_64x20,
    Fakeram_64x22,
    Fakeram_256x64,
    Fakeram_256x128,
    Fakeram_512x8
  } ram_1p_macro_e;

  localparam int unsigned NumRam1pMacros = 15;

  // In the order of ram_1p_macro_e.
  localparam macro_shape_t Ram1pShapes[NumRam1pMacros] = '{
      '{width: 21, depth: 64, size_x_nm: 5510, size_y_nm: 11200},
      '{width: 25, depth: 64, size_x_nm: 13110, size_y_nm: 6000},
      '{width: 28, depth: 64, size_x_nm: 14630, size_y_nm: 6000},
      '{width: 256, depth: 64, size_x_nm: 33250, size_y_nm: 46800},
      '{width: 64, depth: 128, size_x_nm: 16720, size_y_nm: 21600},
      '{width: 32, depth: 256, size_x_nm: 8360, size_y_nm: 42000},
      '{width: 34, depth: 256, size_x_nm: 8930, size_y_nm: 42000},
      '{width: 256, depth: 256, size_x_nm: 33250, size_y_nm: 84000},
      '{width: 39, depth: 2048, size_x_nm: 20330, size_y_nm: 166600},
      '{width: 46, depth: 32, size_x_nm: 6080, size_y_nm: 11200},
      '{width: 20, depth: 64, size_x_nm: 5320, size_y_nm: 11200},
      '{width: 22, depth: 64, size_x_nm: 5890, size_y_nm: 11200},
      '{width: 64, depth: 256, size_x_nm: 16720, size_y_nm: 42000},
      '{width: 128, depth: 256, size_x_nm: 16720, size_y_nm: 84000},
      '{width: 8, depth: 512, size_x_nm: 4180, size_y_nm: 42000}
  };

  // Register files with one read and one write port: fakeregfile_* (ports rclk, ren_in,
  // raddr_in, rdata_out, wclk, wen_in, waddr_in, wdata_in, wmask_in).
  typedef enum int unsigned {
    Fakeregfile_32x46,
    Fakeregfile_64x64,
    Fakeregfile_128x64
  } ram_1r1w_macro_e;

  localparam int unsigned NumRam1r1wMacros = 3;

  // In the order of ram_1r1w_macro_e.
  localparam macro_shape_t Ram1r1wShapes[NumRam1r1wMacros] = '{
      '{width: 46, depth: 32, size_x_nm: 6080, size_y_nm: 16800},
      '{width: 64, depth: 64, size_x_nm: 8360, size_y_nm: 28000},
      '{width: 64, depth: 128, size_x_nm: 8360, size_y_nm: 33600}
  };

  // True when an array of this size is built from flops rather than macros.
  function automatic bit flop_array(int unsigned width, int unsigned depth);
    return width * depth <= FlopBitsMax;
  endfunction

  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  function automatic int unsigned tile_count(int unsigned macro_width, int unsigned macro_depth,
                                             int unsigned width, int unsigned depth);
    return ceil_div(width, macro_width) * ceil_div(depth, macro_depth);
  endfunction

  // Area of an array built from this macro, in square nanometres, halo included.
  function automatic longint unsigned tiling_cost(macro_shape_t shape, int unsigned width,
                                                  int unsigned depth);
    longint unsigned size_x;
    longint unsigned size_y;
    size_x = longint'(shape.size_x_nm) + 2 * longint'(HaloNm);
    size_y = longint'(shape.size_y_nm) + 2 * longint'(HaloNm);
    return size_x * size_y * longint'(tile_count(shape.width, shape.depth, width, depth));
  endfunction

  // True when macro a tiles the array better than macro b.
  function automatic bit better_tiling(macro_shape_t a, macro_shape_t b, int unsigned width,
                                       int unsigned depth);
    if (tiling_cost(a, width, depth) != tiling_cost(b, width, depth)) begin
      return tiling_cost(a, width, depth) < tiling_cost(b, width, depth);
    end
    return tile_count(a.width, a.depth, width, depth) < tile_count(b.width, b.depth, width, depth);
  endfunction

  function automatic ram_1p_macro_e pick_1p(int unsigned width, int unsigned depth);
    int unsigned best;
    best = 0;
    for (int unsigned i = 1; i < NumRam1pMacros; i++) begin
      if (better_tiling(Ram1pShapes[i], Ram1pShapes[best], width, depth)) best = i;
    end
    return ram_1p_macro_e'(best);
  endfunction

  function automatic ram_1r1w_macro_e pick_1r1w(int unsigned width, int unsigned depth);
    int unsigned best;
    best = 0;
    for (int unsigned i = 1; i < NumRam1r1wMacros; i++) begin
      if (better_tiling(Ram1r1wShapes[i], Ram1r1wShapes[best], width, depth)) best = i;
    end
    return ram_1r1w_macro_e'(best);
  endfunction

endpackage
