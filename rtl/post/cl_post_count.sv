// Corrected-bit count of a codeword
`include "cl_assert.svh"

module cl_post_count
  import cl_pkg::*, cl_code_pkg::*;
#(
    localparam int unsigned CountBits = 16
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       beat_valid_i,
    input  cl_column_t                 beat_column_i,
    input  logic       [     CL_Z-1:0] beat_hard_i,
    input  logic       [     CL_Z-1:0] beat_channel_i,
    output logic                       done_o,
    output logic       [CountBits-1:0] count_o
);

  localparam int unsigned ColumnCountBits = $clog2(CL_Z + 1);
  localparam int unsigned Stages = 3;

  logic [           CL_Z-1:0] flipped;
  logic                       column_valid;
  logic [ColumnCountBits-1:0] column_count;
  logic [         Stages-1:0] stage_first_q;
  logic [         Stages-1:0] stage_last_q;
  logic [      CountBits-1:0] count_q;
  logic                       done_q;

  assign flipped = beat_hard_i ^ beat_channel_i;

  // Stages 1 to 3: flipped bits of the column
  cl_popcount #(
      .Width(CL_Z)
  ) u_popcount (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(beat_valid_i),
      .bits_i (flipped),
      .valid_o(column_valid),
      .count_o(column_count)
  );

  // Stage 4: codeword total
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_first_q <= '0;
      stage_last_q <= '0;
      count_q <= '0;
      done_q <= 1'b0;
    end else begin
      stage_first_q <= {stage_first_q[Stages-2:0], beat_column_i == '0};
      stage_last_q  <= {stage_last_q[Stages-2:0], beat_column_i == cl_column_t'(CL_COLUMNS - 1)};
      if (column_valid) begin
        count_q <= (stage_first_q[Stages-1] ? '0 : count_q) + CountBits'(column_count);
      end
      done_q <= column_valid && stage_last_q[Stages-1];
    end
  end

  assign done_o  = done_q;
  assign count_o = count_q;

  `CL_ASSERT_KNOWN(cl_post_count_valid_known, beat_valid_i)
  `CL_ASSERT_INIT(cl_post_count_fits, CL_N < (1 << CountBits))

endmodule
