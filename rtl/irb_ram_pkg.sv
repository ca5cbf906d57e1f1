// ASAP7 memory macro catalogues and the tiling rule of the RAM wrappers
package irb_ram_pkg;

  typedef enum logic {
    RAM_REGFILE,
    RAM_SRAM
  } ram_family_t;

  // Register files of irb_ram_1r1w and single-port SRAMs of irb_ram_array
  function automatic int unsigned macro_count(ram_family_t family);
    return (family == RAM_REGFILE) ? 3 : 5;
  endfunction

  function automatic int unsigned macro_depth(ram_family_t family, int unsigned kind);
    if (family == RAM_REGFILE) begin
      case (kind)
        0: return 32;
        1: return 64;
        default: return 128;
      endcase
    end
    case (kind)
      0: return 64;
      1: return 256;
      2: return 128;
      3: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_width(ram_family_t family, int unsigned kind);
    if (family == RAM_REGFILE) begin
      case (kind)
        0: return 46;
        default: return 64;
      endcase
    end
    case (kind)
      0: return 256;
      1: return 256;
      2: return 64;
      3: return 32;
      default: return 39;
    endcase
  endfunction

  // Area with the 2 um placement halo, in units of 0.01 um^2
  function automatic int unsigned macro_area(ram_family_t family, int unsigned kind);
    if (family == RAM_REGFILE) begin
      case (kind)
        0: return 20966;
        1: return 39552;
        default: return 46474;
      endcase
    end
    case (kind)
      0: return 189200;
      1: return 327800;
      2: return 53000;
      3: return 56900;
      default: return 415100;
    endcase
  endfunction

  function automatic int unsigned tiles_of(ram_family_t family, int unsigned kind,
                                           int unsigned depth, int unsigned width);
    return ((depth + macro_depth(family, kind) - 1) / macro_depth(family, kind)) *
        ((width + macro_width(family, kind) - 1) / macro_width(family, kind));
  endfunction

  function automatic int unsigned tiled_area(ram_family_t family, int unsigned kind,
                                             int unsigned depth, int unsigned width);
    return tiles_of(family, kind, depth, width) * macro_area(family, kind);
  endfunction

  // The macro whose tiling covers a depth by width array with the least area, the first on a tie
  function automatic int unsigned best_macro(ram_family_t family, int unsigned depth,
                                             int unsigned width);
    int unsigned best = 0;
    for (int unsigned kind = 1; kind < macro_count(family); kind++) begin
      if (tiled_area(family, kind, depth, width) < tiled_area(family, best, depth, width)) begin
        best = kind;
      end
    end
    return best;
  endfunction

endpackage
