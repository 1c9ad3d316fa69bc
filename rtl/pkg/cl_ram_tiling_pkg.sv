// ASAP7 RAM macros and the tiling of the RAM wrappers' arrays onto them
package cl_ram_tiling_pkg;

  // Flop array area per bit in nm2 (make synth gives 0.74 to 0.75 um2 for the 1,984 to 3,904-bit arrays)
  localparam longint CL_RAM_FLOP_AREA_PER_BIT = 740_000;

  // The cost of a tiling is its footprint with a 2 um keep-out ring around
  // every macro, so equal bit area in fewer macros wins.
  localparam int unsigned CL_RAM_KEEP_OUT_NM = 2000;

  typedef enum logic {
    CL_RAM_ONE_PORT,
    CL_RAM_READ_WRITE
  } cl_ram_port_e;

  // Macro kind: port type, words, bits, footprint in nm
  typedef struct packed {
    cl_ram_port_e port;
    int unsigned  depth;
    int unsigned  width;
    int unsigned  size_x;
    int unsigned  size_y;
  } cl_ram_macro_t;

  // fakeram7 (one port) and fakeregfile (one read, one write) macros
  typedef enum logic [3:0] {
    CL_FAKERAM7_64X21,
    CL_FAKERAM7_64X25,
    CL_FAKERAM7_64X28,
    CL_FAKERAM7_64X256,
    CL_FAKERAM7_128X64,
    CL_FAKERAM7_256X32,
    CL_FAKERAM7_256X34,
    CL_FAKERAM7_256X256,
    CL_FAKERAM7_2048X39,
    CL_FAKEREGFILE_32X46,
    CL_FAKEREGFILE_64X64,
    CL_FAKEREGFILE_128X64,
    CL_RAM_KINDS
  } cl_ram_kind_e;

  localparam cl_ram_macro_t CL_RAM_MACROS[CL_RAM_KINDS] = '{
      '{CL_RAM_ONE_PORT, 64, 21, 5510, 11200},
      '{CL_RAM_ONE_PORT, 64, 25, 13110, 6000},
      '{CL_RAM_ONE_PORT, 64, 28, 14630, 6000},
      '{CL_RAM_ONE_PORT, 64, 256, 33250, 46800},
      '{CL_RAM_ONE_PORT, 128, 64, 16720, 21600},
      '{CL_RAM_ONE_PORT, 256, 32, 8360, 42000},
      '{CL_RAM_ONE_PORT, 256, 34, 8930, 42000},
      '{CL_RAM_ONE_PORT, 256, 256, 33250, 84000},
      '{CL_RAM_ONE_PORT, 2048, 39, 20330, 166600},
      '{CL_RAM_READ_WRITE, 32, 46, 6080, 16800},
      '{CL_RAM_READ_WRITE, 64, 64, 8360, 28000},
      '{CL_RAM_READ_WRITE, 128, 64, 8360, 33600}
  };

  function automatic int unsigned cl_ram_tiles(int unsigned depth, int unsigned width,
                                               cl_ram_kind_e kind);
    int unsigned macro_depth;
    int unsigned macro_width;
    macro_depth = CL_RAM_MACROS[kind].depth;
    macro_width = CL_RAM_MACROS[kind].width;
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  function automatic longint cl_ram_cost(int unsigned depth, int unsigned width,
                                         cl_ram_kind_e kind);
    longint tile_count;
    longint size_x;
    longint size_y;
    tile_count = longint'(cl_ram_tiles(depth, width, kind));
    size_x = longint'(CL_RAM_MACROS[kind].size_x) + longint'(2 * CL_RAM_KEEP_OUT_NM);
    size_y = longint'(CL_RAM_MACROS[kind].size_y) + longint'(2 * CL_RAM_KEEP_OUT_NM);
    return tile_count * size_x * size_y;
  endfunction

  // Cheapest macro kind of a port type for a depth x width array, the one
  // with fewer tiles on equal cost, the first listed on a full tie
  function automatic cl_ram_kind_e cl_ram_pick(int unsigned depth, int unsigned width,
                                               cl_ram_port_e port);
    cl_ram_kind_e best;
    longint       best_cost;
    int unsigned  best_tiles;
    logic         found;
    longint       kind_cost;
    int unsigned  kind_tiles;
    best = CL_FAKERAM7_64X21;
    best_cost = 0;
    best_tiles = 0;
    found = 1'b0;
    for (int unsigned kind = 0; kind < CL_RAM_KINDS; kind++) begin
      if (CL_RAM_MACROS[kind].port == port) begin
        kind_cost  = cl_ram_cost(depth, width, cl_ram_kind_e'(kind));
        kind_tiles = cl_ram_tiles(depth, width, cl_ram_kind_e'(kind));
        if (!found || kind_cost < best_cost
            || (kind_cost == best_cost && kind_tiles < best_tiles)) begin
          best = cl_ram_kind_e'(kind);
          best_cost = kind_cost;
          best_tiles = kind_tiles;
          found = 1'b1;
        end
      end
    end
    return best;
  endfunction

  // Macros only where the cheapest tiling, keep-out included, is smaller than the flops
  function automatic bit cl_ram_use_macros(int unsigned depth, int unsigned width,
                                           cl_ram_port_e port);
    longint flop_area;
    flop_area = longint'(depth) * longint'(width) * CL_RAM_FLOP_AREA_PER_BIT;
    return cl_ram_cost(depth, width, cl_ram_pick(depth, width, port)) < flop_area;
  endfunction

  // Tiling of a depth x width array onto its macro kind
  typedef struct packed {
    cl_ram_kind_e kind;
    int unsigned  tile_depth;
    int unsigned  tile_width;
    int unsigned  tile_addr_bits;
    int unsigned  rows;
    int unsigned  cols;
    int unsigned  row_bits;
    int unsigned  padded_width;
  } cl_ram_tiling_t;

  function automatic cl_ram_tiling_t cl_ram_tiling(int unsigned depth, int unsigned width,
                                                   cl_ram_port_e port);
    cl_ram_tiling_t tiling;
    tiling.kind = cl_ram_pick(depth, width, port);
    tiling.tile_depth = CL_RAM_MACROS[tiling.kind].depth;
    tiling.tile_width = CL_RAM_MACROS[tiling.kind].width;
    tiling.tile_addr_bits = $clog2(tiling.tile_depth);
    tiling.rows = (depth + tiling.tile_depth - 1) / tiling.tile_depth;
    tiling.cols = (width + tiling.tile_width - 1) / tiling.tile_width;
    tiling.row_bits = (tiling.rows > 1) ? $clog2(tiling.rows) : 1;
    tiling.padded_width = tiling.cols * tiling.tile_width;
    return tiling;
  endfunction

endpackage
