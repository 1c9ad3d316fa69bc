// LLR mapping of the decode-input loader
//
// Stage 1 registers a taken beat with its raw planes and the LLR choices of
// its load, beside the keystream that cl_descr has one cycle later. Stage 2
// looks every bit up by {h, w1, w2, keystream}, pins the shortened bits of the
// CRC column and places the beat in the column register, which is written to
// the bank after the last beat of the column.
`include "cl_assert.svh"

module cl_soft_map
  import cl_pkg::*, cl_code_pkg::*;
#(
    parameter int unsigned LANES = CL_AXI_DATA_BITS,
    localparam int unsigned Choices = 1 << (CL_SOFT_INDEX_BITS + 1),
    localparam int unsigned BeatIndexBits = $clog2(CL_CW_BEATS)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Taken beats
    input  logic                                           beat_valid_i,
    input  logic                                           beat_last_i,
    input  logic                                           beat_error_i,
    input  logic                                           beat_mem_error_i,
    input  logic           [ BeatIndexBits-1:0]            beat_index_i,
    input  cl_bank_t                                       beat_bank_i,
    input  cl_llr_t        [       Choices-1:0]            beat_llr_i,
    input  logic           [CL_SOFT_PLANES-1:0][LANES-1:0] beat_raw_i,
    input  cl_beat_t                                       keystream_i,
    // Stage 1 state for the load-done path
    output logic                                           map_valid_o,
    output logic                                           map_last_o,
    output logic                                           map_error_o,
    output logic                                           map_mem_error_o,
    output cl_bank_t                                       map_bank_o,
    // Bank writes, one column each
    output logic                                           bank_wr_valid_o,
    output cl_bank_write_t                                 bank_wr_o
);

  localparam int unsigned BeatsPerColumn = CL_Z / CL_AXI_DATA_BITS;
  localparam int unsigned PartShift = $clog2(BeatsPerColumn);
  localparam int unsigned PartBits = (BeatsPerColumn > 1) ? PartShift : 1;
  localparam int unsigned BeatLlrBits = CL_AXI_DATA_BITS * CL_LLR_BITS;
  localparam cl_llr_t LlrPinned = cl_llr_t'(CL_LLR_MAX);

  // Shortened bits of one beat of the CRC column
  function automatic cl_beat_t shortened_mask(int unsigned part);
    cl_beat_t mask;
    for (int unsigned j = 0; j < CL_AXI_DATA_BITS; j++) begin
      mask[j] = (part * CL_AXI_DATA_BITS + j) >= CL_CRC_BITS;
    end
    return mask;
  endfunction

  // Stage 1: raw planes beside the keystream
  logic                                       map_valid_q;
  logic                                       map_last_q;
  logic                                       map_error_q;
  logic                                       map_mem_error_q;
  cl_bank_t                                   map_bank_q;
  cl_llr_t    [       Choices-1:0]            map_llr_q;
  logic       [ BeatIndexBits-1:0]            map_beat_q;
  logic       [CL_SOFT_PLANES-1:0][LANES-1:0] map_raw_q;
  cl_column_t                                 map_column;
  logic       [      PartBits-1:0]            map_part;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q <= 1'b0;
    end else begin
      map_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      map_last_q <= beat_last_i;
      map_error_q <= beat_error_i;
      map_mem_error_q <= beat_mem_error_i;
      map_bank_q <= beat_bank_i;
      map_llr_q <= beat_llr_i;
      map_beat_q <= beat_index_i;
      map_raw_q <= beat_raw_i;
    end
  end

  assign map_column = cl_column_t'(map_beat_q >> PartShift);

  if (BeatsPerColumn > 1) begin : gen_parts
    assign map_part = map_beat_q[PartBits-1:0];
  end else begin : gen_single_part
    assign map_part = '0;
  end

  assign map_valid_o = map_valid_q;
  assign map_last_o = map_last_q;
  assign map_error_o = map_error_q;
  assign map_mem_error_o = map_mem_error_q;
  assign map_bank_o = map_bank_q;

  // Stage 2: LLR mapping into the column register. Beat bits without a lane
  // get zero LLRs.
  cl_beat_t                         pinned;
  logic           [BeatLlrBits-1:0] beat_llr;
  logic                             bank_wr_valid_q;
  cl_bank_write_t                   bank_wr_q;

  always_comb begin
    pinned = '0;
    for (int unsigned p = 0; p < BeatsPerColumn; p++) begin
      if ((map_column == cl_column_t'(CL_CRC_COLUMN)) && (map_part == PartBits'(p))) begin
        pinned = shortened_mask(p);
      end
    end
    beat_llr = '0;
    for (int unsigned k = 0; k < LANES; k++) begin
      automatic int unsigned beat_bit = cl_lane_bit(LANES, k);
      beat_llr[beat_bit*CL_LLR_BITS+:CL_LLR_BITS] = pinned[beat_bit] ? LlrPinned :
          map_llr_q[{map_raw_q[0][k], map_raw_q[1][k], map_raw_q[2][k], keystream_i[beat_bit]}];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_wr_valid_q <= 1'b0;
    end else begin
      bank_wr_valid_q <= map_valid_q && (map_part == PartBits'(BeatsPerColumn - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (map_valid_q) begin
      bank_wr_q.bank   <= map_bank_q;
      bank_wr_q.column <= map_column;
      for (int unsigned p = 0; p < BeatsPerColumn; p++) begin
        if (map_part == PartBits'(p)) bank_wr_q.llr[p*BeatLlrBits+:BeatLlrBits] <= beat_llr;
      end
    end
  end

  assign bank_wr_valid_o = bank_wr_valid_q;
  assign bank_wr_o = bank_wr_q;

  // Checks
  `CL_ASSERT_KNOWN(cl_soft_map_beat_valid_known, beat_valid_i)
  `CL_ASSERT(cl_soft_map_last_ends_column,
             (map_valid_q && map_last_q) |-> (map_part == PartBits'(BeatsPerColumn - 1)))
  `CL_ASSERT_INIT(cl_soft_column_beats, BeatsPerColumn * CL_AXI_DATA_BITS == CL_Z)
  `CL_ASSERT_INIT(cl_soft_map_choices, Choices == (1 << (CL_SOFT_PLANES + 1)))

endmodule
