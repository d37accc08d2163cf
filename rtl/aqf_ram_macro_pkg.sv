// ASAP7 macro shapes and the tiling choice of the RAM wrappers

package aqf_ram_macro_pkg;

  localparam int unsigned Kinds1p = 15;
  localparam int unsigned Kinds2p = 3;

  // One-port macros, depth and width by kind
  function automatic int unsigned depth_1p(int unsigned kind);
    case (kind)
      0: return 2048;
      1: return 256;
      2: return 64;
      3: return 256;
      4: return 256;
      5: return 128;
      6: return 64;
      7: return 64;
      8: return 64;
      9: return 256;
      10: return 256;
      11: return 512;
      12: return 64;
      13: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned width_1p(int unsigned kind);
    case (kind)
      0: return 39;
      1: return 256;
      2: return 256;
      3: return 32;
      4: return 34;
      5: return 64;
      6: return 21;
      7: return 25;
      8: return 28;
      9: return 128;
      10: return 64;
      11: return 8;
      12: return 20;
      13: return 22;
      default: return 46;
    endcase
  endfunction

  // Register files, one read and one write port
  function automatic int unsigned depth_2p(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned width_2p(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  // Cost of a tiling, in macro bits plus a fixed charge per macro
  function automatic longint unsigned tiling_cost(int unsigned depth, int unsigned width,
                                                  int unsigned macro_depth,
                                                  int unsigned macro_width);
    int unsigned rows;
    int unsigned cols;
    int unsigned bits;
    rows = (depth + macro_depth - 1) / macro_depth;
    cols = (width + macro_width - 1) / macro_width;
    bits = macro_depth * macro_width + 32'd4096;
    return longint'(rows) * longint'(cols) * longint'(bits);
  endfunction

  function automatic int unsigned best_1p(int unsigned depth, int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    best = 0;
    best_cost = tiling_cost(depth, width, depth_1p(0), width_1p(0));
    for (int unsigned kind = 1; kind < Kinds1p; kind++) begin
      if (tiling_cost(depth, width, depth_1p(kind), width_1p(kind)) < best_cost) begin
        best = kind;
        best_cost = tiling_cost(depth, width, depth_1p(kind), width_1p(kind));
      end
    end
    return best;
  endfunction

  function automatic int unsigned best_2p(int unsigned depth, int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    best = 0;
    best_cost = tiling_cost(depth, width, depth_2p(0), width_2p(0));
    for (int unsigned kind = 1; kind < Kinds2p; kind++) begin
      if (tiling_cost(depth, width, depth_2p(kind), width_2p(kind)) < best_cost) begin
        best = kind;
        best_cost = tiling_cost(depth, width, depth_2p(kind), width_2p(kind));
      end
    end
    return best;
  endfunction

endpackage
