package vx_macro_pkg;

  // arrays of this size and above map to macros
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  localparam int unsigned HALO_NM = 2000;
  localparam int unsigned NUM_RAM_SHAPES = 8;
  localparam int unsigned NUM_REGFILE_SHAPES = 3;

  typedef enum logic {
    MACRO_RAM,
    MACRO_REGFILE
  } macro_kind_e;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x_nm;
    int unsigned size_y_nm;
  } shape_t;

  // single-port fakeram macros, in the order of vx_ram_sp's instances
  function automatic shape_t ram_shape(int unsigned index);
    case (index)
      0: return '{depth: 512, width: 8, size_x_nm: 4180, size_y_nm: 42000};
      1: return '{depth: 256, width: 64, size_x_nm: 16720, size_y_nm: 42000};
      2: return '{depth: 256, width: 128, size_x_nm: 16720, size_y_nm: 84000};
      3: return '{depth: 64, width: 22, size_x_nm: 5890, size_y_nm: 11200};
      4: return '{depth: 32, width: 46, size_x_nm: 6080, size_y_nm: 11200};
      5: return '{depth: 256, width: 32, size_x_nm: 8360, size_y_nm: 42000};
      6: return '{depth: 256, width: 256, size_x_nm: 33250, size_y_nm: 84000};
      default: return '{depth: 2048, width: 39, size_x_nm: 20330, size_y_nm: 166600};
    endcase
  endfunction

  // 1R1W fakeregfile macros, in the order of vx_regfile_1r1w's instances
  function automatic shape_t regfile_shape(int unsigned index);
    case (index)
      0: return '{depth: 32, width: 46, size_x_nm: 6080, size_y_nm: 16800};
      1: return '{depth: 64, width: 64, size_x_nm: 8360, size_y_nm: 28000};
      default: return '{depth: 128, width: 64, size_x_nm: 8360, size_y_nm: 33600};
    endcase
  endfunction

  function automatic shape_t macro_shape(macro_kind_e kind, int unsigned index);
    return (kind == MACRO_RAM) ? ram_shape(index) : regfile_shape(index);
  endfunction

  function automatic int unsigned num_shapes(macro_kind_e kind);
    return (kind == MACRO_RAM) ? NUM_RAM_SHAPES : NUM_REGFILE_SHAPES;
  endfunction

  // The shape is chosen by placed area, halo included, because the halo
  // roughly doubles the footprint of the smallest macros.
  function automatic longint unsigned tiling_cost(shape_t shape, int unsigned depth,
                                                  int unsigned width);
    int unsigned tiles;
    longint unsigned area;
    tiles = ((depth + shape.depth - 1) / shape.depth) * ((width + shape.width - 1) / shape.width);
    area  = 64'(shape.size_x_nm + 2 * HALO_NM) * 64'(shape.size_y_nm + 2 * HALO_NM);
    return 64'(tiles) * area;
  endfunction

  // the first of equal costs wins
  function automatic int unsigned best_shape(macro_kind_e kind, int unsigned depth,
                                             int unsigned width);
    int unsigned best;
    longint unsigned best_cost;
    longint unsigned cost;
    best = 0;
    best_cost = tiling_cost(macro_shape(kind, 0), depth, width);
    for (int unsigned i = 1; i < num_shapes(kind); i++) begin
      cost = tiling_cost(macro_shape(kind, i), depth, width);
      if (cost < best_cost) begin
        best = i;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic bit use_macro(int unsigned depth, int unsigned width);
    return depth * width >= FLOP_LIMIT_BITS;
  endfunction

endpackage
