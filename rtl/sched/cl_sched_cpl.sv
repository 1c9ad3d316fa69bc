// Completion record of a job from its context
`include "cl_assert.svh"

module cl_sched_cpl
  import cl_pkg::*;
  import cl_job_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  cl_job_t     job_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_job_ctx_t ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cl_cpl_t     cpl_o
);

  localparam int unsigned DisparityBits = 32;

  logic [DisparityBits-1:0] disparity;

  // Ones minus zeros over the N bits of the last read loaded, in two's
  // complement
  assign disparity = CL_N - DisparityBits'({ctx_i.zero_count, 1'b0});

  always_comb begin
    cpl_o = '0;
    cpl_o.desc_tag = ctx_i.desc_tag;
    cpl_o.job = job_i;
    cpl_o.status = ctx_i.status;
    cpl_o.last_step = ctx_i.step;
    cpl_o.reason = ctx_i.reason;
    cpl_o.iterations = ctx_i.iterations;
    cpl_o.iterations_total = ctx_i.iterations_total;
    cpl_o.miscorrections = ctx_i.miscorrections;
    cpl_o.corrected_bits = ctx_i.corrected_bits;
    cpl_o.retry_reads = 16'(ctx_i.retry_reads);
    cpl_o.ones_disparity = $signed(ctx_i.loaded ? disparity : '0);
    cpl_o.offset0 = ctx_i.offsets[0];
    cpl_o.offset1 = ctx_i.offsets[1];
    cpl_o.offset2 = ctx_i.offsets[2];
    cpl_o.offset3 = ctx_i.offsets[3];
    cpl_o.offset4 = ctx_i.offsets[4];
    cpl_o.offset5 = ctx_i.offsets[5];
    cpl_o.offset6 = ctx_i.offsets[6];
    cpl_o.retry_entry = 8'(ctx_i.entry);
    cpl_o.restarts = 8'(ctx_i.restarts);
  end

  `CL_ASSERT(cl_sched_cpl_zero_count_range,
             (valid_i && ctx_i.loaded) |-> (32'(ctx_i.zero_count) <= CL_N))
  `CL_ASSERT(cl_sched_cpl_status_known, valid_i |-> !$isunknown(ctx_i.status))

endmodule
