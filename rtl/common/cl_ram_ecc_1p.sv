// One-port RAM with SECDED per 64-bit slice, read latency two cycles
//
// This is cl_ram_ecc_1r1w on one-port macros, with the request split into a
// read and a write of the same address. The delayed write takes the port in
// the cycle after the write request, so no read may be requested in that
// cycle. The flags come with the read data for one cycle. inject_i flips data
// bit 0 (and bit 1) of slice 0 of the write in the same cycle.
`include "cl_assert.svh"

module cl_ram_ecc_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                req_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   WIDTH-1:0] wdata_i,
    output logic [   WIDTH-1:0] rdata_o,
    input  logic [         1:0] inject_i,
    output logic                corrected_o,
    output logic                uncorrected_o
);

  cl_ram_ecc_1r1w #(
      .DEPTH   (DEPTH),
      .WIDTH   (WIDTH),
      .ONE_PORT(1'b1)
  ) u_ram (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .re_i         (req_i && !we_i),
      .raddr_i      (addr_i),
      .rdata_o      (rdata_o),
      .we_i         (req_i && we_i),
      .waddr_i      (addr_i),
      .wdata_i      (wdata_i),
      .inject_i     (inject_i),
      .corrected_o  (corrected_o),
      .uncorrected_o(uncorrected_o)
  );

  `CL_ASSERT_KNOWN(cl_ram_ecc_1p_enables_known, {req_i, we_i, inject_i})
  `CL_ASSERT(cl_ram_ecc_1p_inject_write, (|inject_i) |-> (req_i && we_i))

endmodule
