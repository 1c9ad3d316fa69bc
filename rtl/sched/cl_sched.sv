// Job scheduler: 64 job contexts and the recovery ladder of each job
//
// Every input (descriptor, sense result, load event, valley result, decode
// result, cl_xor event), every soft slot handed to a waiting job, every abort
// and every internal request to send a queued command or an XOR lane action
// becomes an event. One event a cycle is picked by fixed priority, its context
// is read from the context RAM and the step machine writes the context back
// in the next cycle. Commands that wait on another unit sit in per-kind job
// queues, so a decode request held back by cl_dmem never stops the results
// that free its banks.
`include "cl_assert.svh"

module cl_sched
  import cl_pkg::*;
  import cl_job_pkg::*;
  import cl_reg_pkg::*;
#(
    parameter int unsigned WATCHDOG_AGE_BITS  = CL_WATCHDOG_BITS + 1,
    parameter int unsigned WATCHDOG_UNIT_BITS = 10
) (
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
    input  logic                                    abort_req_valid_i,
    output logic                                    abort_req_ready_o,
    input  logic            [CL_ABORT_TAG_BITS-1:0] abort_req_tag_i,
    output cl_abort_t                               abort_o,
    input  cl_abort_ack_t                           abort_ack_i,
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
    output cl_log_t                                 log_o
);

  // Job queues, one entry per job at most
  logic       [CL_QUEUES-1:0] queue_push;
  cl_jobref_t                 step_owner;
  logic       [CL_QUEUES-1:0] queue_valid;
  logic       [CL_QUEUES-1:0] queue_pop;
  cl_jobref_t [CL_QUEUES-1:0] queue_head;

  cl_sched_queues u_queues (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (queue_push),
      .push_owner_i(step_owner),
      .valid_o     (queue_valid),
      .pop_i       (queue_pop),
      .head_o      (queue_head)
  );

  // Aborts and the watchdog
  logic                               abort_request;
  cl_job_t                            abort_job;
  logic                               abort_grant;
  logic                               abort_timeout;
  logic                               abort_take;
  logic       [          CL_JOBS-1:0] jobs_open;
  logic                               open_valid;
  logic       [CL_ABORT_TAG_BITS-1:0] open_tag;
  logic                               close_valid;
  logic                               abort_drop;
  logic                               abort_hold;
  logic                               abort_sent;
  cl_jobref_t                         abort_owner;
  logic                               abort_done_request;
  logic                               abort_done_grant;
  logic                               fetch_held;
  logic       [CL_ABORT_TAG_BITS-1:0] fetch_tag;
  logic                               fetch_take;

  cl_sched_abort #(
      .AGE_BITS (WATCHDOG_AGE_BITS),
      .UNIT_BITS(WATCHDOG_UNIT_BITS)
  ) u_abort (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .watchdog_i       (cfg_i.watchdog),
      .abort_req_valid_i(abort_req_valid_i),
      .abort_req_ready_o(abort_req_ready_o),
      .abort_req_tag_i  (abort_req_tag_i),
      .fetch_held_i     (fetch_held),
      .fetch_tag_i      (fetch_tag),
      .fetch_take_i     (fetch_take),
      .open_valid_i     (open_valid),
      .open_job_i       (step_owner.job),
      .open_tag_i       (open_tag),
      .close_valid_i    (close_valid),
      .close_job_i      (step_owner.job),
      .request_o        (abort_request),
      .request_job_o    (abort_job),
      .grant_i          (abort_grant),
      .timeout_o        (abort_timeout),
      .take_i           (abort_take),
      .take_owner_i     (step_owner),
      .open_o           (jobs_open),
      .drop_i           (abort_drop),
      .hold_i           (abort_hold),
      .sent_o           (abort_sent),
      .owner_o          (abort_owner),
      .abort_o          (abort_o),
      .abort_ack_i      (abort_ack_i),
      .done_request_o   (abort_done_request),
      .done_grant_i     (abort_done_grant)
  );

  // Event pipeline, contexts and commands
  cl_sched_core u_core (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .desc_valid_i        (desc_valid_i),
      .desc_ready_o        (desc_ready_o),
      .desc_i              (desc_i),
      .cpl_valid_o         (cpl_valid_o),
      .cpl_ready_i         (cpl_ready_i),
      .cpl_o               (cpl_o),
      .sense_cmd_valid_o   (sense_cmd_valid_o),
      .sense_cmd_ready_i   (sense_cmd_ready_i),
      .sense_cmd_o         (sense_cmd_o),
      .sense_done_valid_i  (sense_done_valid_i),
      .sense_done_ready_o  (sense_done_ready_o),
      .sense_done_i        (sense_done_i),
      .slot_free_valid_o   (slot_free_valid_o),
      .slot_free_ready_i   (slot_free_ready_i),
      .slot_free_o         (slot_free_o),
      .hist_upd_valid_o    (hist_upd_valid_o),
      .hist_upd_ready_i    (hist_upd_ready_i),
      .hist_upd_o          (hist_upd_o),
      .dec_req_valid_o     (dec_req_valid_o),
      .dec_req_ready_i     (dec_req_ready_i),
      .dec_req_o           (dec_req_o),
      .dmem_evt_valid_i    (dmem_evt_valid_i),
      .dmem_evt_ready_o    (dmem_evt_ready_o),
      .dmem_evt_i          (dmem_evt_i),
      .post_result_valid_i (post_result_valid_i),
      .post_result_ready_o (post_result_ready_o),
      .post_result_i       (post_result_i),
      .valley_req_valid_o  (valley_req_valid_o),
      .valley_req_ready_i  (valley_req_ready_i),
      .valley_req_o        (valley_req_o),
      .valley_rsp_valid_i  (valley_rsp_valid_i),
      .valley_rsp_ready_o  (valley_rsp_ready_o),
      .valley_rsp_i        (valley_rsp_i),
      .xor_cmd_valid_o     (xor_cmd_valid_o),
      .xor_cmd_ready_i     (xor_cmd_ready_i),
      .xor_cmd_o           (xor_cmd_o),
      .xor_evt_valid_i     (xor_evt_valid_i),
      .xor_evt_ready_o     (xor_evt_ready_o),
      .xor_evt_i           (xor_evt_i),
      .soft_claim_valid_o  (soft_claim_valid_o),
      .soft_claim_o        (soft_claim_o),
      .soft_release_valid_o(soft_release_valid_o),
      .soft_release_o      (soft_release_o),
      .soft_valid_i        (soft_valid_i),
      .active_jobs_o       (active_jobs_o),
      .quarantined_o       (quarantined_o),
      .idle_o              (idle_o),
      .log_valid_o         (log_valid_o),
      .log_ready_i         (log_ready_i),
      .log_o               (log_o),
      .queue_push_o        (queue_push),
      .step_owner_o        (step_owner),
      .queue_valid_i       (queue_valid),
      .queue_pop_o         (queue_pop),
      .queue_head_i        (queue_head),
      .abort_request_i     (abort_request),
      .abort_job_i         (abort_job),
      .abort_grant_o       (abort_grant),
      .abort_timeout_i     (abort_timeout),
      .abort_take_o        (abort_take),
      .jobs_open_i         (jobs_open),
      .open_valid_o        (open_valid),
      .open_tag_o          (open_tag),
      .close_valid_o       (close_valid),
      .abort_drop_o        (abort_drop),
      .abort_hold_o        (abort_hold),
      .abort_sent_i        (abort_sent),
      .abort_owner_i       (abort_owner),
      .abort_done_request_i(abort_done_request),
      .abort_done_grant_o  (abort_done_grant),
      .fetch_held_o        (fetch_held),
      .fetch_tag_o         (fetch_tag),
      .fetch_take_o        (fetch_take),
      .abort_valid_i       (abort_o.valid),
      .abort_ack_i         (abort_ack_i)
  );

  // Handshakes
  `CL_ASSERT_KNOWN(cl_sched_valids_known, {
                   cpl_valid_o, sense_cmd_valid_o, dec_req_valid_o, slot_free_valid_o,
                   hist_upd_valid_o, log_valid_o, desc_ready_o, sense_done_ready_o,
                   dmem_evt_ready_o, post_result_ready_o, valley_req_valid_o, valley_rsp_ready_o,
                   soft_claim_valid_o, soft_release_valid_o})
  `CL_ASSERT(cl_sched_abort_step_alone, !(abort_grant && abort_done_grant))

endmodule
