// One-port RAM wrapper, read latency one cycle
//
// With CL_ASAP7_MACROS defined, an array is built from ASAP7 fakeram7 macros
// tiled in depth and width wherever that takes less area than flops. The
// macro with the smallest tiled footprint is chosen at elaboration. With
// macros, rdata_o is defined only in the cycle after a read.
`include "cl_assert.svh"

module cl_ram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk_i,
    input  logic                req_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   WIDTH-1:0] wdata_i,
    output logic [   WIDTH-1:0] rdata_o
);

`ifdef CL_ASAP7_MACROS
  localparam bit UseMacros = cl_ram_tiling_pkg::cl_ram_use_macros(
      DEPTH, WIDTH, cl_ram_tiling_pkg::CL_RAM_ONE_PORT
  );
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flop

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end

`ifdef CL_ASAP7_MACROS
  if (UseMacros) begin : g_macro

    localparam cl_ram_tiling_pkg::cl_ram_tiling_t Tiling = cl_ram_tiling_pkg::cl_ram_tiling(
        DEPTH, WIDTH, cl_ram_tiling_pkg::CL_RAM_ONE_PORT
    );
    localparam int unsigned TileWidth = Tiling.tile_width;
    localparam int unsigned TileAddrBits = Tiling.tile_addr_bits;
    localparam int unsigned Rows = Tiling.rows;
    localparam int unsigned Cols = Tiling.cols;
    localparam int unsigned RowBits = Tiling.row_bits;
    localparam int unsigned PaddedWidth = Tiling.padded_width;

    logic [RowBits+TileAddrBits-1:0]                  addr_full;
    logic [        TileAddrBits-1:0]                  tile_addr;
    logic [             RowBits-1:0]                  row;
    logic [                Rows-1:0]                  row_ce;
    logic [         PaddedWidth-1:0]                  wdata_padded;
    logic [                Rows-1:0][PaddedWidth-1:0] row_rdata;

    // Pad bits of the last macro column are read and dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [         PaddedWidth-1:0]                  rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    assign addr_full = (RowBits + TileAddrBits)'(addr_i);
    assign tile_addr = addr_full[TileAddrBits-1:0];
    assign row = addr_full[RowBits+TileAddrBits-1:TileAddrBits];
    assign wdata_padded = PaddedWidth'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row_ce
      assign row_ce[r] = req_i && (row == RowBits'(r));
    end

    // Macro array
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Tiling.kind == cl_ram_tiling_pkg::CL_FAKERAM7_64X21) begin : g_tile
          fakeram7_64x21 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][c*TileWidth+:TileWidth])
          );
        end else if (Tiling.kind == cl_ram_tiling_pkg::CL_FAKERAM7_64X25) begin : g_tile
          fakeram7_64x25 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][c*TileWidth+:TileWidth])
          );
        end else if (Tiling.kind == cl_ram_tiling_pkg::CL_FAKERAM7_64X28) begin : g_tile
          fakeram7_64x28 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][c*TileWidth+:TileWidth])
          );
        end else if (Tiling.kind == cl_ram_tiling_pkg::CL_FAKERAM7_64X256) begin : g_tile
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][c*TileWidth+:TileWidth])
          );
        end else if (Tiling.kind == cl_ram_tiling_pkg::CL_FAKERAM7_128X64) begin : g_tile
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][c*TileWidth+:TileWidth])
          );
        end else if (Tiling.kind == cl_ram_tiling_pkg::CL_FAKERAM7_256X32) begin : g_tile
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][c*TileWidth+:TileWidth])
          );
        end else if (Tiling.kind == cl_ram_tiling_pkg::CL_FAKERAM7_256X34) begin : g_tile
          fakeram7_256x34 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][c*TileWidth+:TileWidth])
          );
        end else if (Tiling.kind == cl_ram_tiling_pkg::CL_FAKERAM7_256X256) begin : g_tile
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][c*TileWidth+:TileWidth])
          );
        end else begin : g_tile
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (we_i),
              .addr_in(tile_addr),
              .wd_in  (wdata_padded[c*TileWidth+:TileWidth]),
              .rd_out (row_rdata[r][c*TileWidth+:TileWidth])
          );
        end
      end
    end

    // Read row select
    if (Rows > 1) begin : g_rows
      logic [RowBits-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_row_q <= row;
        end
      end

      assign rdata_padded = row_rdata[read_row_q];
    end else begin : g_one_row
      assign rdata_padded = row_rdata[0];
    end

    assign rdata_o = rdata_padded[WIDTH-1:0];

    // Tiling checks
    `CL_ASSERT_INIT(cl_ram_1p_tile_depth, (1 << TileAddrBits) == Tiling.tile_depth)
    `CL_ASSERT_INIT(cl_ram_1p_tiles_cover,
                    (Rows * Tiling.tile_depth >= DEPTH) && (PaddedWidth >= WIDTH))

  end
`endif

endmodule
