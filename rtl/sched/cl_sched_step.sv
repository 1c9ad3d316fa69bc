// Step machine of the scheduler, the processing stage of the event pipeline
//
// Each cycle we take one event and the context of its job, and produce the
// next context and the actions of the event. Outside the XOR step a job
// waits on one thing at a time (a decode, the senses of one command, a valley
// search, a soft slot, the acknowledges of its abort or room for its
// completion), so an event either moves the ladder on or is dropped. Commands
// that carry a context payload are queued by job and built later by an issue
// event. In the XOR step the job's members are sequenced by cl_sched_xor,
// whose verdict we apply to the context.
`include "cl_assert.svh"

module cl_sched_step
  import cl_pkg::*;
  import cl_job_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_cfg_t         cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            evt_valid_i,
    input  cl_job_evt_t     evt_i,
    input  logic            live_i,
    input  cl_desc_t        desc_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_sense_done_t  sense_done_i,
    input  cl_dmem_evt_t    dmem_evt_i,
    input  cl_post_result_t post_result_i,
    input  cl_valley_rsp_t  valley_rsp_i,
    input  cl_xor_evt_t     xor_evt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cl_soft_slot_t   soft_grant_i,
    input  logic            abort_timeout_i,
    input  cl_xor_verdict_t xor_verdict_i,
    input  logic            xor_has_lane_i,
    input  cl_job_ctx_t     ctx_i,
    output logic            ctx_we_o,
    output cl_job_ctx_t     ctx_o,
    output cl_step_act_t    act_o,
    output logic            alloc_o,
    output logic            open_o,
    output logic            abort_drop_o,
    output cl_dec_req_t     dec_req_o,
    output cl_sense_cmd_t   sense_cmd_o,
    output cl_valley_req_t  valley_req_o,
    output cl_cpl_t         cpl_o,
    output cl_soft_claim_t  soft_claim_o,
    output cl_soft_slot_t   soft_release_o,
    output cl_slot_free_t   slot_free_o,
    output cl_hist_update_t hist_upd_o,
    output logic            log_valid_o,
    output cl_log_t         log_o
);

  localparam int unsigned SweepLevelsTwo = 2 * CL_SWEEP_POSITIONS;
  localparam int unsigned SweepLevelsThree = 3 * CL_SWEEP_POSITIONS;

  typedef logic [CL_SENSE_COUNT_BITS-1:0] sense_count_t;

  // Senses created by one sense command
  function automatic sense_count_t command_senses(cl_job_state_e state, cl_step_e step, logic added,
                                                  cl_page_type_e page_type);
    sense_count_t count;
    count = sense_count_t'(1);
    if (state == CL_JOB_VALLEY_SWEEP) begin
      count = (page_type == CL_PAGE_MIDDLE) ? sense_count_t'(SweepLevelsThree)
                                            : sense_count_t'(SweepLevelsTwo);
    end else if (state == CL_JOB_SOFT_SENSE) begin
      if (step == CL_STEP_SOFT2) begin
        count = sense_count_t'(3);
      end else begin
        count = added ? sense_count_t'(2) : sense_count_t'(CL_SOFT_SENSES);
      end
    end
    return count;
  endfunction

  // Lowest step set in the mask
  function automatic cl_step_e first_step(cl_step_mask_t mask);
    cl_step_e step;
    step = CL_STEP_NONE;
    for (int i = CL_STEPS - 1; i >= 0; i--) begin
      if (mask[i]) step = cl_step_e'(i);
    end
    return step;
  endfunction

  cl_job_t                          job;
  cl_step_mask_t                    later_steps;
  logic                             drop;
  logic                             stale;
  logic                             decoding;
  logic                             staged_decode;
  logic                             soft_decode;
  logic                             fail;
  cl_reason_e                       fail_reason;
  logic                             decode_failed;
  cl_reason_e                       decode_reason;
  logic                             start;
  logic                             held;
  cl_step_e                         start_step;
  logic                             finish;
  cl_status_e                       finish_status;
  cl_reason_e                       finish_reason;
  logic          [CL_WALK_BITS-1:0] walk_next;
  logic                             restart;
  logic                             ended;
  logic                             member_decode;
  logic                             rebuild_wait;

  assign job = evt_i.owner.job;

  // New job
  cl_desc_check_t check;
  logic           bad;
  cl_step_mask_t  runnable;
  cl_job_ctx_t    desc_ctx;

  cl_sched_desc u_desc (
      .desc_i    (desc_i),
      .check_o   (check),
      .bad_o     (bad),
      .runnable_o(runnable),
      .ctx_o     (desc_ctx)
  );

  // Steps after the one that runs
  assign later_steps = ctx_i.step_mask & ~((cl_step_mask_t'(2) << ctx_i.step) - 1'b1);

  assign walk_next = ctx_i.walk + 1'b1;
  assign restart = (ctx_i.restarts < cfg_i.restart_limit);
  assign ended = (ctx_i.state == CL_JOB_DONE) || (ctx_i.state == CL_JOB_QUARANTINE);
  assign member_decode = (ctx_i.state == CL_JOB_XOR_RUN);
  assign rebuild_wait = (ctx_i.state == CL_JOB_XOR_REBUILD);
  assign staged_decode = (ctx_i.state == CL_JOB_RETRY_DECODE)
      || (ctx_i.state == CL_JOB_VALLEY_DECODE);
  assign soft_decode = (ctx_i.state == CL_JOB_SOFT_DECODE);
  assign decoding = (ctx_i.state == CL_JOB_HARD_DECODE) || staged_decode || soft_decode;

  // Sense results
  cl_job_ctx_t sense_ctx;
  logic        sense_stale;
  logic        sense_fail;
  cl_reason_e  sense_fail_reason;
  logic        sense_slot_free;
  logic        sense_dec_push;
  logic        sense_valley_push;
  logic        sense_soft_release;
  logic        sense_free;
  logic        sense_quarantine_dec;

  cl_sched_sense_done u_sense_done (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (evt_valid_i && (evt_i.kind == CL_EVT_SENSE)),
      .live_i          (live_i),
      .sense_done_i    (sense_done_i),
      .ctx_i           (ctx_i),
      .ctx_o           (sense_ctx),
      .stale_o         (sense_stale),
      .fail_o          (sense_fail),
      .fail_reason_o   (sense_fail_reason),
      .slot_free_o     (sense_slot_free),
      .dec_push_o      (sense_dec_push),
      .valley_push_o   (sense_valley_push),
      .soft_release_o  (sense_soft_release),
      .free_o          (sense_free),
      .quarantine_dec_o(sense_quarantine_dec)
  );

  // Load events and decode results
  cl_job_ctx_t result_ctx;
  cl_result_t  result;

  cl_sched_result u_result (
      .post_i        (evt_i.kind == CL_EVT_POST),
      .live_i        (live_i),
      .restart_i     (restart),
      .member_stale_i(xor_verdict_i.stale),
      .dmem_evt_i    (dmem_evt_i),
      .post_result_i (post_result_i),
      .ctx_i         (ctx_i),
      .ctx_o         (result_ctx),
      .result_o      (result)
  );

  always_comb begin
    ctx_o = ctx_i;
    act_o = '0;
    drop = 1'b0;
    stale = 1'b0;
    abort_drop_o = 1'b0;
    soft_claim_o = '{owner: evt_i.owner, slot: ctx_i.soft_slot};
    soft_release_o = ctx_i.soft_slot;
    slot_free_o = '{job: job, slot: ctx_i.slot};
    log_valid_o = 1'b0;
    log_o = '{info: '0, gen: evt_i.owner.gen, job: job, code: CL_LOG_SENSE_FAIL};
    fail = 1'b0;
    fail_reason = CL_REASON_NONE;
    decode_failed = 1'b0;
    decode_reason = CL_REASON_NONE;
    start = 1'b0;
    start_step = CL_STEP_NONE;
    held = 1'b0;
    finish = 1'b0;
    finish_status = CL_STATUS_DELIVERED;
    finish_reason = CL_REASON_NONE;

    unique case (evt_i.kind)
      // New job
      CL_EVT_DESC: begin
        ctx_o = desc_ctx;
        if (bad) begin
          finish = 1'b1;
          finish_status = CL_STATUS_BAD_DESCRIPTOR;
          log_valid_o = 1'b1;
          log_o.code = CL_LOG_BAD_DESCRIPTOR;
          log_o.info = CL_LOG_INFO_BITS'(check);
        end else if (runnable != '0) begin
          start = 1'b1;
          start_step = first_step(runnable);
        end else begin
          finish = 1'b1;
          finish_status = CL_STATUS_UNCORRECTABLE;
          finish_reason = CL_REASON_NO_STEP;
        end
      end

      // Stripe started in cl_xor on a lane of its own
      CL_EVT_XOR_START: begin
        if (xor_verdict_i.start) begin
          ctx_o.xor_lane = xor_verdict_i.lane;
          ctx_o.state = CL_JOB_XOR_RUN;
        end else begin
          drop = 1'b1;
        end
      end

      // Member sense or decode sent, or the lane has ended
      CL_EVT_XOR_LANE: begin
        if (xor_verdict_i.stale) begin
          drop = 1'b1;
        end else begin
          if (xor_verdict_i.sense) begin
            ctx_o.senses = ctx_i.senses + 1'b1;
          end
          if (xor_verdict_i.rebuild) begin
            ctx_o.state = CL_JOB_XOR_REBUILD;
          end
          if (xor_verdict_i.fail) begin
            fail = 1'b1;
            fail_reason = xor_verdict_i.reason;
          end
          if (xor_verdict_i.finish) begin
            finish = 1'b1;
            finish_status = ctx_i.status;
            finish_reason = ctx_i.reason;
          end
        end
      end

      // Member records and accumulator errors
      CL_EVT_XOR: begin
        if (live_i && rebuild_wait && (xor_evt_i.kind == CL_XOR_EVT_MEMORY)) begin
          log_valid_o = 1'b1;
          log_o.code = CL_LOG_MEM_UNCORRECTED;
          log_o.info = CL_LOG_INFO_BITS'(CL_MEM_XOR);
          fail = 1'b1;
          fail_reason = CL_REASON_MEMORY;
        end else if (!live_i || !member_decode || xor_verdict_i.stale) begin
          stale = 1'b1;
        end
      end

      // Requests built from the context
      CL_EVT_ISSUE_DECODE: begin
        if (live_i && decoding) begin
          act_o.dec_load = 1'b1;
        end else begin
          drop = 1'b1;
        end
      end

      CL_EVT_ISSUE_SENSE: begin
        if (live_i && ((ctx_i.state == CL_JOB_RETRY_SENSE) || (ctx_i.state == CL_JOB_VALLEY_SWEEP)
                       || (ctx_i.state == CL_JOB_VALLEY_SENSE)
                       || (ctx_i.state == CL_JOB_SOFT_SENSE))) begin
          act_o.sense_load = 1'b1;
          ctx_o.senses = ctx_i.senses +
              command_senses(ctx_i.state, ctx_i.step, ctx_i.soft_added, ctx_i.page_type);
          if (ctx_i.state == CL_JOB_RETRY_SENSE) begin
            ctx_o.retry_reads = ctx_i.retry_reads + 1'b1;
          end
        end else begin
          drop = 1'b1;
        end
      end

      CL_EVT_ISSUE_VALLEY: begin
        if (live_i && (ctx_i.state == CL_JOB_VALLEY_SEARCH)) begin
          act_o.valley_load = 1'b1;
        end else begin
          drop = 1'b1;
        end
      end

      CL_EVT_ISSUE_CPL: begin
        if (live_i && (ctx_i.state == CL_JOB_DONE)) begin
          act_o.cpl_load = 1'b1;
        end else begin
          drop = 1'b1;
        end
      end

      // Completion record in the ring
      CL_EVT_WRITTEN: begin
        act_o.active_dec = 1'b1;
        if (ctx_i.senses == '0) begin
          act_o.free = 1'b1;
        end else begin
          ctx_o.state = CL_JOB_QUARANTINE;
          act_o.quarantine_inc = 1'b1;
        end
      end

      // Abort or watchdog expiry, a no-op once the outcome is decided
      CL_EVT_ABORT: begin
        if (live_i && !ended && (ctx_i.state != CL_JOB_ABORTING)) begin
          act_o.abort_take = 1'b1;
          act_o.close = 1'b1;
          ctx_o.slot_held = staged_decode;
          ctx_o.status = abort_timeout_i ? CL_STATUS_TIMEOUT : CL_STATUS_ABORTED;
          ctx_o.state = CL_JOB_ABORTING;
          if (abort_timeout_i) begin
            log_valid_o = 1'b1;
            log_o.code  = CL_LOG_TIMEOUT;
            log_o.info  = CL_LOG_INFO_BITS'(ctx_i.step);
          end
        end else begin
          abort_drop_o = 1'b1;
          drop = 1'b1;
        end
      end

      // Every unit has let the job go. The staged read of a withdrawn decode
      // is freed here, and the soft slot once no sense of the job is out.
      CL_EVT_ABORT_DONE: begin
        act_o.slot_free = ctx_i.slot_held;
        ctx_o.slot_held = 1'b0;
        if (!xor_has_lane_i) begin
          finish = 1'b1;
          finish_status = ctx_i.status;
          finish_reason = ctx_i.reason;
        end
      end

      // Soft slot for a waiting job; cl_sched takes the slot back when the
      // grant is dropped
      CL_EVT_SOFT_GRANT: begin
        if (live_i && (ctx_i.state == CL_JOB_SOFT_WAIT)) begin
          act_o.soft_claim = 1'b1;
          soft_claim_o.slot = soft_grant_i;
          ctx_o.soft_held = 1'b1;
          ctx_o.soft_slot = soft_grant_i;
          ctx_o.state = CL_JOB_SOFT_SENSE;
          act_o.sense_push = 1'b1;
        end else begin
          drop = 1'b1;
        end
      end

      // Valley search result
      CL_EVT_VALLEY: begin
        if (!live_i || (ctx_i.state != CL_JOB_VALLEY_SEARCH)) begin
          stale = 1'b1;
        end else begin
          ctx_o.searched = 1'b1;
          ctx_o.best = valley_rsp_i.best;
          ctx_o.state = CL_JOB_VALLEY_SENSE;
          act_o.sense_push = 1'b1;
        end
      end

      // Sense result
      CL_EVT_SENSE: begin
        ctx_o = sense_ctx;
        stale = sense_stale;
        fail = sense_fail;
        fail_reason = sense_fail_reason;
        act_o.slot_free = sense_slot_free;
        slot_free_o.slot = sense_done_i.slot;
        act_o.dec_push = sense_dec_push;
        act_o.valley_push = sense_valley_push;
        act_o.soft_release = sense_soft_release;
        act_o.free = sense_free;
        act_o.quarantine_dec = sense_quarantine_dec;
      end

      // Load events and decode results
      CL_EVT_DMEM, CL_EVT_POST: begin
        ctx_o = result_ctx;
        stale = result.stale;
        fail = result.fail;
        fail_reason = result.fail_reason;
        decode_failed = result.decode_failed;
        decode_reason = result.decode_reason;
        finish = result.finish;
        finish_status = result.finish_status;
        finish_reason = result.finish_reason;
        act_o.slot_free = result.slot_free;
        act_o.dec_push = result.dec_push;
        act_o.soft_wait_push = result.soft_wait_push;
        act_o.soft_release = result.soft_release;
        act_o.hist_upd = result.hist_upd;
        log_valid_o = result.log;
        log_o.code = result.log_code;
        log_o.info = result.log_info;
      end

      default: begin
        drop = 1'b1;
      end
    endcase

    // A failed decode of the walk goes on with the next position
    if (decode_failed) begin
      if ((ctx_i.step == CL_STEP_RETRY) && (32'(walk_next) < 32'(cfg_i.retry_limit))) begin
        ctx_o.reason = decode_reason;
        ctx_o.walk = walk_next;
        ctx_o.state = CL_JOB_RETRY_SENSE;
        act_o.sense_push = 1'b1;
      end else begin
        fail = 1'b1;
        fail_reason = decode_reason;
      end
    end

    // A failed step hands over to the next built step or ends the job
    if (fail) begin
      ctx_o.reason = fail_reason;
      if (later_steps != '0) begin
        start = 1'b1;
        start_step = first_step(later_steps);
      end else begin
        finish = 1'b1;
        finish_status = CL_STATUS_UNCORRECTABLE;
        finish_reason = fail_reason;
      end
    end

    // Slot of an earlier soft step, never of the previous job of a context
    held = ctx_o.soft_held;

    // Step entry
    if (start) begin
      ctx_o.step = start_step;
      ctx_o.sense_failed = 1'b0;
      unique case (start_step)
        CL_STEP_HARD: begin
          ctx_o.state = CL_JOB_HARD_DECODE;
          act_o.dec_push = 1'b1;
        end
        CL_STEP_RETRY: begin
          ctx_o.walk = '0;
          ctx_o.state = CL_JOB_RETRY_SENSE;
          act_o.sense_push = 1'b1;
        end
        CL_STEP_VALLEY: begin
          ctx_o.state = CL_JOB_VALLEY_SWEEP;
          act_o.sense_push = 1'b1;
        end
        CL_STEP_XOR: begin
          ctx_o.read_entry = '0;
          ctx_o.read_offsets = '0;
          ctx_o.state = CL_JOB_XOR_WAIT;
          act_o.xor_start_push = 1'b1;
        end
        CL_STEP_SOFT2: begin
          ctx_o.soft_added = 1'b0;
          ctx_o.state = CL_JOB_SOFT_WAIT;
          act_o.soft_wait_push = 1'b1;
        end
        default: begin
          // SOFT3 adds to the SOFT2 slot when its planes are valid and
          // otherwise gives the slot back and waits for a fresh one
          ctx_o.soft_added = held && ctx_o.planes_valid;
          if (ctx_o.soft_added) begin
            ctx_o.state = CL_JOB_SOFT_SENSE;
            act_o.sense_push = 1'b1;
          end else begin
            ctx_o.state = CL_JOB_SOFT_WAIT;
            act_o.soft_wait_push = 1'b1;
          end
        end
      endcase
    end

    // Outcome latched, completion queued
    if (finish) begin
      act_o.close = 1'b1;
      ctx_o.status = finish_status;
      ctx_o.reason = finish_reason;
      ctx_o.state = CL_JOB_DONE;
      act_o.cpl_push = 1'b1;
    end

    // The soft slot goes back once the job leaves the soft steps or SOFT3
    // cannot use it
    if (held && (ctx_o.senses == '0)
        && (finish || (start && !((start_step == CL_STEP_SOFT3) && ctx_o.soft_added)))) begin
      act_o.soft_release = 1'b1;
      ctx_o.soft_held = 1'b0;
      ctx_o.planes_valid = 1'b0;
    end

    if (stale) begin
      drop = 1'b1;
      log_valid_o = 1'b1;
      log_o.code = CL_LOG_INTERNAL;
      log_o.info = CL_LOG_INFO_BITS'(evt_i.kind);
      log_o.info[CL_LOG_STALE_FLAG] = 1'b1;
    end

    ctx_we_o = evt_valid_i && !drop;
    if (!evt_valid_i || drop) begin
      act_o = '0;
    end
    if (!evt_valid_i) begin
      log_valid_o  = 1'b0;
      abort_drop_o = 1'b0;
    end
  end

  // A descriptor event is never dropped, so the allocation and the watchdog
  // start depend on the event register alone
  assign alloc_o = evt_valid_i && (evt_i.kind == CL_EVT_DESC);
  assign open_o  = alloc_o && !bad && (runnable != '0);

  cl_sched_cmd u_cmd (
      .cfg_i       (cfg_i),
      .owner_i     (evt_i.owner),
      .ctx_i       (ctx_i),
      .dec_req_o   (dec_req_o),
      .sense_cmd_o (sense_cmd_o),
      .valley_req_o(valley_req_o),
      .hist_upd_o  (hist_upd_o)
  );

  cl_sched_cpl u_cpl (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(act_o.cpl_load),
      .job_i  (job),
      .ctx_i  (ctx_i),
      .cpl_o  (cpl_o)
  );

  // verilog_format: off
  `CL_ASSERT(cl_sched_step_kind_known, evt_valid_i |-> !$isunknown(evt_i.kind))
  `CL_ASSERT(cl_sched_step_written_live,
             (evt_valid_i && (evt_i.kind == CL_EVT_WRITTEN))
             |-> (live_i && (ctx_i.state == CL_JOB_DONE)))
  `CL_ASSERT(cl_sched_step_result_expected,
             (evt_valid_i && ((evt_i.kind == CL_EVT_DMEM) || (evt_i.kind == CL_EVT_POST)) && live_i)
             |-> (decoding || member_decode || rebuild_wait || ended
                  || (ctx_i.state == CL_JOB_ABORTING)))
  `CL_ASSERT(cl_sched_step_erased_checked,
             (evt_valid_i && (evt_i.kind == CL_EVT_DMEM) && live_i
              && (dmem_evt_i.kind == CL_DMEM_EVT_ERASED)) |-> (ctx_i.first_read && !soft_decode))
  `CL_ASSERT(cl_sched_step_sense_count_max,
             act_o.sense_load
             |-> ((32'(ctx_i.senses) + 32'(command_senses(ctx_i.state, ctx_i.step,
                                                          ctx_i.soft_added, ctx_i.page_type)))
                  < (1 << CL_SENSE_COUNT_BITS)))
  `CL_ASSERT(cl_sched_step_restart_limit,
             (ctx_we_o && !alloc_o && (ctx_o.restarts != ctx_i.restarts))
             |-> ((ctx_o.restarts == ctx_i.restarts + 1'b1) && restart))
  // A rebuild result is taken only in the XOR step, where no walk goes on. The
  // context word of a stale or unknown tag can hold anything, so only live ones count.
  `CL_ASSERT(cl_sched_step_rebuild_in_xor,
             (evt_valid_i && live_i && rebuild_wait) |-> (ctx_i.step == CL_STEP_XOR))
  `CL_ASSERT(cl_sched_step_abort_done_aborting,
             (evt_valid_i && (evt_i.kind == CL_EVT_ABORT_DONE))
             |-> (live_i && (ctx_i.state == CL_JOB_ABORTING)))
  // Steps wait for every sense of their command
  `CL_ASSERT(cl_sched_step_idle_senses_at_start, (ctx_we_o && start) |-> (ctx_o.senses == '0))
  `CL_ASSERT(cl_sched_step_valley_after_sweep,
             act_o.valley_load |-> ((ctx_i.senses == '0) && !ctx_i.sense_failed && ctx_i.center_known))
  `CL_ASSERT(cl_sched_step_soft_release_quiet, act_o.soft_release |-> (ctx_o.senses == '0))
  `CL_ASSERT(cl_sched_step_soft_release_held, act_o.soft_release |-> ctx_i.soft_held)
  `CL_ASSERT(cl_sched_step_soft_decode_planes,
             (act_o.dec_load && soft_decode) |-> (ctx_i.soft_held && ctx_i.planes_valid))
  `CL_ASSERT(cl_sched_step_soft_claim_quiet, act_o.soft_claim |-> (ctx_i.senses == '0))
  `CL_ASSERT(cl_sched_step_soft_claim_unheld, act_o.soft_claim |-> !ctx_i.soft_held)
  // verilog_format: on

endmodule
