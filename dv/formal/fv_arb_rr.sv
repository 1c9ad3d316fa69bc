// Bounded wait through cl_arb_rr
`include "cl_assert.svh"

module fv_arb_rr (
    input logic       clk_i,
    input logic [3:0] req_i,
    input logic       accept_i
);

  localparam int unsigned N = 4;
  // A grant is accepted within AcceptWait cycles, so a held request is
  // served within N grants of at most AcceptWait + 1 cycles each
  localparam int unsigned AcceptWait = 2;
  localparam int unsigned Bound = N * (AcceptWait + 1);

  logic              rst_ni;
  logic [N-1:0]      grant;
  logic [  1:0]      grant_index;
  logic [N-1:0]      req_q;
  logic [N-1:0]      served;
  logic [N-1:0][3:0] wait_q;
  logic [  1:0]      unaccepted_q;

  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(1'b0),
      .rst_no   (rst_ni)
  );

  cl_arb_rr #(
      .N(N)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .accept_i     (accept_i),
      .grant_o      (grant),
      .grant_index_o(grant_index)
  );

  assign served = accept_i ? grant : '0;

  // Cycles each request has waited, and cycles the grant went unaccepted
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_q <= '0;
      wait_q <= '0;
      unaccepted_q <= '0;
    end else begin
      req_q <= req_i & ~served;
      for (int i = 0; i < N; i++) begin
        wait_q[i] <= (req_i[i] && !served[i]) ? wait_q[i] + 1'b1 : '0;
      end
      unaccepted_q <= ((grant != '0) && !accept_i) ? unaccepted_q + 1'b1 : '0;
    end
  end

  logic request_kept;
  logic accept_granted;
  logic accept_in_time;
  logic bounded;
  assign request_kept   = ((req_q & ~req_i) == '0);
  assign accept_granted = !accept_i || (grant != '0);
  assign accept_in_time = (unaccepted_q < 2'(AcceptWait)) || accept_i || (grant == '0);

  always_comb begin
    bounded = 1'b1;
    for (int i = 0; i < N; i++) begin
      if (int'(wait_q[i]) >= Bound) bounded = 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (request_kept);
      assume (accept_granted);
      assume (accept_in_time);
      assert (bounded);
    end
  end
`else
  `CL_ASSERT(fv_arb_rr_request_kept, request_kept)
  `CL_ASSERT(fv_arb_rr_accept_granted, accept_granted)
  `CL_ASSERT(fv_arb_rr_accept_in_time, accept_in_time)
  `CL_ASSERT(fv_arb_rr_bounded, bounded)
`endif

endmodule
