// Stop rules of the scheduler, checked against shadow state kept per job
//
// Every accepted job is completed exactly once, an outcome is latched once
// and reaches the completion unchanged, and an aborted job completes only
// after every unit has acknowledged its abort. The module holds assertions
// and their bookkeeping only, and cl_sched leaves it out when assertions are
// off.
`include "cl_assert.svh"

module cl_sched_rules
  import cl_pkg::*;
  import cl_job_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               alloc_i,
    input logic                               free_i,
    input cl_job_t                            step_job_i,
    input logic                               ctx_we_i,
    input cl_status_e                         ctx_status_i,
    input logic                               cpl_push_i,
    input logic                               cpl_load_i,
    input logic                               abort_take_i,
    input logic                               abort_done_i,
    input cl_job_t                            abort_job_i,
    input logic                               abort_valid_i,
    input cl_abort_ack_t                      abort_ack_i,
    input logic                               cpl_valid_i,
    input logic                               cpl_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input cl_cpl_t                            cpl_i,
    input cl_dec_req_t                        dec_req_i,
    input cl_soft_valid_t [CL_SOFT_SLOTS-1:0] soft_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                               dec_req_valid_i,
    input logic                               idle_i
);

  logic          [CL_JOBS-1:0] accepted_q;
  logic          [CL_JOBS-1:0] decided_q;
  cl_status_e    [CL_JOBS-1:0] decided_status_q;
  logic          [CL_JOBS-1:0] stopping_q;
  cl_abort_ack_t               acks_seen_q;
  logic                        cpl_taken;
  logic                        outcome_latch;

  assign cpl_taken = cpl_valid_i && cpl_ready_i;
  assign outcome_latch = cpl_push_i || abort_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      decided_q <= '0;
      decided_status_q <= '0;
      stopping_q <= '0;
      acks_seen_q <= '0;
    end else begin
      if (alloc_i) begin
        accepted_q[step_job_i] <= 1'b1;
        decided_q[step_job_i]  <= 1'b0;
      end
      if (cpl_taken) accepted_q[cpl_i.job] <= 1'b0;
      if (outcome_latch && (alloc_i || !decided_q[step_job_i])) begin
        decided_q[step_job_i] <= 1'b1;
        decided_status_q[step_job_i] <= ctx_status_i;
      end
      if (abort_take_i) stopping_q[step_job_i] <= 1'b1;
      if (abort_done_i) stopping_q[abort_job_i] <= 1'b0;
      if (abort_valid_i) begin
        acks_seen_q <= '0;
      end else begin
        acks_seen_q <= acks_seen_q | abort_ack_i;
      end
    end
  end

  // verilog_format: off
  `CL_ASSERT(cl_sched_completion_accepted, cpl_taken |-> accepted_q[cpl_i.job])
  `CL_ASSERT(cl_sched_completion_before_reuse,
             (alloc_i || free_i) |-> !accepted_q[step_job_i])
  `CL_ASSERT(cl_sched_completion_all_written, idle_i |-> (accepted_q == '0))
  `CL_ASSERT(cl_sched_outcome_latched_once, (outcome_latch && !alloc_i && decided_q[step_job_i])
                                            |-> (cpl_push_i && !abort_take_i))
  `CL_ASSERT(cl_sched_outcome_kept,
             (ctx_we_i && !alloc_i && decided_q[step_job_i])
             |-> (ctx_status_i == decided_status_q[step_job_i]))
  `CL_ASSERT(cl_sched_outcome_in_completion,
             cpl_taken |-> (decided_q[cpl_i.job] && (cpl_i.status == decided_status_q[cpl_i.job])))
  `CL_ASSERT(cl_sched_completion_after_acks,
             (cpl_push_i || cpl_load_i) |-> !stopping_q[step_job_i])
  `CL_ASSERT(cl_sched_abort_done_after_acks,
             abort_done_i |-> (stopping_q[abort_job_i] && (acks_seen_q == '1)))
  // verilog_format: on

  // A decode from a slot finds the planes of its mode valid in cl_soft
  cl_soft_valid_t dec_planes;

  assign dec_planes = (dec_req_i.mode == CL_MODE_SOFT3) ? cl_soft_valid_t'(5'b11111)
                                                        : cl_soft_valid_t'(5'b00111);

  // verilog_format: off
  `CL_ASSERT(cl_sched_soft_decode_planes_valid,
             (dec_req_valid_i && (dec_req_i.src == CL_SRC_SLOT))
             |-> ((soft_valid_i[dec_req_i.soft_slot] & dec_planes) == dec_planes))
  // verilog_format: on

endmodule
