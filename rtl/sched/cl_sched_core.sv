// Event pipeline of the scheduler: event pick, context store, step stage,
// XOR member sequencing and command registers
//
// This is cl_sched without its job queues and abort tracking, which cl_sched
// wires around it. The abort handshake comes in for the checks only.
`include "cl_assert.svh"

module cl_sched_core
  import cl_pkg::*;
  import cl_job_pkg::*;
  import cl_reg_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  cl_cfg_t                                 cfg_i,
    input  logic                                    desc_valid_i,
    output logic                                    desc_ready_o,
    input  cl_desc_t                                desc_i,
    output logic                                    cpl_valid_o,
    input  logic                                    cpl_ready_i,
    output cl_cpl_t                                 cpl_o,
    output logic                                    sense_cmd_valid_o,
    input  logic                                    sense_cmd_ready_i,
    output cl_sense_cmd_t                           sense_cmd_o,
    input  logic                                    sense_done_valid_i,
    output logic                                    sense_done_ready_o,
    input  cl_sense_done_t                          sense_done_i,
    output logic                                    slot_free_valid_o,
    input  logic                                    slot_free_ready_i,
    output cl_slot_free_t                           slot_free_o,
    output logic                                    hist_upd_valid_o,
    input  logic                                    hist_upd_ready_i,
    output cl_hist_update_t                         hist_upd_o,
    output logic                                    dec_req_valid_o,
    input  logic                                    dec_req_ready_i,
    output cl_dec_req_t                             dec_req_o,
    input  logic                                    dmem_evt_valid_i,
    output logic                                    dmem_evt_ready_o,
    input  cl_dmem_evt_t                            dmem_evt_i,
    input  logic                                    post_result_valid_i,
    output logic                                    post_result_ready_o,
    input  cl_post_result_t                         post_result_i,
    output logic                                    valley_req_valid_o,
    input  logic                                    valley_req_ready_i,
    output cl_valley_req_t                          valley_req_o,
    input  logic                                    valley_rsp_valid_i,
    output logic                                    valley_rsp_ready_o,
    input  cl_valley_rsp_t                          valley_rsp_i,
    output logic                                    xor_cmd_valid_o,
    input  logic                                    xor_cmd_ready_i,
    output cl_xor_cmd_t                             xor_cmd_o,
    input  logic                                    xor_evt_valid_i,
    output logic                                    xor_evt_ready_o,
    input  cl_xor_evt_t                             xor_evt_i,
    output logic                                    soft_claim_valid_o,
    output cl_soft_claim_t                          soft_claim_o,
    output logic                                    soft_release_valid_o,
    output cl_soft_slot_t                           soft_release_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cl_soft_valid_t  [    CL_SOFT_SLOTS-1:0] soft_valid_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic            [CL_JOB_COUNT_BITS-1:0] active_jobs_o,
    output logic            [CL_JOB_COUNT_BITS-1:0] quarantined_o,
    output logic                                    idle_o,
    output logic                                    log_valid_o,
    input  logic                                    log_ready_i,
    output cl_log_t                                 log_o,
    output logic            [        CL_QUEUES-1:0] queue_push_o,
    output cl_jobref_t                              step_owner_o,
    input  logic            [        CL_QUEUES-1:0] queue_valid_i,
    output logic            [        CL_QUEUES-1:0] queue_pop_o,
    input  cl_jobref_t      [        CL_QUEUES-1:0] queue_head_i,
    input  logic                                    abort_request_i,
    input  cl_job_t                                 abort_job_i,
    output logic                                    abort_grant_o,
    input  logic                                    abort_timeout_i,
    output logic                                    abort_take_o,
    input  logic            [          CL_JOBS-1:0] jobs_open_i,
    output logic                                    open_valid_o,
    output logic            [CL_ABORT_TAG_BITS-1:0] open_tag_o,
    output logic                                    close_valid_o,
    output logic                                    abort_drop_o,
    output logic                                    abort_hold_o,
    input  logic                                    abort_sent_i,
    input  cl_jobref_t                              abort_owner_i,
    input  logic                                    abort_done_request_i,
    output logic                                    abort_done_grant_o,
    output logic                                    fetch_held_o,
    output logic            [CL_ABORT_TAG_BITS-1:0] fetch_tag_o,
    output logic                                    fetch_take_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                    abort_valid_i,
    input  cl_abort_ack_t                           abort_ack_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Reset release
  logic up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Event pipeline front and the step stage's event
  logic                                 e1_valid_q;
  cl_job_evt_t                          e1_evt_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [CL_EVENT_KINDS-1:0] grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 grant_any;
  cl_jobref_t                           e0_owner;
  cl_desc_t                             e1_desc_q;
  cl_sense_done_t                       e1_sense_q;
  cl_dmem_evt_t                         e1_dmem_q;
  cl_post_result_t                      e1_post_q;
  cl_valley_rsp_t                       e1_valley_q;
  cl_xor_evt_t                          e1_xor_q;
  cl_soft_slot_t                        e1_soft_q;
  logic                                 e1_soft_took_q;
  cl_xor_evt_t                          xor_head;
  logic                                 inputs_empty;
  cl_step_act_t                         step_act;
  logic                                 fetch;

  // Free contexts
  logic                                 free_push;
  cl_job_t                              free_push_job;
  logic                                 free_valid;
  logic                                 free_pop;
  cl_job_t                              free_job;
  logic                                 free_filled;
  cl_jobref_t                           free_owner;

  cl_sched_freelist u_freelist (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(free_push),
      .push_job_i  (free_push_job),
      .pop_valid_o (free_valid),
      .pop_ready_i (free_pop),
      .pop_job_o   (free_job),
      .filled_o    (free_filled)
  );

  // Side outputs and command registers
  logic            slot_free_push;
  cl_slot_free_t   slot_free_push_data;
  cl_hist_update_t hist_push_data;
  logic            log_push;
  cl_log_t         log_push_data;
  logic            side_room;
  logic            written_valid;
  cl_jobref_t      written_owner;

  // Soft slot pool
  logic            soft_available;
  cl_soft_slot_t   soft_pick;
  cl_soft_claim_t  soft_claim_data;
  cl_soft_slot_t   soft_release_data;
  logic            soft_return;

  // A queue head whose job ended or was aborted while it waited leaves the
  // queue without taking a soft slot or an XOR lane, so such heads never pile
  // up behind jobs that hold every slot
  logic            soft_head_known;
  logic            soft_head_waits;
  logic            xor_head_known;
  logic            xor_head_waits;

  cl_sched_soft u_soft_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .available_o    (soft_available),
      .pick_o         (soft_pick),
      .take_i         (grant[CL_EVT_SOFT_GRANT] && soft_available),
      .return_valid_i (soft_return),
      .return_i       (e1_soft_q),
      .claim_valid_i  (step_act.soft_claim),
      .claim_i        (soft_claim_data),
      .release_valid_i(step_act.soft_release),
      .release_i      (soft_release_data),
      .claim_valid_o  (soft_claim_valid_o),
      .claim_o        (soft_claim_o),
      .release_valid_o(soft_release_valid_o),
      .release_o      (soft_release_o)
  );

  // Job of the next abort, with its generation
  cl_jobref_t abort_request_owner;

  // XOR member sequencing
  logic       xor_take;
  logic       xor_lane_request;
  cl_jobref_t xor_lane_owner;
  logic       xor_lane_free;
  logic       xor_sense_room;
  logic       xor_dec_room;
  logic       xor_cmd_room;

  cl_sched_in u_in (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .up_i                (up_q),
      .sense_done_valid_i  (sense_done_valid_i),
      .sense_done_ready_o  (sense_done_ready_o),
      .sense_done_i        (sense_done_i),
      .dmem_evt_valid_i    (dmem_evt_valid_i),
      .dmem_evt_ready_o    (dmem_evt_ready_o),
      .dmem_evt_i          (dmem_evt_i),
      .post_result_valid_i (post_result_valid_i),
      .post_result_ready_o (post_result_ready_o),
      .post_result_i       (post_result_i),
      .valley_rsp_valid_i  (valley_rsp_valid_i),
      .valley_rsp_ready_o  (valley_rsp_ready_o),
      .valley_rsp_i        (valley_rsp_i),
      .xor_evt_valid_i     (xor_evt_valid_i),
      .xor_evt_ready_o     (xor_evt_ready_o),
      .xor_evt_i           (xor_evt_i),
      .enable_i            (cfg_i.enable),
      .desc_valid_i        (desc_valid_i),
      .desc_ready_o        (desc_ready_o),
      .desc_i              (desc_i),
      .free_valid_i        (free_valid),
      .free_owner_i        (free_owner),
      .fetch_o             (fetch),
      .held_valid_o        (fetch_held_o),
      .held_tag_o          (fetch_tag_o),
      .written_valid_i     (written_valid),
      .written_owner_i     (written_owner),
      .abort_done_request_i(abort_done_request_i),
      .abort_done_owner_i  (abort_owner_i),
      .abort_request_i     (abort_request_i),
      .abort_owner_i       (abort_request_owner),
      .side_room_i         (side_room),
      .xor_take_i          (xor_take),
      .queue_valid_i       (queue_valid_i),
      .queue_head_i        (queue_head_i),
      .queue_pop_o         (queue_pop_o),
      .soft_available_i    (soft_available),
      .soft_head_known_i   (soft_head_known),
      .soft_head_waits_i   (soft_head_waits),
      .soft_pick_i         (soft_pick),
      .lane_request_i      (xor_lane_request),
      .lane_owner_i        (xor_lane_owner),
      .lane_free_i         (xor_lane_free),
      .xor_head_known_i    (xor_head_known),
      .xor_head_waits_i    (xor_head_waits),
      .cpl_busy_i          (cpl_valid_o),
      .dec_busy_i          (dec_req_valid_o),
      .valley_busy_i       (valley_req_valid_o),
      .sense_busy_i        (sense_cmd_valid_o),
      .xor_cmd_busy_i      (xor_cmd_valid_o),
      .grant_o             (grant),
      .read_o              (grant_any),
      .read_owner_o        (e0_owner),
      .evt_valid_o         (e1_valid_q),
      .evt_o               (e1_evt_q),
      .desc_o              (e1_desc_q),
      .sense_o             (e1_sense_q),
      .dmem_o              (e1_dmem_q),
      .post_o              (e1_post_q),
      .valley_o            (e1_valley_q),
      .xor_o               (e1_xor_q),
      .soft_slot_o         (e1_soft_q),
      .soft_took_o         (e1_soft_took_q),
      .xor_head_o          (xor_head),
      .sense_room_o        (xor_sense_room),
      .dec_room_o          (xor_dec_room),
      .cmd_room_o          (xor_cmd_room),
      .empty_o             (inputs_empty)
  );

  assign free_pop = fetch;

  // Context store
  cl_job_ctx_t ctx_rd;
  cl_job_ctx_t ctx_wr;
  logic        ctx_we;

  cl_sched_ctx #(
      .T    (cl_job_ctx_t),
      .DEPTH(CL_JOBS)
  ) u_ctx (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (grant_any),
      .rd_addr_i(e0_owner.job),
      .rd_data_o(ctx_rd),
      .wr_en_i  (ctx_we),
      .wr_addr_i(e1_evt_q.owner.job),
      .wr_data_i(ctx_wr)
  );

  // Step stage
  logic           live;
  logic           alloc;
  logic           dec_load;
  cl_dec_req_t    dec_load_data;
  logic           sense_load;
  cl_sense_cmd_t  sense_load_data;
  cl_valley_req_t valley_load_data;
  cl_cpl_t        cpl_load_data;
  cl_job_t        e1_job;

  assign e1_job = e1_evt_q.owner.job;

  cl_sched_gen u_gen (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .step_valid_i     (e1_valid_q),
      .step_kind_i      (e1_evt_q.kind),
      .fetch_i          (fetch),
      .alloc_i          (alloc),
      .free_i           (step_act.free),
      .active_dec_i     (step_act.active_dec),
      .quarantine_inc_i (step_act.quarantine_inc),
      .quarantine_dec_i (step_act.quarantine_dec),
      .active_o         (active_jobs_o),
      .quarantined_o    (quarantined_o),
      .step_owner_i     (e1_evt_q.owner),
      .read_i           (grant_any),
      .read_owner_i     (e0_owner),
      .live_o           (live),
      .free_job_i       (free_job),
      .free_owner_o     (free_owner),
      .free_push_o      (free_push),
      .abort_job_i      (abort_job_i),
      .abort_owner_o    (abort_request_owner),
      .jobs_open_i      (jobs_open_i),
      .queue_push_i     (queue_push_o),
      .queue_valid_i    (queue_valid_i),
      .queue_pop_i      (queue_pop_o),
      .queue_head_i     (queue_head_i),
      .soft_head_known_o(soft_head_known),
      .soft_head_waits_o(soft_head_waits),
      .xor_head_known_o (xor_head_known),
      .xor_head_waits_o (xor_head_waits)
  );

  // Commands and side outputs of the step stage and of the member sequencing
  cl_dec_req_t     step_dec_req;
  cl_sense_cmd_t   step_sense_cmd;
  cl_slot_free_t   step_slot_free_data;
  logic            step_log;
  cl_log_t         step_log_data;
  logic            xor_dec_load;
  cl_dec_req_t     xor_dec_req;
  logic            xor_sense_load;
  cl_sense_cmd_t   xor_sense_cmd;
  logic            xor_cmd_load;
  cl_xor_cmd_t     xor_cmd;
  logic            xor_slot_free;
  cl_slot_free_t   xor_slot_free_data;
  logic            xor_log;
  cl_log_t         xor_log_data;
  logic            xor_has_lane;
  cl_xor_verdict_t xor_verdict;

  cl_sched_xor u_xor (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .staging_base_i   (cfg_i.staging_base),
      .evt_head_i       (xor_head),
      .evt_take_o       (xor_take),
      .sense_room_i     (xor_sense_room),
      .dec_room_i       (xor_dec_room),
      .cmd_room_i       (xor_cmd_room),
      .side_room_i      (side_room),
      .sense_free_i     (!sense_cmd_valid_o),
      .dec_free_i       (!dec_req_valid_o),
      .cmd_free_i       (!xor_cmd_valid_o),
      .lane_request_o   (xor_lane_request),
      .lane_owner_o     (xor_lane_owner),
      .lane_grant_i     (grant[CL_EVT_XOR_LANE]),
      .lane_free_o      (xor_lane_free),
      .evt_valid_i      (e1_valid_q),
      .evt_i            (e1_evt_q),
      .live_i           (live),
      .ctx_i            (ctx_rd),
      .sense_done_i     (e1_sense_q),
      .dmem_evt_i       (e1_dmem_q),
      .post_result_i    (e1_post_q),
      .xor_evt_i        (e1_xor_q),
      .has_lane_o       (xor_has_lane),
      .verdict_o        (xor_verdict),
      .sense_load_o     (xor_sense_load),
      .sense_cmd_o      (xor_sense_cmd),
      .dec_load_o       (xor_dec_load),
      .dec_req_o        (xor_dec_req),
      .cmd_load_o       (xor_cmd_load),
      .cmd_o            (xor_cmd),
      .slot_free_valid_o(xor_slot_free),
      .slot_free_o      (xor_slot_free_data),
      .log_valid_o      (xor_log),
      .log_o            (xor_log_data)
  );

  assign dec_load = step_act.dec_load || xor_dec_load;
  assign dec_load_data = xor_dec_load ? xor_dec_req : step_dec_req;
  assign sense_load = step_act.sense_load || xor_sense_load;
  assign sense_load_data = xor_sense_load ? xor_sense_cmd : step_sense_cmd;
  assign slot_free_push = step_act.slot_free || xor_slot_free;
  assign slot_free_push_data = xor_slot_free ? xor_slot_free_data : step_slot_free_data;
  assign log_push = step_log || xor_log;
  assign log_push_data = xor_log ? xor_log_data : step_log_data;

  cl_sched_step u_step (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .evt_valid_i    (e1_valid_q),
      .evt_i          (e1_evt_q),
      .live_i         (live),
      .desc_i         (e1_desc_q),
      .sense_done_i   (e1_sense_q),
      .dmem_evt_i     (e1_dmem_q),
      .post_result_i  (e1_post_q),
      .valley_rsp_i   (e1_valley_q),
      .xor_evt_i      (e1_xor_q),
      .soft_grant_i   (e1_soft_q),
      .abort_timeout_i(abort_timeout_i),
      .xor_verdict_i  (xor_verdict),
      .xor_has_lane_i (xor_has_lane),
      .ctx_i          (ctx_rd),
      .ctx_we_o       (ctx_we),
      .ctx_o          (ctx_wr),
      .act_o          (step_act),
      .alloc_o        (alloc),
      .open_o         (open_valid_o),
      .abort_drop_o   (abort_drop_o),
      .dec_req_o      (step_dec_req),
      .sense_cmd_o    (step_sense_cmd),
      .valley_req_o   (valley_load_data),
      .cpl_o          (cpl_load_data),
      .soft_claim_o   (soft_claim_data),
      .soft_release_o (soft_release_data),
      .slot_free_o    (step_slot_free_data),
      .hist_upd_o     (hist_push_data),
      .log_valid_o    (step_log),
      .log_o          (step_log_data)
  );

  assign free_push_job = e1_job;
  assign queue_push_o[CL_QUEUE_DECODE] = step_act.dec_push;
  assign queue_push_o[CL_QUEUE_SENSE] = step_act.sense_push;
  assign queue_push_o[CL_QUEUE_VALLEY] = step_act.valley_push;
  assign queue_push_o[CL_QUEUE_SOFT] = step_act.soft_wait_push;
  assign queue_push_o[CL_QUEUE_CPL] = step_act.cpl_push;
  assign queue_push_o[CL_QUEUE_XOR] = step_act.xor_start_push;

  // The abort waits for the decode and XOR command registers, whose units
  // never wait on the sense channel. A command left in the sense register
  // reaches cl_sense after the abort, which withdraws its senses, and the
  // context has counted them outstanding since the load.
  assign abort_hold_o = (dec_req_valid_o && (dec_req_o.ctx.owner == abort_owner_i))
      || (xor_cmd_valid_o && (xor_cmd_o.owner == abort_owner_i));

  // Job opening and abort steps for cl_sched_abort
  assign step_owner_o = e1_evt_q.owner;
  assign open_tag_o = e1_desc_q.desc_tag;
  assign close_valid_o = step_act.close;
  assign abort_grant_o = grant[CL_EVT_ABORT];
  assign abort_take_o = step_act.abort_take;
  assign abort_done_grant_o = grant[CL_EVT_ABORT_DONE];
  assign fetch_take_o = grant[CL_EVT_DESC];

  // A grant the job no longer takes goes back to the pool
  assign soft_return = e1_valid_q && (e1_evt_q.kind == CL_EVT_SOFT_GRANT) && e1_soft_took_q
      && !step_act.soft_claim;

  cl_sched_out u_out (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .slot_free_push_i     (slot_free_push),
      .slot_free_push_data_i(slot_free_push_data),
      .hist_push_i          (step_act.hist_upd),
      .hist_push_data_i     (hist_push_data),
      .log_push_i           (log_push),
      .log_push_data_i      (log_push_data),
      .side_room_o          (side_room),
      .slot_free_valid_o    (slot_free_valid_o),
      .slot_free_ready_i    (slot_free_ready_i),
      .slot_free_o          (slot_free_o),
      .hist_upd_valid_o     (hist_upd_valid_o),
      .hist_upd_ready_i     (hist_upd_ready_i),
      .hist_upd_o           (hist_upd_o),
      .log_valid_o          (log_valid_o),
      .log_ready_i          (log_ready_i),
      .log_o                (log_o),
      .dec_load_i           (dec_load),
      .dec_load_data_i      (dec_load_data),
      .sense_load_i         (sense_load),
      .sense_load_data_i    (sense_load_data),
      .valley_load_i        (step_act.valley_load),
      .valley_load_data_i   (valley_load_data),
      .xor_load_i           (xor_cmd_load),
      .xor_load_data_i      (xor_cmd),
      .cpl_load_i           (step_act.cpl_load),
      .cpl_load_data_i      (cpl_load_data),
      .cpl_gen_i            (e1_evt_q.owner.gen),
      .dec_req_valid_o      (dec_req_valid_o),
      .dec_req_ready_i      (dec_req_ready_i),
      .dec_req_o            (dec_req_o),
      .sense_cmd_valid_o    (sense_cmd_valid_o),
      .sense_cmd_ready_i    (sense_cmd_ready_i),
      .sense_cmd_o          (sense_cmd_o),
      .valley_req_valid_o   (valley_req_valid_o),
      .valley_req_ready_i   (valley_req_ready_i),
      .valley_req_o         (valley_req_o),
      .xor_cmd_valid_o      (xor_cmd_valid_o),
      .xor_cmd_ready_i      (xor_cmd_ready_i),
      .xor_cmd_o            (xor_cmd_o),
      .cpl_valid_o          (cpl_valid_o),
      .cpl_ready_i          (cpl_ready_i),
      .cpl_o                (cpl_o),
      .written_valid_o      (written_valid),
      .written_owner_o      (written_owner)
  );

  assign idle_o = up_q && free_filled && (active_jobs_o == '0) && (quarantined_o == '0)
      && !e1_valid_q && inputs_empty;

  `CL_ASSERT(cl_sched_soft_claim_took, step_act.soft_claim |-> e1_soft_took_q)

  // One loader of each register and side output a cycle
  `CL_ASSERT(cl_sched_one_dec_load, !(step_act.dec_load && xor_dec_load))
  `CL_ASSERT(cl_sched_one_sense_load, !(step_act.sense_load && xor_sense_load))
  `CL_ASSERT(cl_sched_one_slot_free, !(step_act.slot_free && xor_slot_free))
  `CL_ASSERT(cl_sched_one_log, !(step_log && xor_log))

  // No decode reaches cl_dmem for a job whose abort went out, and no sense
  // command of a job is loaded once its abort is taken
