// Round-robin arbiter
//
// The grant goes to the first requester at or after the rotating priority
// pointer, which moves past the granted requester when accept_i is high. A
// grant that is not accepted is held until it is, so a requester that keeps
// its request up (as valid/ready requires) sees a stable grant.
`include "cl_assert.svh"

module cl_arb_rr #(
    parameter int unsigned N = 2,
    localparam int unsigned IndexBits = (N > 1) ? $clog2(N) : 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [        N-1:0] req_i,
    input  logic                 accept_i,
    output logic [        N-1:0] grant_o,
    output logic [IndexBits-1:0] grant_index_o
);

  logic [N-1:0] above_q;
  logic [N-1:0] above_d;
  logic         held_q;
  logic [N-1:0] held_grant_q;
  logic [N-1:0] masked;
  logic [N-1:0] candidates;
  logic [N-1:0] fresh_grant;

  // Lowest requester above the last grant, else the lowest requester
  assign masked = req_i & above_q;
  assign candidates = (masked != '0) ? masked : req_i;
  assign fresh_grant = candidates & (~candidates + N'(1));

  assign grant_o = held_q ? held_grant_q : fresh_grant;

  always_comb begin
    grant_index_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant_o[i]) grant_index_o |= IndexBits'(i);
    end
  end

  // Requesters strictly above the accepted one get priority next
  assign above_d = ~(grant_o | (grant_o - N'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
      held_q <= 1'b0;
      held_grant_q <= '0;
    end else begin
      if (accept_i) begin
        above_q <= above_d;
      end
      held_q <= (grant_o != '0) && !accept_i;
      held_grant_q <= grant_o;
    end
  end

  `CL_ASSERT(cl_arb_rr_onehot, $onehot0(grant_o))
  `CL_ASSERT(cl_arb_rr_grant_requested, (grant_o & ~req_i) == '0)
  `CL_ASSERT(cl_arb_rr_grant_when_requested, (req_i != '0) |-> (grant_o != '0))
  `CL_ASSERT(cl_arb_rr_accept_granted, accept_i |-> (grant_o != '0))
  `CL_ASSERT(cl_arb_rr_grant_stable, ((grant_o != '0) && !accept_i) |=> $stable(grant_o))

endmodule
