// Extended Hamming encoder, single error correct and double error detect
//
// The code word is {overall parity, Hamming checks, data}, so data bit j sits
// at code bit j. Check bit i covers the data bits whose Hamming position has
// bit i set, where data takes the positions that are not powers of two.
`include "cl_assert.svh"

module cl_secded_enc #(
    parameter int unsigned DataBits = 64,
    localparam int unsigned HammingBits = $clog2(DataBits + $clog2(DataBits + 1) + 1),
    localparam int unsigned CheckBits = HammingBits + 1
) (
    input  logic [          DataBits-1:0] data_i,
    output logic [DataBits+CheckBits-1:0] code_o
);

  typedef logic [HammingBits-1:0][DataBits-1:0] masks_t;

  function automatic masks_t check_masks();
    masks_t masks;
    int unsigned position;
    int unsigned index;
    masks = '0;
    index = 0;
    for (position = 3; index < DataBits; position++) begin
      if ((position & (position - 1)) != 0) begin
        for (int unsigned i = 0; i < HammingBits; i++) begin
          masks[i][index] = position[i];
        end
        index++;
      end
    end
    return masks;
  endfunction

  localparam masks_t CheckMask = check_masks();

  logic [HammingBits-1:0] check;

  always_comb begin
    for (int unsigned i = 0; i < HammingBits; i++) begin
      check[i] = ^(data_i & CheckMask[i]);
    end
  end

  assign code_o = {^{check, data_i}, check, data_i};

  `CL_ASSERT_INIT(cl_secded_enc_width, (1 << HammingBits) >= DataBits + HammingBits + 1)

endmodule
