// One-read one-write RAM with SECDED per 64-bit slice, read latency two cycles
//
// Write data is encoded into a register and reaches the RAM one cycle after
// the write, and read data is checked and corrected into a register in the
// cycle after the RAM read. A read in the cycle after a write of the same
// address therefore returns the old data. The flags come with the read data
// for one cycle. inject_i flips data bit 0 (and bit 1) of slice 0 of the
// write in the same cycle. With ONE_PORT the groups sit on one-port macros
// (this is how cl_ram_ecc_1p is built), and the delayed write then takes the
// port, so no read may come in the cycle after a write.
`include "cl_assert.svh"

module cl_ram_ecc_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter bit ONE_PORT = 1'b0,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   WIDTH-1:0] rdata_o,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   WIDTH-1:0] wdata_i,
    input  logic [         1:0] inject_i,
    output logic                corrected_o,
    output logic                uncorrected_o
);

  localparam int unsigned SliceBits = cl_pkg::CL_ECC_DATA_BITS;
  localparam int unsigned SliceCode = cl_pkg::CL_ECC_CODE_BITS;
  localparam int unsigned Slices = (WIDTH + SliceBits - 1) / SliceBits;
  localparam int unsigned CodeWidth = cl_pkg::cl_ecc_code_width(WIDTH);

  // Eight code words fill nine 64-bit macro columns, so a group of eight
  // slices gets its own RAM and its own copy of the write registers, which
  // keeps the enable and address fan-out at a group's macros. The injection
  // goes into the code word ahead of the group's write register.
  localparam int unsigned GroupSlices = 8;
  localparam int unsigned GroupCode = GroupSlices * SliceCode;
  localparam int unsigned Groups = (Slices + GroupSlices - 1) / GroupSlices;

  logic [CodeWidth-1:0] code;
  logic [CodeWidth-1:0] wcode;
  logic [CodeWidth-1:0] stored;
  logic                 read_q;
  logic [    WIDTH-1:0] checked;
  logic                 word_corrected;
  logic                 word_uncorrected;
  logic [    WIDTH-1:0] rdata_q;
  logic                 corrected_q;
  logic                 uncorrected_q;

  // Code words
  cl_secded_word #(
      .WIDTH(WIDTH)
  ) u_word (
      .data_i       (wdata_i),
      .code_o       (code),
      .code_i       (stored),
      .data_o       (checked),
      .corrected_o  (word_corrected),
      .uncorrected_o(word_uncorrected)
  );

  assign wcode = code ^ CodeWidth'(inject_i);

  // RAM groups, each with its own write registers
  for (genvar g = 0; g < Groups; g++) begin : g_group
    localparam int unsigned Base = g * GroupCode;
    localparam int unsigned Bits = (g == Groups - 1) ? CodeWidth - Base : GroupCode;

    cl_ram_ecc_group #(
        .DEPTH   (DEPTH),
        .WIDTH   (Bits),
        .ONE_PORT(ONE_PORT)
    ) u_group (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(stored[Base+:Bits]),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wcode_i(wcode[Base+:Bits])
    );
  end

  // Check stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      corrected_q <= 1'b0;
      uncorrected_q <= 1'b0;
    end else begin
      read_q <= re_i;
      corrected_q <= read_q && word_corrected;
      uncorrected_q <= read_q && word_uncorrected;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) rdata_q <= checked;
  end

  assign rdata_o = rdata_q;
  assign corrected_o = corrected_q;
  assign uncorrected_o = uncorrected_q;

  `CL_ASSERT_KNOWN(cl_ram_ecc_1r1w_enables_known, {re_i, we_i, inject_i})
  `CL_ASSERT(cl_ram_ecc_1r1w_inject_write, (|inject_i) |-> we_i)
  `CL_ASSERT(cl_ram_ecc_1r1w_read_range, re_i |-> (32'(raddr_i) < DEPTH))
  `CL_ASSERT(cl_ram_ecc_1r1w_write_range, we_i |-> (32'(waddr_i) < DEPTH))

endmodule
