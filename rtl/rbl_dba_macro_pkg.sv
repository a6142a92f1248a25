// Memory macros of the ASAP7 kit that the RAM wrappers tile
package rbl_dba_macro_pkg;

  // Arrays up to this size are built from flops
  localparam int FLOP_BITS_MAX = 4096;

  // Kept clear around every macro by placement, in nm per side
  localparam longint HALO_NM = 2000;

  // One-port fakeram7 macros, no write mask
  localparam int RAM_1P_KINDS = 9;

  function automatic int ram_1p_depth(input int kind);
    case (kind)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int ram_1p_width(input int kind);
    case (kind)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  // Outline in nm, from the kit's abstracts
  function automatic longint ram_1p_x_nm(input int kind);
    case (kind)
      0: return 5510;
      1: return 13110;
      2: return 14630;
      3: return 33250;
      4: return 16720;
      5: return 8360;
      6: return 8930;
      7: return 33250;
      default: return 20330;
    endcase
  endfunction

  function automatic longint ram_1p_y_nm(input int kind);
    case (kind)
      0: return 11200;
      1, 2: return 6000;
      3: return 46800;
      4: return 21600;
      5, 6: return 42000;
      7: return 84000;
      default: return 166600;
    endcase
  endfunction

  // Two-port fakeregfile macros, one read and one write port with a bit mask
  localparam int RAM_1R1W_KINDS = 3;

  function automatic int ram_1r1w_depth(input int kind);
    case (kind)
      0: return 32;
      1: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int ram_1r1w_width(input int kind);
    case (kind)
      0: return 46;
      default: return 64;
    endcase
  endfunction

  function automatic longint ram_1r1w_x_nm(input int kind);
    case (kind)
      0: return 6080;
      default: return 8360;
    endcase
  endfunction

  function automatic longint ram_1r1w_y_nm(input int kind);
    case (kind)
      0: return 16800;
      1: return 28000;
      default: return 33600;
    endcase
  endfunction

  function automatic longint ceil_div(input longint value, input longint step);
    return (value + step - 1) / step;
  endfunction

  // Area of a tiling with the halo counted, so that a few large macros win over
  // many small ones of nearly the same bit area
  function automatic longint tiling_cost(input int depth, input int width, input int macro_depth,
                                         input int macro_width, input longint x_nm,
                                         input longint y_nm);
    longint tiles;
    tiles = ceil_div(longint'(depth), longint'(macro_depth)) *
        ceil_div(longint'(width), longint'(macro_width));
    return tiles * (x_nm + 2 * HALO_NM) * (y_nm + 2 * HALO_NM);
  endfunction

  function automatic int ram_1p_kind(input int depth, input int width);
    int best;
    longint best_cost;
    longint cost;
    best = 0;
    best_cost = 0;
    for (int kind = 0; kind < RAM_1P_KINDS; kind++) begin
      cost = tiling_cost(depth, width, ram_1p_depth(kind), ram_1p_width(kind), ram_1p_x_nm(kind),
                         ram_1p_y_nm(kind));
      if (kind == 0 || cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int ram_1r1w_kind(input int depth, input int width);
    int best;
    longint best_cost;
    longint cost;
    best = 0;
    best_cost = 0;
    for (int kind = 0; kind < RAM_1R1W_KINDS; kind++) begin
      cost = tiling_cost(
          depth,
          width,
          ram_1r1w_depth(
              kind
          ),
          ram_1r1w_width(
              kind
          ),
          ram_1r1w_x_nm(
              kind
          ),
          ram_1r1w_y_nm(
              kind)
      );
      if (kind == 0 || cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
