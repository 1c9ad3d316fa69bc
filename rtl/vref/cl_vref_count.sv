// Ones count of every sense as its data goes by on the tap
//
// Every data beat is counted by cl_popcount and added to a running sum, and
// the tap with last closes the sum. Owner, role and ok travel beside the
// popcount stages, so the count leaves CL_VREF_COUNT_LATENCY cycles after the
// last tap whether or not that tap carries data.
`include "cl_assert.svh"

module cl_vref_count
  import cl_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           tap_valid_i,
    input  logic           tap_ready_i,
    input  cl_sense_tap_t  tap_i,
    output logic           count_valid_o,
    output cl_vref_count_t count_o
);

  localparam int unsigned BeatCountBits = $clog2(CL_SENSE_DATA_BITS + 1);
  localparam int unsigned Stages = CL_POPCOUNT_LATENCY;
  localparam int unsigned BeatsSeenBits = $clog2(CL_SENSE_BEATS + 1);

  typedef struct packed {
    cl_jobref_t owner;
    cl_role_t   role;
    logic       data_valid;
    logic       last;
    logic       ok;
  } side_t;

  logic tap_fire;
  logic beat_valid;

  assign tap_fire   = tap_valid_i && tap_ready_i;
  assign beat_valid = tap_fire && tap_i.data_valid;

  // Beat counts
  logic                     beat_count_valid;
  logic [BeatCountBits-1:0] beat_count;

  cl_popcount #(
      .Width(CL_SENSE_DATA_BITS)
  ) u_popcount (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(beat_valid),
      .bits_i (tap_i.data),
      .valid_o(beat_count_valid),
      .count_o(beat_count)
  );

  // Tap fields beside the popcount stages
  logic  [Stages-1:0] side_valid_q;
  side_t [Stages-1:0] side_q;
  side_t              side_d;
  side_t              side_out;
  logic               side_out_valid;

  assign side_d = '{
          owner: tap_i.owner,
          role: tap_i.role,
          data_valid: tap_i.data_valid,
          last: tap_i.last,
          ok: tap_i.ok
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_valid_q <= '0;
    end else begin
      side_valid_q <= {side_valid_q[Stages-2:0], tap_fire};
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap_fire) side_q[0] <= side_d;
    for (int unsigned s = 1; s < Stages; s++) begin
      if (side_valid_q[s-1]) side_q[s] <= side_q[s-1];
    end
  end

  assign side_out_valid = side_valid_q[Stages-1];
  assign side_out = side_q[Stages-1];

  // Running sum
  cl_count_t      sum_q;
  cl_count_t      total;
  logic           count_valid_q;
  cl_vref_count_t count_q;

  assign total = sum_q + (side_out.data_valid ? cl_count_t'(beat_count) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
      count_valid_q <= 1'b0;
    end else begin
      if (side_out_valid) sum_q <= side_out.last ? '0 : total;
      count_valid_q <= side_out_valid && side_out.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (side_out_valid && side_out.last) begin
      count_q <= '{owner: side_out.owner, role: side_out.role, ok: side_out.ok, ones: total};
    end
  end

  assign count_valid_o = count_valid_q;
  assign count_o = count_q;

  // Beats of the response so far, for the checks only
  logic [BeatsSeenBits-1:0] beats_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_seen_q <= '0;
    end else if (tap_fire) begin
      beats_seen_q <= tap_i.last ? '0 : beats_seen_q + BeatsSeenBits'(tap_i.data_valid);
    end
  end

  `CL_ASSERT_KNOWN(cl_vref_count_tap_valid_known, tap_valid_i)
  `CL_ASSERT_KNOWN(cl_vref_count_tap_ready_known, tap_ready_i)
  `CL_ASSERT_KNOWN(cl_vref_count_valid_known, count_valid_o)
  `CL_ASSERT_STABLE(cl_vref_count_tap_stable, tap_valid_i, tap_ready_i, tap_i)
  `CL_ASSERT(cl_vref_count_beat_order, beat_valid |-> (int'(tap_i.beat) == int'(beats_seen_q)))
  `CL_ASSERT(
      cl_vref_count_ok_full,
      (tap_fire && tap_i.last && tap_i.ok) |-> ((beats_seen_q + BeatsSeenBits'(tap_i.data_valid)) == BeatsSeenBits'(CL_SENSE_BEATS)))
  `CL_ASSERT(cl_vref_count_popcount_aligned,
             beat_count_valid == (side_out_valid && side_out.data_valid))
  `CL_ASSERT_INIT(cl_vref_count_latency, CL_VREF_COUNT_LATENCY == CL_POPCOUNT_LATENCY + 1)
  `CL_ASSERT_INIT(cl_vref_count_stages, Stages >= 2)

endmodule
