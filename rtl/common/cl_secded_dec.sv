// Extended Hamming check and correct, the inverse of cl_secded_enc
//
// An odd overall parity means one flipped bit, at the Hamming position the
// syndrome names, and only a data bit there is flipped back. An even parity
// with a non-zero syndrome, or a syndrome past the last position, is more
// than one flipped bit and is reported as uncorrectable.
`include "cl_assert.svh"

module cl_secded_dec #(
    parameter int unsigned DataBits = 64,
    localparam int unsigned HammingBits = $clog2(DataBits + $clog2(DataBits + 1) + 1),
    localparam int unsigned CheckBits = HammingBits + 1
) (
    input  logic [DataBits+CheckBits-1:0] code_i,
    output logic [          DataBits-1:0] data_o,
    output logic                          corrected_o,
    output logic                          uncorrected_o
);

  typedef logic [HammingBits-1:0][DataBits-1:0] masks_t;
  typedef logic [DataBits-1:0][HammingBits-1:0] positions_t;
  typedef logic [HammingBits-1:0] syndrome_t;

  localparam syndrome_t LastPosition = syndrome_t'(DataBits + HammingBits);

  function automatic positions_t data_positions();
    positions_t  positions;
    int unsigned position;
    int unsigned index;
    positions = '0;
    index = 0;
    for (position = 3; index < DataBits; position++) begin
      if ((position & (position - 1)) != 0) begin
        positions[index] = syndrome_t'(position);
        index++;
      end
    end
    return positions;
  endfunction

  function automatic masks_t check_masks();
    masks_t masks;
    positions_t positions;
    positions = data_positions();
    for (int unsigned i = 0; i < HammingBits; i++) begin
      for (int unsigned j = 0; j < DataBits; j++) begin
        masks[i][j] = positions[j][i];
      end
    end
    return masks;
  endfunction

  localparam positions_t DataPosition = data_positions();
  localparam masks_t CheckMask = check_masks();

  logic      [DataBits-1:0] data;
  syndrome_t                check;
  syndrome_t                syndrome;
  logic                     odd;

  assign data  = code_i[DataBits-1:0];
  assign check = code_i[DataBits+:HammingBits];
  assign odd   = ^code_i;

  always_comb begin
    for (int unsigned i = 0; i < HammingBits; i++) begin
      syndrome[i] = check[i] ^ (^(data & CheckMask[i]));
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < DataBits; j++) begin
      data_o[j] = data[j] ^ (odd && (syndrome == DataPosition[j]));
    end
  end

  // A syndrome past the last position can only come from several flips
  if (LastPosition == '1) begin : g_full
    assign corrected_o   = odd;
    assign uncorrected_o = !odd && (syndrome != '0);
  end else begin : g_short
    assign corrected_o   = odd && (syndrome <= LastPosition);
    assign uncorrected_o = odd ? (syndrome > LastPosition) : (syndrome != '0);
  end

  `CL_ASSERT_INIT(cl_secded_dec_width, (1 << HammingBits) >= DataBits + HammingBits + 1)

endmodule
