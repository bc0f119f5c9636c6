// RAM macro table
package mcx_ram_macro_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FlopBitsMax = 4096;

  // Macro outline and keep-out, in units of 10 nm
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } macro_t;

  // Keep-out added on every side when macros are compared. It stands for the placement halo plus a
  // routing channel, so a few large macros win over many small ones of the same bit density.
  localparam longint unsigned MacroMargin = 400;

  // Single-port macros
  localparam int unsigned Sp128x64 = 0;
  localparam int unsigned Sp2048x39 = 1;
  localparam int unsigned Sp256x256 = 2;
  localparam int unsigned Sp256x32 = 3;
  localparam int unsigned Sp256x34 = 4;
  localparam int unsigned Sp64x21 = 5;
  localparam int unsigned Sp64x25 = 6;
  localparam int unsigned Sp64x256 = 7;
  localparam int unsigned Sp64x28 = 8;
  localparam int unsigned SpKinds = 9;

  // 1R1W macros. fakeregfile_128x64 is left out because its supply stripes run 24 nm from its
  // signal pins, which the router cannot reach without DRC violations.
  localparam int unsigned Rf64x64 = 0;
  localparam int unsigned Rf32x46 = 1;
  localparam int unsigned RfKinds = 2;

  function automatic macro_t sp_macro(int unsigned kind);
    macro_t macro;
    case (kind)
      Sp128x64:  macro = '{depth: 128, width: 64, size_x: 1672, size_y: 2160};
      Sp2048x39: macro = '{depth: 2048, width: 39, size_x: 2033, size_y: 16660};
      Sp256x256: macro = '{depth: 256, width: 256, size_x: 3325, size_y: 8400};
      Sp256x32:  macro = '{depth: 256, width: 32, size_x: 836, size_y: 4200};
      Sp256x34:  macro = '{depth: 256, width: 34, size_x: 893, size_y: 4200};
      Sp64x21:   macro = '{depth: 64, width: 21, size_x: 551, size_y: 1120};
      Sp64x25:   macro = '{depth: 64, width: 25, size_x: 1311, size_y: 600};
      Sp64x256:  macro = '{depth: 64, width: 256, size_x: 3325, size_y: 4680};
      default:   macro = '{depth: 64, width: 28, size_x: 1463, size_y: 600};
    endcase
    return macro;
  endfunction

  function automatic macro_t rf_macro(int unsigned kind);
    macro_t macro;
    case (kind)
      Rf32x46: macro = '{depth: 32, width: 46, size_x: 608, size_y: 1680};
      default: macro = '{depth: 64, width: 64, size_x: 836, size_y: 2800};
    endcase
    return macro;
  endfunction

  function automatic int unsigned ceil_div(int unsigned dividend, int unsigned divisor);
    return (dividend + divisor - 1) / divisor;
  endfunction

  function automatic longint unsigned tiled_cost(macro_t macro, int unsigned depth,
                                                 int unsigned width);
    longint unsigned tiles;
    tiles = longint'(ceil_div(depth, macro.depth)) * longint'(ceil_div(width, macro.width));
    return tiles * (longint'(macro.size_x) + 2 * MacroMargin) *
        (longint'(macro.size_y) + 2 * MacroMargin);
  endfunction

  function automatic macro_t macro_of(bit two_port, int unsigned kind);
    return two_port ? rf_macro(kind) : sp_macro(kind);
  endfunction

  // Pick the macro of least tiled area, the first one on a tie
  function automatic int unsigned macro_pick(bit two_port, int unsigned depth, int unsigned width);
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < (two_port ? RfKinds : SpKinds); kind++) begin
      if (tiled_cost(
              macro_of(two_port, kind), depth, width
          ) < tiled_cost(
              macro_of(two_port, best), depth, width
          )) begin
        best = kind;
      end
    end
    return best;
  endfunction

endpackage