`ifndef CL_NO_ASSERT
  logic stopping_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopping_q <= 1'b0;
    end else if (step_act.abort_take) begin
      stopping_q <= 1'b1;
    end else if (grant[CL_EVT_ABORT_DONE]) begin
      stopping_q <= 1'b0;
    end
  end
`endif

  // verilog_format: off
  `CL_ASSERT(cl_sched_no_decode_after_abort,
             (abort_sent_i && dec_req_valid_o && dec_req_ready_i)
             |-> (dec_req_o.ctx.owner != abort_owner_i))
  `CL_ASSERT(cl_sched_no_sense_load_after_abort,
             (stopping_q && sense_load) |-> (sense_load_data.owner != abort_owner_i))
  // verilog_format: on

`ifndef CL_NO_ASSERT
  cl_sched_rules u_rules (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (alloc),
      .free_i         (step_act.free),
      .step_job_i     (e1_job),
      .ctx_we_i       (ctx_we),
      .ctx_status_i   (ctx_wr.status),
      .cpl_push_i     (step_act.cpl_push),
      .cpl_load_i     (step_act.cpl_load),
      .abort_take_i   (step_act.abort_take),
      .abort_done_i   (grant[CL_EVT_ABORT_DONE]),
      .abort_job_i    (abort_owner_i.job),
      .abort_valid_i  (abort_valid_i),
      .abort_ack_i    (abort_ack_i),
      .cpl_valid_i    (cpl_valid_o),
      .cpl_ready_i    (cpl_ready_i),
      .cpl_i          (cpl_o),
      .dec_req_i      (dec_req_o),
      .soft_valid_i   (soft_valid_i),
      .dec_req_valid_i(dec_req_valid_o),
      .idle_i         (idle_o)
  );
`endif

endmodule
