// One-read one-write RAM wrapper, read latency one cycle, old data on a
// read of the address being written
//
// Arrays of more than 4,096 bits are built from ASAP7 fakeregfile macros when
// CL_ASAP7_MACROS is defined, tiled in depth and width, with the write mask
// covering only the used bits of the last column of macros. With macros,
// rdata_o is defined only in the cycle after a read.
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
  localparam bit UseMacros = (DEPTH * WIDTH > cl_ram_tiling_pkg::CL_RAM_MAX_FLOP_BITS);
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

    logic [TileAddrBits-1:0]                  tile_raddr;
    logic [TileAddrBits-1:0]                  tile_waddr;
    logic [     RowBits-1:0]                  read_row;
    logic [     RowBits-1:0]                  unused_write_row;
    logic [        Rows-1:0]                  row_re;
    logic [        Rows-1:0]                  row_we;
    logic [ PaddedWidth-1:0]                  wdata_padded;
    logic [        Rows-1:0][PaddedWidth-1:0] row_rdata;

    cl_ram_rows #(
      .DEPTH         (DEPTH),
      .ROWS          (Rows),
      .TILE_ADDR_BITS(TileAddrBits)
    ) u_read_rows (
      .en_i       (re_i),
      .addr_i     (raddr_i),
      .tile_addr_o(tile_raddr),
      .row_o      (read_row),
      .row_en_o   (row_re)
    );

    cl_ram_rows #(
      .DEPTH         (DEPTH),
      .ROWS          (Rows),
      .TILE_ADDR_BITS(TileAddrBits)
    ) u_write_rows (
      .en_i       (we_i),
      .addr_i     (waddr_i),
      .tile_addr_o(tile_waddr),
      .row_o      (unused_write_row),
      .row_en_o   (row_we)
    );

    assign wdata_padded = PaddedWidth'(wdata_i);

    // Macro array. We count on the register file returning old data when one
    // address is read and written in the same cycle, because users of this
    // wrapper may. The liberty view states no collision rule, so this has to
    // be confirmed for the real register file.
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Tiling.kind == cl_ram_tiling_pkg::CL_FAKEREGFILE_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .ren_in   (row_re[r]),
            .raddr_in (tile_raddr),
            .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
            .wclk     (clk_i),
            .wen_in   (row_we[r]),
            .waddr_in (tile_waddr),
            .wdata_in (wdata_padded[c*TileWidth+:TileWidth]),
            .wmask_in (UsedBits[c*TileWidth+:TileWidth])
          );
        end else if (Tiling.kind == cl_ram_tiling_pkg::CL_FAKEREGFILE_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (row_re[r]),
            .raddr_in (tile_raddr),
            .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
            .wclk     (clk_i),
            .wen_in   (row_we[r]),
            .waddr_in (tile_waddr),
            .wdata_in (wdata_padded[c*TileWidth+:TileWidth]),
            .wmask_in (UsedBits[c*TileWidth+:TileWidth])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (row_re[r]),
            .raddr_in (tile_raddr),
            .rdata_out(row_rdata[r][c*TileWidth+:TileWidth]),
            .wclk     (clk_i),
            .wen_in   (row_we[r]),
            .waddr_in (tile_waddr),
            .wdata_in (wdata_padded[c*TileWidth+:TileWidth]),
            .wmask_in (UsedBits[c*TileWidth+:TileWidth])
          );
        end
      end
    end

    cl_ram_row_select #(
      .WIDTH       (WIDTH),
      .ROWS        (Rows),
      .PADDED_WIDTH(PaddedWidth)
    ) u_row_select (
      .clk_i      (clk_i),
      .read_i     (re_i),
      .row_i      (read_row),
      .row_rdata_i(row_rdata),
      .rdata_o    (rdata_o)
    );

  end
`endif

endmodule
