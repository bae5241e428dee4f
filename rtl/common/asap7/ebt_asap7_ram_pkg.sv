// ebt_asap7_ram_pkg: macro table of the ASAP7 RAM mapping of ebt_ram_1rw and ebt_ram_1r1w.
// Function: lists the kit's single-port fakeram macros and 1R1W fakeregfile macros (word
//           width, depth, footprint from the LEF) and picks, for a Width x Depth, the macro
//           whose tile (columns x banks) has the smallest footprint including the placement
//           halo. An array over FlopMaxBits bits is always a tile; one of MacroMinBits to
//           FlopMaxBits bits is a tile when that tile takes at most two thirds of the area
//           the same bits take in flops; any other array stays in flops.
// Latency:  none (package, elaboration-time functions only).
// Handshakes: none (package).
package ebt_asap7_ram_pkg;

  // Largest array kept in flops (the flow refuses larger memories).
  localparam int unsigned FlopMaxBits = 4096;
  // Smallest array put into a macro; smaller ones stay next to their logic in flops.
  localparam int unsigned MacroMinBits = 1024;
  // Area of one bit of a flop array in nm^2: the flop the flow maps to (DFFHQx4, 0.3645 um2),
  // the enable multiplexer in front of it and its share of the read multiplexer. Measured:
  // ebt_fm of Single-25G Compact synthesized alone with its 4,096-bit mailbox in flops and
  // in one macro differs by 2,942 um2 of standard cells, 0.72 um2 per bit.
  localparam longint unsigned FlopBitNm2 = 700_000;
  // Halo added on each side of a macro when comparing footprints, in nm (MACRO_PLACE_HALO).
  localparam longint unsigned HaloNm = 2000;

  // Every macro of the kit the mapping may use.
  typedef enum int unsigned {
    FAKERAM7_64X21,
    FAKERAM7_64X25,
    FAKERAM7_64X28,
    FAKERAM7_128X64,
    FAKERAM7_256X32,
    FAKERAM7_256X34,
    FAKERAM7_2048X39,
    FAKERAM7_256X256,
    FAKERAM7_64X256,
    FAKERAM_256X128,
    FAKERAM_256X64,
    FAKERAM_32X46,
    FAKERAM_512X8,
    FAKERAM_64X20,
    FAKERAM_64X22,
    FAKEREGFILE_128X64,
    FAKEREGFILE_32X46,
    FAKEREGFILE_64X64
  } ebt_asap7_macro_e;

  localparam int unsigned NumSpMacros = 15;  // FAKERAM7_64X21 .. FAKERAM_64X22
  localparam int unsigned NumMacros = 18;

  // Word width, depth and LEF size (nm) of one macro.
  typedef struct packed {
    int unsigned width;
    int unsigned depth;
    int unsigned size_x_nm;
    int unsigned size_y_nm;
  } ebt_asap7_macro_t;

  function automatic ebt_asap7_macro_t macro_info(ebt_asap7_macro_e m);
    ebt_asap7_macro_t info;
    case (m)
      FAKERAM7_64X21:     info = '{width: 21, depth: 64, size_x_nm: 5510, size_y_nm: 11200};
      FAKERAM7_64X25:     info = '{width: 25, depth: 64, size_x_nm: 13110, size_y_nm: 6000};
      FAKERAM7_64X28:     info = '{width: 28, depth: 64, size_x_nm: 14630, size_y_nm: 6000};
      FAKERAM7_128X64:    info = '{width: 64, depth: 128, size_x_nm: 16720, size_y_nm: 21600};
      FAKERAM7_256X32:    info = '{width: 32, depth: 256, size_x_nm: 8360, size_y_nm: 42000};
      FAKERAM7_256X34:    info = '{width: 34, depth: 256, size_x_nm: 8930, size_y_nm: 42000};
      FAKERAM7_2048X39:   info = '{width: 39, depth: 2048, size_x_nm: 20330, size_y_nm: 166600};
      FAKERAM7_256X256:   info = '{width: 256, depth: 256, size_x_nm: 33250, size_y_nm: 84000};
      FAKERAM7_64X256:    info = '{width: 256, depth: 64, size_x_nm: 33250, size_y_nm: 46800};
      FAKERAM_256X128:    info = '{width: 128, depth: 256, size_x_nm: 16720, size_y_nm: 84000};
      FAKERAM_256X64:     info = '{width: 64, depth: 256, size_x_nm: 16720, size_y_nm: 42000};
      FAKERAM_32X46:      info = '{width: 46, depth: 32, size_x_nm: 6080, size_y_nm: 11200};
      FAKERAM_512X8:      info = '{width: 8, depth: 512, size_x_nm: 4180, size_y_nm: 42000};
      FAKERAM_64X20:      info = '{width: 20, depth: 64, size_x_nm: 5320, size_y_nm: 11200};
      FAKERAM_64X22:      info = '{width: 22, depth: 64, size_x_nm: 5890, size_y_nm: 11200};
      FAKEREGFILE_128X64: info = '{width: 64, depth: 128, size_x_nm: 8360, size_y_nm: 33600};
      FAKEREGFILE_32X46:  info = '{width: 46, depth: 32, size_x_nm: 6080, size_y_nm: 16800};
      default:            info = '{width: 64, depth: 64, size_x_nm: 8360, size_y_nm: 28000};
    endcase
    return info;
  endfunction

  // Number of items of size b needed to cover a (constants only).
  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  // Footprint in nm^2 (with halo) of the tile of macro m covering width x depth.
  function automatic longint unsigned tile_cost(ebt_asap7_macro_e m, int unsigned width,
                                                int unsigned depth);
    ebt_asap7_macro_t info;
    longint unsigned  count;
    info  = macro_info(m);
    count = longint'(ceil_div(width, info.width)) * longint'(ceil_div(depth, info.depth));
    return count * (longint'(info.size_x_nm) + 2 * HaloNm) *
      (longint'(info.size_y_nm) + 2 * HaloNm);
  endfunction

  // Cheapest macro of the index range [first, last] for width x depth; the first wins a tie.
  function automatic ebt_asap7_macro_e best_macro(int unsigned first, int unsigned last,
                                                  int unsigned width, int unsigned depth);
    ebt_asap7_macro_e best;
    longint unsigned  best_cost;
    best      = ebt_asap7_macro_e'(first);
    best_cost = tile_cost(best, width, depth);
    for (int unsigned i = first + 1; i <= last; i++) begin
      if (tile_cost(ebt_asap7_macro_e'(i), width, depth) < best_cost) begin
        best      = ebt_asap7_macro_e'(i);
        best_cost = tile_cost(best, width, depth);
      end
    end
    return best;
  endfunction

  // Single-port macro for an ebt_ram_1rw of width x depth.
  function automatic ebt_asap7_macro_e best_sp(int unsigned width, int unsigned depth);
    return best_macro(0, NumSpMacros - 1, width, depth);
  endfunction

  // Register-file macro for an ebt_ram_1r1w of width x depth.
  function automatic ebt_asap7_macro_e best_rf(int unsigned width, int unsigned depth);
    return best_macro(NumSpMacros, NumMacros - 1, width, depth);
  endfunction

  // Flops of width x depth: up to FlopMaxBits bits, and either under MacroMinBits or with
  // the cheapest macro tile m over two thirds of the flops' area (a macro reads 218 ps after
  // its clock and is placed with a halo, so only a clear saving is taken).
  function automatic bit keep_flops(ebt_asap7_macro_e m, int unsigned width, int unsigned depth);
    longint unsigned bits;
    bits = longint'(width) * longint'(depth);
    if (bits > longint'(FlopMaxBits)) begin
      return 1'b0;
    end
    if (bits < longint'(MacroMinBits)) begin
      return 1'b1;
    end
    return 3 * tile_cost(m, width, depth) > 2 * bits * FlopBitNm2;
  endfunction

  // Flops for an ebt_ram_1rw of width x depth.
  function automatic bit sp_flops(int unsigned width, int unsigned depth);
    return keep_flops(best_sp(width, depth), width, depth);
  endfunction

  // Flops for an ebt_ram_1r1w (or ebt_ram_1r1w_2c) of width x depth.
  function automatic bit rf_flops(int unsigned width, int unsigned depth);
    return keep_flops(best_rf(width, depth), width, depth);
  endfunction

endpackage
