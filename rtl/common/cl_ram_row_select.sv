// Read data of a RAM tiled from macros: the row of the last read picks the
// macro row, and the pad bits of the last macro column are dropped
`include "cl_assert.svh"

module cl_ram_row_select #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned ROWS = 1,
  parameter int unsigned PADDED_WIDTH = 32,
  localparam int unsigned RowBits = (ROWS > 1) ? $clog2(ROWS) : 1
) (
  // With one row there is nothing to select, so these go unused
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                                 clk_i,
  input  logic                                 read_i,
  input  logic [RowBits-1:0]                   row_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [   ROWS-1:0][PADDED_WIDTH-1:0] row_rdata_i,
  output logic [  WIDTH-1:0]                   rdata_o
);

  /* verilator lint_off UNUSEDSIGNAL */
  logic [PADDED_WIDTH-1:0] rdata_padded;
  /* verilator lint_on UNUSEDSIGNAL */

  if (ROWS > 1) begin : g_rows
    logic [RowBits-1:0] read_row_q;

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_row_q <= row_i;
      end
    end

    assign rdata_padded = row_rdata_i[read_row_q];
  end else begin : g_one_row
    assign rdata_padded = row_rdata_i[0];
  end

  assign rdata_o = rdata_padded[WIDTH-1:0];

  `CL_ASSERT_INIT(cl_ram_row_select_width, PADDED_WIDTH >= WIDTH)

endmodule
