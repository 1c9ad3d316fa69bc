// Abort handshake and completion request of cl_sched_abort
`include "fv_assert.svh"

module fv_sched_abort
  import cl_pkg::*;
(
    input logic                 clk_i,
    input logic          [23:0] watchdog_i,
    input logic                 abort_req_valid_i,
    input logic          [15:0] abort_req_tag_i,
    input logic                 fetch_held_i,
    input logic          [15:0] fetch_tag_i,
    input logic                 fetch_take_i,
    input logic                 open_valid_i,
    input cl_job_t              open_job_i,
    input logic          [15:0] open_tag_i,
    input logic                 close_valid_i,
    input cl_job_t              close_job_i,
    input logic                 grant_i,
    input logic          [ 1:0] decide_i,
    input cl_jobref_t           take_owner_i,
    input logic                 hold_i,
    input cl_abort_ack_t        abort_ack_i,
    input logic                 done_grant_i
);

  logic rst_ni;

  fv_reset u_reset (
      .clk_i    (clk_i),
      .restart_i(1'b0),
      .rst_no   (rst_ni)
  );

  logic                        abort_req_ready;
  logic                        request;
  cl_job_t                     request_job;
  logic                        timeout;
  logic          [CL_JOBS-1:0] open;
  logic                        sent;
  cl_jobref_t                  owner;
  cl_abort_t                   abort;
  logic                        done_request;

  // Environment of cl_sched: the step stage decides once on each grant and
  // takes the abort only while the job's outcome is not latched, and every
  // unit acknowledges an abort once
  logic                        open_ok;
  logic                        close;
  logic                        grant;
  logic                        take;
  logic                        drop;
  logic                        done_grant;
  cl_abort_ack_t               ack;

  // Jobs whose outcome is not latched, the granted job, and the abort out
  logic          [CL_JOBS-1:0] live_q;
  logic                        deciding_q;
  cl_job_t                     granted_q;
  logic                        taken_q;
  logic                        out_q;
  cl_abort_ack_t               acks_q;

  assign open_ok = open_valid_i && !live_q[open_job_i];
  assign grant = grant_i && request;
  assign take = deciding_q && (decide_i == 2'b11) && live_q[granted_q];
  assign drop = deciding_q && decide_i[0] && !take;
  assign close = (close_valid_i && !take) || take;
  assign ack = out_q ? (abort_ack_i & ~acks_q) : '0;
  assign done_grant = done_grant_i && done_request;

  cl_sched_abort u_abort (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .watchdog_i       (watchdog_i),
      .abort_req_valid_i(abort_req_valid_i),
      .abort_req_ready_o(abort_req_ready),
      .abort_req_tag_i  (abort_req_tag_i),
      .fetch_held_i     (fetch_held_i),
      .fetch_tag_i      (fetch_tag_i),
      .fetch_take_i     (fetch_take_i && fetch_held_i),
      .open_valid_i     (open_ok),
      .open_job_i       (open_job_i),
      .open_tag_i       (open_tag_i),
      .close_valid_i    (close),
      .close_job_i      (take ? granted_q : close_job_i),
      .request_o        (request),
      .request_job_o    (request_job),
      .grant_i          (grant),
      .timeout_o        (timeout),
      .take_i           (take),
      .take_owner_i     (take_owner_i),
      .open_o           (open),
      .drop_i           (drop),
      .hold_i           (hold_i),
      .sent_o           (sent),
      .owner_o          (owner),
      .abort_o          (abort),
      .abort_ack_i      (ack),
      .done_request_o   (done_request),
      .done_grant_i     (done_grant)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= '0;
      deciding_q <= 1'b0;
      granted_q <= '0;
      taken_q <= 1'b0;
      out_q <= 1'b0;
      acks_q <= '0;
    end else begin
      if (open_ok) live_q[open_job_i] <= 1'b1;
      if (close) live_q[take?granted_q : close_job_i] <= 1'b0;
      if (grant) begin
        deciding_q <= 1'b1;
        granted_q  <= request_job;
      end
      if (take || drop) deciding_q <= 1'b0;
      if (take) taken_q <= 1'b1;
      if (abort.valid) begin
        out_q  <= 1'b1;
        acks_q <= '0;
      end else begin
        acks_q <= acks_q | ack;
      end
      if (done_grant) begin
        out_q   <= 1'b0;
        taken_q <= 1'b0;
      end
    end
  end

  // One completion per abort sent, only once all four units acknowledged it
  // and only for an abort taken while the job's outcome was open
  logic request_live;
  logic abort_single;
  logic done_after_acks;
  logic done_taken;
  logic owner_kept;
  assign request_live    = !request || live_q[request_job];
  assign abort_single    = !abort.valid || (!out_q && taken_q);
  assign done_after_acks = !done_request || (out_q && taken_q && (acks_q == '1));
  assign done_taken      = !(done_request || sent || abort.valid) || taken_q;
  assign owner_kept      = !abort.valid || (abort.owner == owner);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (request_live);
      assert (abort_single);
      assert (done_after_acks);
      assert (done_taken);
      assert (owner_kept);
      // Induction strengthening
      assert ((u_abort.state_q == 3'd1) == deciding_q);
      assert (((u_abort.state_q == 3'd3) || (u_abort.state_q == 3'd4)) == out_q);
      assert ((u_abort.state_q == 3'd2) == (taken_q && !out_q));
      assert (!deciding_q || !taken_q);
      assert (u_abort.state_q <= 3'd4);
      assert ((u_abort.pending_q & ~live_q) == '0);
      assert (u_abort.open_q == live_q);
      if (u_abort.state_q == 3'd3) assert (u_abort.acks_q == acks_q);
      if (u_abort.state_q == 3'd4) assert (acks_q == '1);
    end
  end
`else
  `FV_ASSERT(fv_sched_abort_request_live, request_live)
  `FV_ASSERT(fv_sched_abort_single, abort_single)
  `FV_ASSERT(fv_sched_abort_done_after_acks, done_after_acks)
  `FV_ASSERT(fv_sched_abort_done_taken, done_taken)
  `FV_ASSERT(fv_sched_abort_owner, owner_kept)
`endif

  wire unused_outputs;
  assign unused_outputs = ^{abort_req_ready, timeout, open};

endmodule
