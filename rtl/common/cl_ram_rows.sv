// Address split of one port of a RAM tiled from macros: the macro address,
// the macro row and an enable for each row
`include "cl_assert.svh"

module cl_ram_rows #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned ROWS = 1,
  parameter int unsigned TILE_ADDR_BITS = 6,
  localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned RowBits = (ROWS > 1) ? $clog2(ROWS) : 1
) (
  input  logic                      en_i,
  input  logic [      AddrBits-1:0] addr_i,
  output logic [TILE_ADDR_BITS-1:0] tile_addr_o,
  output logic [       RowBits-1:0] row_o,
  output logic [          ROWS-1:0] row_en_o
);

  logic [RowBits+TILE_ADDR_BITS-1:0] addr_full;

  assign addr_full = (RowBits + TILE_ADDR_BITS)'(addr_i);
  assign tile_addr_o = addr_full[TILE_ADDR_BITS-1:0];
  assign row_o = addr_full[RowBits+TILE_ADDR_BITS-1:TILE_ADDR_BITS];

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    assign row_en_o[r] = en_i && (row_o == RowBits'(r));
  end

  `CL_ASSERT_INIT(cl_ram_rows_cover_depth, (ROWS << TILE_ADDR_BITS) >= DEPTH)

endmodule
