// One-read one-write RAM wrapper, read latency one cycle, old data on a
// read of the address being written
//
// With CL_ASAP7_MACROS defined, an array is built from ASAP7 fakeregfile
// macros tiled in depth and width wherever that takes less area than flops,
// with the write mask covering only the used bits of the last column of
// macros. With macros, rdata_o is defined only in the cycle after a read.
`include "cl_assert.svh"

module cl_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   WIDTH-1:0] rdata_o,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   WIDTH-1:0] wdata_i
);

`ifdef CL_ASAP7_MACROS
  localparam bit UseMacros = cl_ram_tiling_pkg::cl_ram_use_macros(
      DEPTH, WIDTH, cl_ram_tiling_pkg::CL_RAM_READ_WRITE
  );
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_flop

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rdata_o <= mem_q[raddr_i];
    end

  end

`ifdef CL_ASAP7_MACROS
  if (UseMacros) begin : g_macro

    localparam cl_ram_tiling_pkg::cl_ram_tiling_t Tiling = cl_ram_tiling_pkg::cl_ram_tiling(
        DEPTH, WIDTH, cl_ram_tiling_pkg::CL_RAM_READ_WRITE
    );
    localparam int unsigned TileWidth = Tiling.tile_width;
    localparam int unsigned TileAddrBits = Tiling.tile_addr_bits;
    localparam int unsigned Rows = Tiling.rows;
    localparam int unsigned Cols = Tiling.cols;
    localparam int unsigned RowBits = Tiling.row_bits;
    localparam int unsigned PaddedWidth = Tiling.padded_width;
    localparam logic [PaddedWidth-1:0] UsedBits = PaddedWidth'({WIDTH{1'b1}});

    logic [RowBits+TileAddrBits-1:0]                  raddr_full;
    logic [RowBits+TileAddrBits-1:0]                  waddr_full;
    logic [             RowBits-1:0]                  read_row;
    logic [             RowBits-1:0]                  write_row;
    logic [                Rows-1:0]                  row_re;
    logic [                Rows-1:0]                  row_we;
    logic [         PaddedWidth-1:0]                  wdata_padded;
    logic [                Rows-1:0][PaddedWidth-1:0] row_rdata;

    // Pad bits of the last macro column are read and dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [         PaddedWidth-1:0]                  rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    assign raddr_full = (RowBits + TileAddrBits)'(raddr_i);
    assign waddr_full = (RowBits + TileAddrBits)'(waddr_i);
    assign read_row = raddr_full[RowBits+TileAddrBits-1:TileAddrBits];
    assign write_row = waddr_full[RowBits+TileAddrBits-1:TileAddrBits];
    assign wdata_padded = PaddedWidth'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row_enable
      assign row_re[r] = re_i && (read_row == RowBits'(r));
      assign row_we[r] = we_i && (write_row == RowBits'(r));
    end

    // Macro array. We count on the register file returning old data when one
    // address is read and written in the same cycle, because users of this
    // wrapper may. The liberty view states no collision rule, so this has to
    // be confirmed for the real register file.
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Tiling.kind == cl_ram_tiling_pkg::CL_FAKEREGFILE_32X46) begin : g_tile
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re[r]),
              .raddr_in (raddr_full[TileAddrBits-1:0]),
              .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (row_we[r]),
              .waddr_in (waddr_full[TileAddrBits-1:0]),
              .wdata_in (wdata_padded[c*TileWidth+:TileWidth]),
              .wmask_in (UsedBits[c*TileWidth+:TileWidth])
          );
        end else if (Tiling.kind == cl_ram_tiling_pkg::CL_FAKEREGFILE_64X64) begin : g_tile
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re[r]),
              .raddr_in (raddr_full[TileAddrBits-1:0]),
              .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (row_we[r]),
              .waddr_in (waddr_full[TileAddrBits-1:0]),
              .wdata_in (wdata_padded[c*TileWidth+:TileWidth]),
              .wmask_in (UsedBits[c*TileWidth+:TileWidth])
          );
        end else begin : g_tile
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (row_re[r]),
              .raddr_in (raddr_full[TileAddrBits-1:0]),
              .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (row_we[r]),
              .waddr_in (waddr_full[TileAddrBits-1:0]),
              .wdata_in (wdata_padded[c*TileWidth+:TileWidth]),
              .wmask_in (UsedBits[c*TileWidth+:TileWidth])
          );
        end
      end
    end

    // Read row select
    if (Rows > 1) begin : g_rows
      logic [RowBits-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_row_q <= read_row;
        end
      end

      assign rdata_padded = row_rdata[read_row_q];
    end else begin : g_one_row
      assign rdata_padded = row_rdata[0];
    end

    assign rdata_o = rdata_padded[WIDTH-1:0];

    // Tiling checks
    `CL_ASSERT_INIT(cl_ram_1r1w_tile_depth, (1 << TileAddrBits) == Tiling.tile_depth)
    `CL_ASSERT_INIT(cl_ram_1r1w_tiles_cover,
                    (Rows * Tiling.tile_depth >= DEPTH) && (PaddedWidth >= WIDTH))

  end
`endif

endmodule
