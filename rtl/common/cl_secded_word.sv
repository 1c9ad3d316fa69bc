// SECDED of a word of any width, one code word per 64-bit slice (the last
// slice may be shorter), encode and check both combinational
`include "cl_assert.svh"

module cl_secded_word #(
    parameter int unsigned WIDTH = 64,
    localparam int unsigned CodeWidth = cl_pkg::cl_ecc_code_width(WIDTH)
) (
    input  logic [    WIDTH-1:0] data_i,
    output logic [CodeWidth-1:0] code_o,
    input  logic [CodeWidth-1:0] code_i,
    output logic [    WIDTH-1:0] data_o,
    output logic                 corrected_o,
    output logic                 uncorrected_o
);

  localparam int unsigned SliceBits = cl_pkg::CL_ECC_DATA_BITS;
  localparam int unsigned SliceCode = cl_pkg::CL_ECC_CODE_BITS;
  localparam int unsigned Slices = (WIDTH + SliceBits - 1) / SliceBits;
  localparam int unsigned LastBits = WIDTH - (Slices - 1) * SliceBits;

  logic [Slices-1:0] slice_corrected;
  logic [Slices-1:0] slice_uncorrected;

  for (genvar s = 0; s < Slices; s++) begin : g_slice
    localparam int unsigned Bits = (s == Slices - 1) ? LastBits : SliceBits;
    localparam int unsigned Check = cl_pkg::cl_ecc_check_bits(Bits);

    cl_secded_enc #(
        .DataBits(Bits)
    ) u_enc (
        .data_i(data_i[s*SliceBits+:Bits]),
        .code_o(code_o[s*SliceCode+:Bits+Check])
    );

    cl_secded_dec #(
        .DataBits(Bits)
    ) u_dec (
        .code_i       (code_i[s*SliceCode+:Bits+Check]),
        .data_o       (data_o[s*SliceBits+:Bits]),
        .corrected_o  (slice_corrected[s]),
        .uncorrected_o(slice_uncorrected[s])
    );
  end

  assign corrected_o   = |slice_corrected;
  assign uncorrected_o = |slice_uncorrected;

  `CL_ASSERT_INIT(cl_secded_word_code_bits, SliceCode == SliceBits + 8)

endmodule
