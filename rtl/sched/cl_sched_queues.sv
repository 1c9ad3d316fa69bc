// Job queues of the scheduler, one per kind of command that waits on another
// unit; a job is in each queue at most once
`include "cl_assert.svh"

module cl_sched_queues
  import cl_pkg::*;
  import cl_job_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic       [CL_QUEUES-1:0] push_i,
    input  cl_jobref_t                 push_owner_i,
    output logic       [CL_QUEUES-1:0] valid_o,
    input  logic       [CL_QUEUES-1:0] pop_i,
    output cl_jobref_t [CL_QUEUES-1:0] head_o
);

  localparam int unsigned CountBits = $clog2(CL_JOBS + 1);

  logic [CL_QUEUES-1:0]                push_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CL_QUEUES-1:0][CountBits-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar q = 0; q < CL_QUEUES; q++) begin : g_queue
    cl_fifo #(
        .T    (cl_jobref_t),
        .DEPTH(CL_JOBS)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(push_i[q]),
        .push_ready_o(push_ready[q]),
        .push_data_i (push_owner_i),
        .pop_valid_o (valid_o[q]),
        .pop_ready_i (pop_i[q]),
        .pop_data_o  (head_o[q]),
        .count_o     (count[q])
    );
  end

  `CL_ASSERT(cl_sched_queues_room, (push_i & ~push_ready) == '0)
  `CL_ASSERT(cl_sched_queues_pop_valid, (pop_i & ~valid_o) == '0)

endmodule
