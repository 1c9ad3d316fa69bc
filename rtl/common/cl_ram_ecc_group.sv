// One macro group of a SECDED RAM wrapper: write registers and RAM
//
// Every group keeps its own write enable, address and code registers in its
// own instance. Synthesis merges equal registers inside one module, and a
// single write enable would then drive every macro of the RAM. With
// ONE_PORT the registered write takes the RAM port in the cycle after the
// request, so no read may come in that cycle.
`include "cl_assert.svh"

module cl_ram_ecc_group #(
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
    input  logic [   WIDTH-1:0] wcode_i
);

  logic                we_q;
  logic [AddrBits-1:0] waddr_q;
  logic [   WIDTH-1:0] wcode_q;

  // Write registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_q <= 1'b0;
    end else begin
      we_q <= we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      waddr_q <= waddr_i;
      wcode_q <= wcode_i;
    end
  end

  // RAM
  if (ONE_PORT) begin : g_one_port
    cl_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (we_q || re_i),
        .we_i   (we_q),
        .addr_i (we_q ? waddr_q : raddr_i),
        .wdata_i(wcode_q),
        .rdata_o(rdata_o)
    );

    `CL_ASSERT(cl_ram_ecc_group_read_after_write, we_q |-> !re_i)
  end else begin : g_two_port
    cl_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o),
        .we_i   (we_q),
        .waddr_i(waddr_q),
        .wdata_i(wcode_q)
    );
  end

  `CL_ASSERT_KNOWN(cl_ram_ecc_group_enables_known, {re_i, we_i, we_q})

endmodule
