// Sense result applied to its job's context
//
// A retry or valley read moves its job to the decode of the staged read, and
// the senses of a sweep or soft step are counted down until the last one
// decides the step. A result the job no longer waits for (after an abort, a
// completion or a failed read) only counts the sense as returned and frees
// its staging slot. Member senses of the XOR step belong to cl_sched_xor.
`include "cl_assert.svh"

module cl_sched_sense_done
  import cl_pkg::*;
  import cl_job_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           valid_i,
    input  logic           live_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_sense_done_t sense_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cl_job_ctx_t    ctx_i,
    output cl_job_ctx_t    ctx_o,
    output logic           stale_o,
    output logic           fail_o,
    output cl_reason_e     fail_reason_o,
    output logic           slot_free_o,
    output logic           dec_push_o,
    output logic           valley_push_o,
    output logic           soft_release_o,
    output logic           free_o,
    output logic           quarantine_dec_o
);

  function automatic cl_count_t magnitude(cl_disparity_t value);
    return cl_count_t'(value[CL_DISPARITY_BITS-1] ? -value : value);
  endfunction

  logic        ended;
  logic        member_sense;
  logic        staged_sense;
  logic        last_sense;
  logic        read_sense;
  logic        group_sense;
  logic        first_failure;
  cl_reason_e  group_reason;
  logic        closer;
  cl_offsets_t soft_center;

  assign ended = (ctx_i.state == CL_JOB_DONE) || (ctx_i.state == CL_JOB_QUARANTINE);
  assign member_sense = (ctx_i.state == CL_JOB_XOR_RUN) && (sense_done_i.role >= CL_ROLE_XOR_BASE);
  assign staged_sense = (sense_done_i.role == CL_ROLE_READ)
      || (sense_done_i.role >= CL_ROLE_XOR_BASE);
  assign last_sense = (ctx_i.senses == CL_SENSE_COUNT_BITS'(1'b1));
  assign soft_center = ctx_i.searched ? ctx_i.best : ctx_i.center;

  // Sense results the job waits for
  assign read_sense = ((ctx_i.state == CL_JOB_RETRY_SENSE) || (ctx_i.state == CL_JOB_VALLEY_SENSE))
      && (sense_done_i.role == CL_ROLE_READ);
  assign group_sense = ((ctx_i.state == CL_JOB_VALLEY_SWEEP) || (ctx_i.state == CL_JOB_SOFT_SENSE))
      && (sense_done_i.role != CL_ROLE_READ);

  // The first failure in role order decides the reason of a sweep or soft step
  assign first_failure = !sense_done_i.ok
      && (!ctx_i.sense_failed || (sense_done_i.role < ctx_i.fail_role));
  assign group_reason = first_failure ? sense_done_i.reason : ctx_i.reason;

  // Retry read closer to balanced ones and zeros than the center so far
  assign closer = !ctx_i.center_known || (magnitude(
      sense_done_i.disparity
  ) < ctx_i.center_disparity);

  always_comb begin
    ctx_o = ctx_i;
    stale_o = 1'b0;
    fail_o = 1'b0;
    fail_reason_o = CL_REASON_NONE;
    slot_free_o = 1'b0;
    dec_push_o = 1'b0;
    valley_push_o = 1'b0;
    soft_release_o = 1'b0;
    free_o = 1'b0;
    quarantine_dec_o = 1'b0;

    if (!live_i) begin
      stale_o = 1'b1;
    end else begin
      ctx_o.senses = ctx_i.senses - 1'b1;
      if (member_sense) begin
        // Slots of members are the lane's, and the lane fails the step once
        // its member in decode has ended
      end else if (read_sense) begin
        if (sense_done_i.ok) begin
          if ((ctx_i.state == CL_JOB_RETRY_SENSE) && closer) begin
            ctx_o.center_known = 1'b1;
            ctx_o.center_disparity = magnitude(sense_done_i.disparity);
            ctx_o.center = sense_done_i.offsets;
          end
          ctx_o.slot = sense_done_i.slot;
          ctx_o.read_entry = sense_done_i.entry;
          ctx_o.read_offsets = sense_done_i.offsets;
          ctx_o.state = (ctx_i.state == CL_JOB_RETRY_SENSE) ? CL_JOB_RETRY_DECODE
                                                             : CL_JOB_VALLEY_DECODE;
          dec_push_o = 1'b1;
        end else begin
          slot_free_o = 1'b1;
          fail_o = 1'b1;
          fail_reason_o = sense_done_i.reason;
        end
      end else if (group_sense) begin
        // Sweep and soft senses report the center of their command
        if (!ctx_i.center_known) begin
          ctx_o.center_known = 1'b1;
          ctx_o.center = sense_done_i.offsets;
        end
        if (first_failure) begin
          ctx_o.sense_failed = 1'b1;
          ctx_o.fail_role = sense_done_i.role;
          ctx_o.reason = sense_done_i.reason;
        end
        if (last_sense) begin
          if (ctx_i.sense_failed || !sense_done_i.ok) begin
            ctx_o.planes_valid = 1'b0;
            fail_o = 1'b1;
            fail_reason_o = group_reason;
          end else if (ctx_i.state == CL_JOB_VALLEY_SWEEP) begin
            ctx_o.state   = CL_JOB_VALLEY_SEARCH;
            valley_push_o = 1'b1;
          end else begin
            ctx_o.planes_valid = 1'b1;
            ctx_o.read_entry = '0;
            ctx_o.read_offsets = ctx_i.center_known ? soft_center : sense_done_i.offsets;
            ctx_o.state = CL_JOB_SOFT_DECODE;
            dec_push_o = 1'b1;
          end
        end
      end else begin
        // A read the job no longer waits for still holds its slot
        slot_free_o = staged_sense;
        if (ended && last_sense && ctx_i.soft_held) begin
          soft_release_o = 1'b1;
          ctx_o.soft_held = 1'b0;
          ctx_o.planes_valid = 1'b0;
        end
        if ((ctx_i.state == CL_JOB_QUARANTINE) && last_sense) begin
          free_o = 1'b1;
          quarantine_dec_o = 1'b1;
        end
      end
    end
  end

  // verilog_format: off
  `CL_ASSERT(cl_sched_sense_done_outstanding, (valid_i && live_i) |-> (ctx_i.senses != '0))
  `CL_ASSERT(cl_sched_sense_done_expected,
             (valid_i && live_i && (sense_done_i.role != CL_ROLE_READ))
             |-> (group_sense || member_sense || ended || (ctx_i.state == CL_JOB_ABORTING)))
  // verilog_format: on

endmodule
