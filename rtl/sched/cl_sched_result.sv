// Results of a job's decode: load events from cl_dmem and decode results
// from cl_post, with the restart after a double-bit error
`include "cl_assert.svh"

module cl_sched_result
  import cl_pkg::*;
  import cl_job_pkg::*;
(
    input  logic            post_i,
    input  logic            live_i,
    input  logic            restart_i,
    input  logic            member_stale_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_dmem_evt_t    dmem_evt_i,
    input  cl_post_result_t post_result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cl_job_ctx_t     ctx_i,
    output cl_job_ctx_t     ctx_o,
    output cl_result_t      result_o
);

  localparam logic [CL_ITER_TOTAL_BITS-1:0] IterTotalMax = '1;
  localparam logic [7:0] MiscorrectionsMax = '1;
  localparam int unsigned IterSumBits = CL_ITER_TOTAL_BITS + 1;

  logic [IterSumBits-1:0] iter_sum;
  logic                   staged_decode;
  logic                   soft_decode;
  logic                   decoding;
  logic                   member_decode;
  logic                   rebuild_wait;

  assign iter_sum = {1'b0, ctx_i.iterations_total} + IterSumBits'(post_result_i.iterations);
  assign staged_decode = (ctx_i.state == CL_JOB_RETRY_DECODE)
      || (ctx_i.state == CL_JOB_VALLEY_DECODE);
  assign soft_decode = (ctx_i.state == CL_JOB_SOFT_DECODE);
  assign decoding = (ctx_i.state == CL_JOB_HARD_DECODE) || staged_decode || soft_decode;
  assign member_decode = (ctx_i.state == CL_JOB_XOR_RUN);
  assign rebuild_wait = (ctx_i.state == CL_JOB_XOR_REBUILD);

  // Fields of a finished decode, a member's or the job's own. Soft decodes
  // are not hard reads, and members report no read offsets.
  cl_job_ctx_t decoded_ctx;

  always_comb begin
    decoded_ctx = ctx_i;
    decoded_ctx.iterations = post_result_i.iterations;
    decoded_ctx.iterations_total = iter_sum[CL_ITER_TOTAL_BITS] ? IterTotalMax
                                 : iter_sum[CL_ITER_TOTAL_BITS-1:0];
    if (post_result_i.outcome != CL_POST_MEMORY) begin
      decoded_ctx.corrected_bits = post_result_i.corrected_bits;
    end
    if (!soft_decode) begin
      decoded_ctx.loaded = 1'b1;
      decoded_ctx.zero_count = post_result_i.zero_count;
    end
    if (member_decode) begin
      decoded_ctx.entry   = '0;
      decoded_ctx.offsets = '0;
    end else begin
      if (!soft_decode) begin
        decoded_ctx.first_read = 1'b0;
      end
      decoded_ctx.entry   = ctx_i.read_entry;
      decoded_ctx.offsets = ctx_i.read_offsets;
    end
  end

  always_comb begin
    ctx_o = ctx_i;
    result_o = '0;
    result_o.finish_status = CL_STATUS_DELIVERED;
    result_o.log_code = CL_LOG_MEM_UNCORRECTED;

    // Load results from cl_dmem
    if (!post_i) begin
      if (live_i && member_decode) begin
        result_o.stale = member_stale_i;
      end else if (!live_i || !decoding) begin
        result_o.stale = 1'b1;
      end else begin
        result_o.slot_free = staged_decode;
        case (dmem_evt_i.kind)
          CL_DMEM_EVT_LOAD_ERROR: begin
            result_o.fail = 1'b1;
            result_o.fail_reason = CL_REASON_AXI;
          end
          CL_DMEM_EVT_ERASED: begin
            ctx_o.loaded = 1'b1;
            ctx_o.zero_count = dmem_evt_i.zero_count;
            ctx_o.first_read = 1'b0;
            result_o.finish = 1'b1;
            result_o.finish_status = CL_STATUS_ERASED;
          end
          default: begin
            // A double-bit error in the soft slot spoils the stored senses,
            // so a restart senses the step again into a fresh slot
            result_o.log = 1'b1;
            result_o.log_code = CL_LOG_MEM_UNCORRECTED;
            result_o.log_info = CL_LOG_INFO_BITS'(dmem_evt_i.mem);
            result_o.slot_free = 1'b0;
            if (soft_decode) begin
              ctx_o.planes_valid = 1'b0;
            end
            if (restart_i) begin
              ctx_o.restarts = ctx_i.restarts + 1'b1;
              if (soft_decode) begin
                result_o.soft_release = 1'b1;
                ctx_o.soft_held = 1'b0;
                ctx_o.soft_added = 1'b0;
                ctx_o.state = CL_JOB_SOFT_WAIT;
                result_o.soft_wait_push = 1'b1;
              end else begin
                result_o.dec_push = 1'b1;
              end
            end else begin
              result_o.slot_free = staged_decode;
              result_o.fail = 1'b1;
              result_o.fail_reason = CL_REASON_MEMORY;
            end
          end
        endcase
      end

    end else begin
      if (live_i && member_decode && !member_stale_i) begin
        // Member decode: its fields stand until a later member's
        ctx_o = decoded_ctx;
      end else if (!live_i || !(decoding || rebuild_wait)) begin
        result_o.stale = 1'b1;
      end else begin
        // The rebuilt target has no decode of its own, no restart and no
        // walk, so its failures end the XOR step
        result_o.slot_free = staged_decode;
        if (decoding) begin
          ctx_o = decoded_ctx;
        end
        unique case (post_result_i.outcome)
          CL_POST_DELIVERED: begin
            result_o.finish   = 1'b1;
            result_o.hist_upd = (ctx_i.step == CL_STEP_RETRY);
          end
          CL_POST_DELIVERY_ERROR: begin
            result_o.finish = 1'b1;
            result_o.finish_status = CL_STATUS_DELIVERY_ERROR;
            result_o.finish_reason = CL_REASON_AXI;
          end
          CL_POST_MEMORY: begin
            // A decode runs again from its source, which is still held
            result_o.log = 1'b1;
            result_o.log_code = CL_LOG_MEM_UNCORRECTED;
            result_o.log_info = CL_LOG_INFO_BITS'(post_result_i.mem);
            if (restart_i && decoding) begin
              ctx_o.restarts = ctx_i.restarts + 1'b1;
              result_o.slot_free = 1'b0;
              result_o.dec_push = 1'b1;
            end else begin
              result_o.fail = 1'b1;
              result_o.fail_reason = CL_REASON_MEMORY;
            end
          end
          CL_POST_MISCORRECTION: begin
            if (ctx_i.miscorrections != MiscorrectionsMax) begin
              ctx_o.miscorrections = ctx_i.miscorrections + 1'b1;
            end
            result_o.decode_failed = 1'b1;
            result_o.decode_reason = CL_REASON_MISCORRECTION;
          end
          default: begin
            result_o.decode_failed = 1'b1;
            result_o.decode_reason = CL_REASON_ITER_LIMIT;
          end
        endcase
      end
    end
  end

  // verilog_format: off
  `CL_ASSERT_INIT(cl_sched_result_iter_sum_width,
                  $bits(post_result_i.iterations) <= CL_ITER_TOTAL_BITS)
  `CL_ASSERT_INIT(cl_sched_result_miscorrections_width,
                  $bits(MiscorrectionsMax) == $bits(ctx_i.miscorrections))
  // verilog_format: on

endmodule
