// Proof stand-in for cl_ram_ecc_1r1w: every output is left undriven and the
// proof script makes it a free input, so read data and check results can be
// anything
module cl_ram_ecc_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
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

endmodule
