// ASAP7 RAM macros that the wrappers can tile, and the choice among them
package lip_ram_pkg;

  // Arrays of this many bits or fewer stay flops
  localparam int FLOP_BITS_MAX = 4096;

  // One-port fakeram7 macros
  localparam int SP_KINDS = 9;
  // Two-port fakeregfile macros, one read and one write port
  localparam int RF_KINDS = 3;

  // Placement halo on each side, in nm
  localparam longint HALO_NM = 2000;

  // Fixed cost of each macro for pin access and power straps, in nm^2, so
  // that a few percent of area never buys many more macros
  localparam longint TILE_OVERHEAD_NM2 = 100_000_000;

  typedef struct packed {
    int depth;
    int width;
    int size_x_nm;
    int size_y_nm;
  } macro_t;

  function automatic macro_t sp_macro(int kind);
    case (kind)
      0: return '{depth: 2048, width: 39, size_x_nm: 20330, size_y_nm: 166600};
      1: return '{depth: 256, width: 256, size_x_nm: 33250, size_y_nm: 84000};
      2: return '{depth: 256, width: 32, size_x_nm: 8360, size_y_nm: 42000};
      3: return '{depth: 256, width: 34, size_x_nm: 8930, size_y_nm: 42000};
      4: return '{depth: 128, width: 64, size_x_nm: 16720, size_y_nm: 21600};
      5: return '{depth: 64, width: 256, size_x_nm: 33250, size_y_nm: 46800};
      6: return '{depth: 64, width: 21, size_x_nm: 5510, size_y_nm: 11200};
      7: return '{depth: 64, width: 25, size_x_nm: 13110, size_y_nm: 6000};
      default: return '{depth: 64, width: 28, size_x_nm: 14630, size_y_nm: 6000};
    endcase
  endfunction

  function automatic macro_t rf_macro(int kind);
    case (kind)
      0: return '{depth: 128, width: 64, size_x_nm: 8360, size_y_nm: 33600};
      1: return '{depth: 64, width: 64, size_x_nm: 8360, size_y_nm: 28000};
      default: return '{depth: 32, width: 46, size_x_nm: 6080, size_y_nm: 16800};
    endcase
  endfunction

  function automatic int tile_cols(int macro_width, int width);
    return (width + macro_width - 1) / macro_width;
  endfunction

  function automatic int tile_rows(int macro_depth, int depth);
    return (depth + macro_depth - 1) / macro_depth;
  endfunction

  // Placed area of the tiling, halo included, in nm^2
  function automatic longint tile_cost(macro_t m, int width, int depth);
    longint x = longint'(m.size_x_nm) + 2 * HALO_NM;
    longint y = longint'(m.size_y_nm) + 2 * HALO_NM;
    return longint'(tile_cols(
        m.width, width
    ) * tile_rows(
        m.depth, depth
    )) * (x * y + TILE_OVERHEAD_NM2);
  endfunction

  function automatic int sp_pick(int width, int depth);
    int best = 0;
    for (int kind = 1; kind < SP_KINDS; kind++) begin
      if (tile_cost(sp_macro(kind), width, depth) < tile_cost(sp_macro(best), width, depth)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  function automatic int rf_pick(int width, int depth);
    int best = 0;
    for (int kind = 1; kind < RF_KINDS; kind++) begin
      if (tile_cost(rf_macro(kind), width, depth) < tile_cost(rf_macro(best), width, depth)) begin
        best = kind;
      end
    end
    return best;
  endfunction

endpackage
