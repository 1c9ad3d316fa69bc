// Page keystream and raw zero count for the decode-input loader
//
// The descrambler keeps the 32-bit LFSR state of the codeword being loaded and
// turns it into 256 keystream bits per beat with constant matrices, so no cycle
// is spent stepping. The start state of a codeword is found ahead of its data
// with the jump-ahead matrix of its index in the page. In parallel we count the
// zero bits of the raw read for erased-page detection.
`include "cl_assert.svh"

module cl_descr
  import cl_pkg::*, cl_code_pkg::*;
#(
    localparam int unsigned LfsrBits = 32
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Start state of a codeword, one cycle after the request
    input  logic                              jump_valid_i,
    input  logic     [          LfsrBits-1:0] jump_seed_i,
    input  logic     [                   1:0] jump_codeword_i,
    output logic     [          LfsrBits-1:0] jump_state_o,
    // Raw beats of the codeword in order
    input  logic                              beat_valid_i,
    input  logic                              beat_first_i,
    input  logic                              beat_last_i,
    input  logic     [          LfsrBits-1:0] beat_start_i,
    input  cl_beat_t                          beat_raw_i,
    // Keystream of the beat, one cycle after it
    output cl_beat_t                          keystream_o,
    // Zero count of the codeword, after its last beat
    output logic                              count_valid_o,
    output logic     [CL_ZERO_COUNT_BITS-1:0] zero_count_o
);

  localparam int unsigned BeatCountBits = $clog2(CL_AXI_DATA_BITS + 1);
  localparam int unsigned CountStages = CL_POPCOUNT_LATENCY;

  // Jump ahead
  logic [LfsrBits-1:0] jump_state_d;
  logic [LfsrBits-1:0] jump_state_q;

  always_comb begin
    for (int unsigned j = 0; j < LfsrBits; j++) begin
      jump_state_d[j] = ^(CL_LFSR_JUMP[jump_codeword_i][j] & jump_seed_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jump_state_q <= '0;
    end else if (jump_valid_i) begin
      jump_state_q <= jump_state_d;
    end
  end

  assign jump_state_o = jump_state_q;

  // Keystream and next state
  logic     [LfsrBits-1:0] state_q;
  logic     [LfsrBits-1:0] state_d;
  logic     [LfsrBits-1:0] beat_state;
  cl_beat_t                keystream_d;
  cl_beat_t                keystream_q;

  assign beat_state = beat_first_i ? beat_start_i : state_q;

  always_comb begin
    for (int unsigned j = 0; j < CL_AXI_DATA_BITS; j++) begin
      keystream_d[j] = ^(CL_LFSR_OUT[j] & beat_state);
    end
    for (int unsigned j = 0; j < LfsrBits; j++) begin
      state_d[j] = ^(CL_LFSR_STEP[j] & beat_state);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
    end else if (beat_valid_i) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) keystream_q <= keystream_d;
  end

  assign keystream_o = keystream_q;

  // Zero count: ones of the inverted beat, then the codeword total
  logic                          beat_count_valid;
  logic [     BeatCountBits-1:0] beat_count;
  logic [       CountStages-1:0] stage_first_q;
  logic [       CountStages-1:0] stage_last_q;
  logic [CL_ZERO_COUNT_BITS-1:0] zero_count_q;
  logic                          count_valid_q;

  cl_popcount #(
      .Width(CL_AXI_DATA_BITS)
  ) u_zero_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(beat_valid_i),
      .bits_i (~beat_raw_i),
      .valid_o(beat_count_valid),
      .count_o(beat_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_first_q <= '0;
      stage_last_q  <= '0;
      zero_count_q  <= '0;
      count_valid_q <= 1'b0;
    end else begin
      stage_first_q <= {stage_first_q[CountStages-2:0], beat_first_i};
      stage_last_q  <= {stage_last_q[CountStages-2:0], beat_last_i};
      if (beat_count_valid) begin
        zero_count_q <= (stage_first_q[CountStages-1] ? '0 : zero_count_q)
                      + CL_ZERO_COUNT_BITS'(beat_count);
      end
      count_valid_q <= beat_count_valid && stage_last_q[CountStages-1];
    end
  end

  assign count_valid_o = count_valid_q;
  assign zero_count_o  = zero_count_q;

  // Codeword framing
  logic inside_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= 1'b0;
    end else if (beat_valid_i) begin
      inside_q <= !beat_last_i;
    end
  end

  `CL_ASSERT_KNOWN(cl_descr_beat_valid_known, beat_valid_i)
  `CL_ASSERT_KNOWN(cl_descr_jump_valid_known, jump_valid_i)
  `CL_ASSERT(cl_descr_first_opens, (beat_valid_i && beat_first_i) |-> !inside_q)
  `CL_ASSERT(cl_descr_beat_inside, (beat_valid_i && !beat_first_i) |-> inside_q)
  `CL_ASSERT_INIT(cl_descr_count_stages, CountStages >= 2)

endmodule
