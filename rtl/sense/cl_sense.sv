// Sense unit: sense requests, history table and sense data ingest
//
// Commands from cl_sched go through the plan, which looks up the history and
// retry tables, expands sweep and soft commands, takes a staging slot for a
// read to be decoded and queues the requests for the channel. Responses are
// claimed by tag, tapped to cl_vref and cl_soft, staged in the buffer and
// reported back as sense results once their writes are answered and their
// ones counts are back. An abort marks the job's commands, in the block or
// still offered by cl_sched, so that their senses leave the plan as withdrawn
// results, and withdraws the job's queued requests the channel has not been
// shown. We acknowledge it once those requests are withdrawn and the job's
// staging bursts have ended, without waiting for the channel.
`include "cl_assert.svh"

module cl_sense
  import cl_pkg::*;
#(
    parameter int unsigned JOBS = CL_JOBS
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  cl_cfg_t                                   cfg_i,
    input  logic                                      sense_cmd_valid_i,
    output logic                                      sense_cmd_ready_o,
    input  cl_sense_cmd_t                             sense_cmd_i,
    output logic                                      sense_done_valid_o,
    input  logic                                      sense_done_ready_i,
    output cl_sense_done_t                            sense_done_o,
    input  logic                                      slot_free_valid_i,
    output logic                                      slot_free_ready_o,
    input  cl_slot_free_t                             slot_free_i,
    input  logic                                      hist_upd_valid_i,
    output logic                                      hist_upd_ready_o,
    input  cl_hist_update_t                           hist_upd_i,
    input  logic                                      hist_req_valid_i,
    output logic                                      hist_req_ready_o,
    input  logic                                      hist_req_write_i,
    input  logic            [      CL_GROUP_BITS-1:0] hist_req_group_i,
    input  cl_page_type_e                             hist_req_page_type_i,
    input  logic            [CL_RETRY_INDEX_BITS-1:0] hist_req_entry_i,
    output logic                                      hist_rsp_valid_o,
    output logic            [CL_RETRY_INDEX_BITS-1:0] hist_rsp_entry_o,
    output logic                                      retry_rd_en_o,
    output cl_page_type_e                             retry_rd_page_type_o,
    output logic            [CL_RETRY_INDEX_BITS-1:0] retry_rd_entry_o,
    input  cl_offsets_t                               retry_rd_offsets_i,
    output logic                                      sense_req_valid_o,
    input  logic                                      sense_req_ready_i,
    output cl_sense_req_t                             sense_req_o,
    input  logic                                      sense_tvalid_i,
    output logic                                      sense_tready_o,
    input  logic            [ CL_SENSE_DATA_BITS-1:0] sense_tdata_i,
    input  logic                                      sense_tlast_i,
    input  cl_sense_user_t                            sense_tuser_i,
    output logic                                      tap_valid_o,
    input  logic                                      tap_ready_i,
    output cl_sense_tap_t                             tap_o,
    input  logic                                      count_valid_i,
    input  cl_vref_count_t                            count_i,
    output logic                                      wr_req_valid_o,
    input  logic                                      wr_req_ready_i,
    output cl_axi_req_t                               wr_req_o,
    output logic                                      wr_data_valid_o,
    input  logic                                      wr_data_ready_i,
    output cl_beat_t                                  wr_data_o,
    input  logic                                      wr_resp_valid_i,
    output logic                                      wr_resp_ready_o,
    input  logic                                      wr_resp_error_i,
    output logic                                      sense_error_o,
    output logic                                      log_valid_o,
    input  logic                                      log_ready_i,
    output cl_log_t                                   log_o,
    input  cl_abort_t                                 abort_i,
    output logic                                      abort_ack_o
);

  localparam int unsigned CommandDepth = 2;
  localparam int unsigned RequestDepth = 4;
  localparam int unsigned MetaBits = CL_RETRY_INDEX_BITS + CL_LEVELS * CL_OFFSET_BITS;
  localparam int unsigned WithdrawnDepth = 2;
  localparam int unsigned CommandCountBits = $clog2(CommandDepth + 1);
  localparam int unsigned RequestCountBits = $clog2(RequestDepth + 1);
  localparam int unsigned WithdrawnCountBits = $clog2(WithdrawnDepth + 1);
  localparam int unsigned BurstCountBits = 5;
  localparam cl_slot_t ScratchSlot = cl_slot_t'(CL_SLOTS_PER_JOB - 1);

  // A request keeps its slot on the way to the channel, for a withdrawal
  typedef struct packed {
    cl_sense_req_t req;
    logic          staged;
    cl_slot_t      slot;
  } request_t;

  // A withdrawn sense fails with reason none and names the slot it holds
  function automatic cl_sense_done_t withdrawn_done(cl_tag_t tag, logic staged, cl_slot_t slot);
    cl_sense_done_t done;
    done = '0;
    done.owner = '{job: tag.job, gen: tag.gen};
    done.role = tag.role;
    done.slot = staged ? slot : ScratchSlot;
    done.ok = 1'b0;
    done.reason = CL_REASON_NONE;
    return done;
  endfunction

  // Reset release
  logic up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_q <= 1'b0;
    end else begin
      up_q <= 1'b1;
    end
  end

  // Commands
  logic                                 cmd_push_ready;
  logic          [CommandCountBits-1:0] cmd_count;
  logic                                 cmd_push;
  logic                                 cmd_pop;
  logic                                 cmd_valid;
  logic                                 cmd_ready;
  cl_sense_cmd_t                        cmd;

  cl_fifo #(
      .T    (cl_sense_cmd_t),
      .DEPTH(CommandDepth)
  ) u_cmd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(sense_cmd_valid_i && up_q),
      .push_ready_o(cmd_push_ready),
      .push_data_i (sense_cmd_i),
      .pop_valid_o (cmd_valid),
      .pop_ready_i (cmd_ready),
      .pop_data_o  (cmd),
      .count_o     (cmd_count)
  );

  assign sense_cmd_ready_o = cmd_push_ready && up_q;
  assign cmd_push = sense_cmd_valid_i && sense_cmd_ready_o;
  assign cmd_pop = cmd_valid && cmd_ready;

  // Kill marks of the queued commands and of the one cl_sched offers. While
  // an abort runs, each of its owner's commands is marked where it stands,
  // and the mark moves with the command to the plan. The queue's entries
  // cannot be searched, so their owners are kept beside it.
  localparam int unsigned CommandPtrBits = $clog2(CommandDepth);

  logic                            abort_active_q;
  cl_jobref_t                      abort_owner_q;
  cl_jobref_t [  CommandDepth-1:0] cmd_owner_q;
  logic       [  CommandDepth-1:0] cmd_kill_q;
  logic       [CommandPtrBits-1:0] cmd_read_q;
  logic       [CommandPtrBits-1:0] cmd_write_q;
  logic                            offer_kill_q;
  logic                            offer_kill;
  logic                            cmd_kill;

  function automatic logic aborted(cl_jobref_t owner);
    return abort_active_q && (owner == abort_owner_q);
  endfunction

  assign offer_kill = offer_kill_q || aborted(sense_cmd_i.owner);
  assign cmd_kill   = cmd_kill_q[cmd_read_q] || aborted(cmd.owner);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_owner_q  <= '0;
      cmd_kill_q   <= '0;
      cmd_read_q   <= '0;
      cmd_write_q  <= '0;
      offer_kill_q <= 1'b0;
    end else begin
      offer_kill_q <= sense_cmd_valid_i && !cmd_push && offer_kill;
      for (int unsigned i = 0; i < CommandDepth; i++) begin
        if (aborted(cmd_owner_q[i])) cmd_kill_q[i] <= 1'b1;
      end
      if (cmd_pop) cmd_read_q <= cmd_read_q + 1'b1;
      if (cmd_push) begin
        cmd_owner_q[cmd_write_q] <= sense_cmd_i.owner;
        cmd_kill_q[cmd_write_q] <= offer_kill;
        cmd_write_q <= cmd_write_q + 1'b1;
      end
    end
  end

  // History table
  logic                                    lookup_valid;
  logic                                    lookup_ready;
  logic          [      CL_GROUP_BITS-1:0] lookup_group;
  cl_page_type_e                           lookup_page_type;
  logic          [CL_RETRY_INDEX_BITS-1:0] lookup_entry;

  cl_sense_hist u_hist (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .upd_valid_i       (hist_upd_valid_i),
      .upd_ready_o       (hist_upd_ready_o),
      .upd_i             (hist_upd_i),
      .lookup_valid_i    (lookup_valid),
      .lookup_ready_o    (lookup_ready),
      .lookup_group_i    (lookup_group),
      .lookup_page_type_i(lookup_page_type),
      .lookup_entry_o    (lookup_entry),
      .sw_valid_i        (hist_req_valid_i),
      .sw_ready_o        (hist_req_ready_o),
      .sw_write_i        (hist_req_write_i),
      .sw_group_i        (hist_req_group_i),
      .sw_page_type_i    (hist_req_page_type_i),
      .sw_entry_i        (hist_req_entry_i),
      .sw_rsp_valid_o    (hist_rsp_valid_o),
      .sw_rsp_entry_o    (hist_rsp_entry_o)
  );

  // Plan
  cl_job_t                                 slot_job;
  logic                                    slot_available;
  cl_slot_t                                free_slot;
  logic                                    issue_valid;
  logic                                    issue_ready;
  cl_sense_req_t                           issue_req;
  logic                                    issue_staged;
  cl_slot_t                                issue_slot;
  logic                                    issue_soft;
  cl_soft_slot_t                           issue_soft_slot;
  logic          [CL_RETRY_INDEX_BITS-1:0] issue_entry;
  cl_offsets_t                             issue_center;
  logic                                    issue;
  logic                                    plan_withdraw_valid;
  logic                                    plan_withdraw_ready;
  logic                                    plan_withdraw;

  cl_sense_plan u_plan (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_i               (cfg_i),
      .cmd_valid_i         (cmd_valid),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (cmd),
      .cmd_kill_i          (cmd_kill),
      .lookup_valid_o      (lookup_valid),
      .lookup_ready_i      (lookup_ready),
      .lookup_group_o      (lookup_group),
      .lookup_page_type_o  (lookup_page_type),
      .lookup_entry_i      (lookup_entry),
      .retry_rd_en_o       (retry_rd_en_o),
      .retry_rd_page_type_o(retry_rd_page_type_o),
      .retry_rd_entry_o    (retry_rd_entry_o),
      .retry_rd_offsets_i  (retry_rd_offsets_i),
      .slot_job_o          (slot_job),
      .slot_available_i    (slot_available),
      .slot_i              (free_slot),
      .issue_valid_o       (issue_valid),
      .issue_ready_i       (issue_ready),
      .issue_req_o         (issue_req),
      .issue_staged_o      (issue_staged),
      .issue_slot_o        (issue_slot),
      .issue_soft_o        (issue_soft),
      .issue_soft_slot_o   (issue_soft_slot),
      .issue_entry_o       (issue_entry),
      .issue_center_o      (issue_center),
      .abort_active_i      (abort_active_q),
      .abort_owner_i       (abort_owner_q),
      .withdraw_valid_o    (plan_withdraw_valid),
      .withdraw_ready_i    (plan_withdraw_ready)
  );

  assign issue = issue_valid && issue_ready;
  assign plan_withdraw = plan_withdraw_valid && plan_withdraw_ready;

  // Request queue to the channel. Its entries are flops, so an abort finds
  // the job's requests anywhere in it, and a withdrawn entry is dropped when
  // it reaches the head. A head already shown on the port stays there until
  // taken, because a valid is never taken back, and its sense is answered
  // like any other request's.
  localparam int unsigned RequestPtrBits = $clog2(RequestDepth);

  request_t [    RequestDepth-1:0] request_q;
  logic     [    RequestDepth-1:0] request_live_q;
  logic     [  RequestPtrBits-1:0] request_read_q;
  logic     [  RequestPtrBits-1:0] request_write_q;
  logic     [RequestCountBits-1:0] request_count_q;
  logic                            presented_q;
  logic                            request_valid;
  logic                            request_pop;
  logic     [    RequestDepth-1:0] withdraw_candidate;
  logic     [    RequestDepth-1:0] withdraw_pick;
  logic                            queue_withdraw;
  request_t                        withdraw_entry;
  logic                            withdrawn_push_ready;

  assign issue_ready   = (request_count_q != RequestCountBits'(RequestDepth));
  assign request_valid = (request_count_q != '0);

  always_comb begin
    for (int unsigned i = 0; i < RequestDepth; i++) begin
      withdraw_candidate[i] = request_live_q[i] &&
          aborted('{job: request_q[i].req.tag.job, gen: request_q[i].req.tag.gen}) &&
          !((RequestPtrBits'(i) == request_read_q) && presented_q);
    end
    withdraw_pick  = withdraw_candidate & (~withdraw_candidate + 1'b1);
    withdraw_entry = '0;
    for (int unsigned i = 0; i < RequestDepth; i++) begin
      if (withdraw_pick[i]) withdraw_entry = request_q[i];
    end
  end

  assign queue_withdraw = (withdraw_candidate != '0) && withdrawn_push_ready;

  assign sense_req_valid_o = request_valid && request_live_q[request_read_q]
      && !withdraw_candidate[request_read_q];
  assign sense_req_o = request_q[request_read_q].req;
  assign request_pop = request_valid
      && (!request_live_q[request_read_q] || (sense_req_valid_o && sense_req_ready_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_live_q <= '0;
      request_read_q <= '0;
      request_write_q <= '0;
      request_count_q <= '0;
      presented_q <= 1'b0;
    end else begin
      presented_q <= sense_req_valid_o && !sense_req_ready_i;
      request_count_q <= request_count_q + RequestCountBits'(issue)
          - RequestCountBits'(request_pop);
      if (request_pop) begin
        request_live_q[request_read_q] <= 1'b0;
        request_read_q <= request_read_q + 1'b1;
      end
      if (queue_withdraw) request_live_q <= request_live_q & ~withdraw_pick;
      if (request_pop && queue_withdraw) begin
        request_live_q <= request_live_q & ~withdraw_pick & ~(RequestDepth'(1) << request_read_q);
      end
      if (issue) begin
        request_live_q[request_write_q] <= 1'b1;
        request_write_q <= request_write_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue)
      request_q[request_write_q] <= '{req: issue_req, staged: issue_staged, slot: issue_slot};
  end

  // Per-job state
  logic          claim_valid;
  cl_tag_t       claim_tag;
  logic          claim_hit;
  cl_slot_t      claim_slot;
  cl_soft_slot_t claim_soft_slot;

  cl_sense_jobs #(
      .JOBS(JOBS)
  ) u_jobs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .issue_valid_i    (issue),
      .issue_tag_i      (issue_req.tag),
      .issue_staged_i   (issue_staged),
      .issue_slot_i     (issue_slot),
      .issue_soft_i     (issue_soft),
      .issue_soft_slot_i(issue_soft_slot),
      .hold_valid_i     (plan_withdraw && issue_staged),
      .hold_job_i       (issue_req.tag.job),
      .hold_slot_i      (issue_slot),
      .slot_job_i       (slot_job),
      .slot_available_o (slot_available),
      .slot_o           (free_slot),
      .claim_valid_i    (claim_valid),
      .claim_tag_i      (claim_tag),
      .claim_hit_o      (claim_hit),
      .claim_slot_o     (claim_slot),
      .claim_soft_slot_o(claim_soft_slot),
      .withdraw_valid_i (queue_withdraw),
      .withdraw_tag_i   (withdraw_entry.req.tag),
      .slot_free_valid_i(slot_free_valid_i && up_q),
      .slot_free_i      (slot_free_i)
  );

  assign slot_free_ready_o = up_q;

  // Retry entry and center of each job's last command
  logic                                  meta_rd_en;
  cl_job_t                               meta_rd_job;
  logic        [           MetaBits-1:0] meta_rdata;
  logic        [CL_RETRY_INDEX_BITS-1:0] meta_entry;
  cl_offsets_t                           meta_offsets;

  cl_ram_1r1w #(
      .DEPTH(CL_JOBS),
      .WIDTH(MetaBits)
  ) u_meta (
      .clk_i  (clk_i),
      .re_i   (meta_rd_en),
      .raddr_i(meta_rd_job),
      .rdata_o(meta_rdata),
      .we_i   (issue),
      .waddr_i(issue_req.tag.job),
      .wdata_i({issue_entry, issue_center})
  );

  assign {meta_entry, meta_offsets} = meta_rdata;

  // Ingest
  logic           ingest_done_valid;
  logic           ingest_done_ready;
  cl_sense_done_t ingest_done;
  logic           burst_open;
  cl_jobref_t     burst_open_owner;
  logic           burst_end;
  cl_jobref_t     burst_end_owner;

  cl_sense_ingest u_ingest (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .enable_i          (up_q),
      .sense_tvalid_i    (sense_tvalid_i),
      .sense_tready_o    (sense_tready_o),
      .sense_tdata_i     (sense_tdata_i),
      .sense_tlast_i     (sense_tlast_i),
      .sense_tuser_i     (sense_tuser_i),
      .claim_valid_o     (claim_valid),
      .claim_tag_o       (claim_tag),
      .claim_hit_i       (claim_hit),
      .claim_slot_i      (claim_slot),
      .claim_soft_slot_i (claim_soft_slot),
      .tap_valid_o       (tap_valid_o),
      .tap_ready_i       (tap_ready_i),
      .tap_o             (tap_o),
      .count_valid_i     (count_valid_i),
      .count_i           (count_i),
      .wr_req_valid_o    (wr_req_valid_o),
      .wr_req_ready_i    (wr_req_ready_i),
      .wr_req_o          (wr_req_o),
      .wr_data_valid_o   (wr_data_valid_o),
      .wr_data_ready_i   (wr_data_ready_i),
      .wr_data_o         (wr_data_o),
      .wr_resp_valid_i   (wr_resp_valid_i),
      .wr_resp_ready_o   (wr_resp_ready_o),
      .wr_resp_error_i   (wr_resp_error_i),
      .burst_open_o      (burst_open),
      .burst_open_owner_o(burst_open_owner),
      .burst_end_o       (burst_end),
      .burst_end_owner_o (burst_end_owner),
      .meta_rd_en_o      (meta_rd_en),
      .meta_rd_job_o     (meta_rd_job),
      .meta_entry_i      (meta_entry),
      .meta_offsets_i    (meta_offsets),
      .done_valid_o      (ingest_done_valid),
      .done_ready_i      (ingest_done_ready),
      .done_o            (ingest_done),
      .sense_error_o     (sense_error_o),
      .log_valid_o       (log_valid_o),
      .log_ready_i       (log_ready_i),
      .log_o             (log_o)
  );

  // Withdrawn senses, the request queue ahead of the plan
  logic                                    withdrawn_push;
  cl_sense_done_t                          withdrawn_push_data;
  logic                                    withdrawn_valid;
  logic                                    withdrawn_pop;
  cl_sense_done_t                          withdrawn_head;
  wire            [WithdrawnCountBits-1:0] unused_withdrawn_count;

  assign withdrawn_push = (withdraw_candidate != '0) || plan_withdraw_valid;
  assign plan_withdraw_ready = withdrawn_push_ready && (withdraw_candidate == '0);
  assign withdrawn_push_data = (withdraw_candidate != '0) ? withdrawn_done(
      withdraw_entry.req.tag, withdraw_entry.staged, withdraw_entry.slot
  ) : withdrawn_done(
      issue_req.tag, issue_staged, issue_slot
  );

  cl_fifo #(
      .T    (cl_sense_done_t),
      .DEPTH(WithdrawnDepth)
  ) u_withdrawn (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(withdrawn_push),
      .push_ready_o(withdrawn_push_ready),
      .push_data_i (withdrawn_push_data),
      .pop_valid_o (withdrawn_valid),
      .pop_ready_i (withdrawn_pop),
      .pop_data_o  (withdrawn_head),
      .count_o     (unused_withdrawn_count)
  );

  // Sense results, the ingest first unless a withdrawn one is already shown
  logic hold_q;
  logic hold_withdrawn_q;
  logic pick_withdrawn;

  assign pick_withdrawn = hold_q ? hold_withdrawn_q : !ingest_done_valid;
  assign sense_done_valid_o = pick_withdrawn ? withdrawn_valid : ingest_done_valid;
  assign sense_done_o = pick_withdrawn ? withdrawn_head : ingest_done;
  assign ingest_done_ready = sense_done_ready_i && !pick_withdrawn;
  assign withdrawn_pop = sense_done_ready_i && pick_withdrawn && withdrawn_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      hold_withdrawn_q <= 1'b0;
    end else begin
      hold_q <= sense_done_valid_o && !sense_done_ready_i;
      hold_withdrawn_q <= pick_withdrawn;
    end
  end

  // Abort. Every command of the job is marked in its first cycle, so the
  // acknowledge waits only for the job's unshown requests to be withdrawn and
  // for the staging bursts. The bursts open when the abort comes are all
  // counted out, since their owners are not kept. Bursts the job opens later
  // are counted on their own, and they end after the earlier ones because
  // responses return in order.
  logic [BurstCountBits-1:0] bursts_q;
  logic [BurstCountBits-1:0] bursts_before_q;
  logic [BurstCountBits-1:0] bursts_after_q;
  logic                      abort_done;
  logic                      abort_ack_q;

  assign abort_done = abort_active_q && (withdraw_candidate == '0) && (bursts_before_q == '0)
      && (bursts_after_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_active_q <= 1'b0;
      abort_owner_q <= '0;
      abort_ack_q <= 1'b0;
      bursts_q <= '0;
      bursts_before_q <= '0;
      bursts_after_q <= '0;
    end else begin
      bursts_q <= bursts_q + BurstCountBits'(burst_open) - BurstCountBits'(burst_end);
      abort_ack_q <= abort_done;
      if (abort_i.valid) begin
        abort_active_q  <= 1'b1;
        abort_owner_q   <= abort_i.owner;
        bursts_before_q <= bursts_q + BurstCountBits'(burst_open) - BurstCountBits'(burst_end);
        bursts_after_q  <= '0;
      end else if (abort_active_q) begin
        if (abort_done) abort_active_q <= 1'b0;
        if (burst_end && (bursts_before_q != '0)) bursts_before_q <= bursts_before_q - 1'b1;
        bursts_after_q <= bursts_after_q
            + BurstCountBits'(burst_open && (burst_open_owner == abort_owner_q))
            - BurstCountBits'(burst_end && (bursts_before_q == '0)
                              && (burst_end_owner == abort_owner_q));
      end
    end
  end

  assign abort_ack_o = abort_ack_q;

`ifndef CL_NO_ASSERT
  // Responses claimed and not yet reported, per job
  logic [CL_JOBS-1:0][CL_ROLE_BITS:0] unreported_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unreported_q <= '0;
    end else begin
      for (int unsigned j = 0; j < CL_JOBS; j++) begin
        unreported_q[j] <= unreported_q[j]
            + (CL_ROLE_BITS + 1)'(claim_valid && claim_hit && (claim_tag.job == cl_job_t'(j)))
            + (CL_ROLE_BITS + 1)'(withdrawn_push && withdrawn_push_ready
                                  && (withdrawn_push_data.owner.job == cl_job_t'(j)))
            - (CL_ROLE_BITS + 1)'(sense_done_valid_o && sense_done_ready_i
                                  && (sense_done_o.owner.job == cl_job_t'(j)));
      end
    end
  end

  `CL_ASSERT(cl_sense_done_claimed,
             sense_done_valid_o |-> (unreported_q[sense_done_o.owner.job] != '0))

  // Aborts waiting for their acknowledge
  logic abort_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_open_q <= 1'b0;
    end else if (abort_i.valid) begin
      abort_open_q <= 1'b1;
    end else if (abort_ack_o) begin
      abort_open_q <= 1'b0;
    end
  end

  `CL_ASSERT(cl_sense_abort_one_at_a_time, abort_i.valid |-> !abort_open_q)
  `CL_ASSERT(cl_sense_abort_ack_once, abort_ack_o |-> (abort_open_q && !abort_active_q))

  // Senses owed to cl_sched per job, from the push of their command to their
  // result, counted from the command itself rather than from the plan
  typedef logic [CL_ROLE_BITS:0] owed_t;

  function automatic owed_t command_senses(cl_step_e step, cl_role_t role,
                                           cl_page_type_e page_type);
    if ((step == CL_STEP_VALLEY) && (role == CL_ROLE_VALLEY_BASE)) begin
      return (page_type == CL_PAGE_MIDDLE) ? owed_t'(3 * CL_SWEEP_POSITIONS)
                                           : owed_t'(2 * CL_SWEEP_POSITIONS);
    end
    if (step == CL_STEP_SOFT2) return owed_t'(3);
    if (step == CL_STEP_SOFT3) begin
      return (role == CL_ROLE_SOFT_CENTER) ? owed_t'(CL_SOFT_SENSES) : owed_t'(2);
    end
    return owed_t'(1);
  endfunction

  owed_t   [CL_JOBS-1:0] owed_q;
  cl_gen_t [CL_JOBS-1:0] pushed_gen_q;
  owed_t                 pushed_senses;
  logic                  reported;
  cl_job_t               pushed_job;
  cl_job_t               reported_job;

  assign pushed_senses = cmd_push ? command_senses(
      sense_cmd_i.step, sense_cmd_i.role, sense_cmd_i.page_type
  ) : '0;
  assign reported = sense_done_valid_o && sense_done_ready_i;
  assign pushed_job = sense_cmd_i.owner.job;
  assign reported_job = sense_done_o.owner.job;

  // Aborted owners. A mark lasts while the job owes senses or cl_sched offers
  // one of its commands, which covers every command it can still send.
  logic       [CL_JOBS-1:0] marked_q;
  cl_gen_t    [CL_JOBS-1:0] marked_gen_q;
  cl_jobref_t [CL_JOBS-1:0] marked_owner;
  logic       [CL_JOBS-1:0] offered;

  function automatic logic marked(cl_job_t job, cl_gen_t gen);
    return marked_q[job] && (marked_gen_q[job] == gen);
  endfunction

  always_comb begin
    for (int unsigned j = 0; j < CL_JOBS; j++) begin
      marked_owner[j] = '{job: cl_job_t'(j), gen: marked_gen_q[j]};
      offered[j] = sense_cmd_valid_i && (sense_cmd_i.owner == marked_owner[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      pushed_gen_q <= '0;
      marked_q <= '0;
      marked_gen_q <= '0;
    end else begin
      for (int unsigned j = 0; j < CL_JOBS; j++) begin
        owed_q[j] <= owed_q[j] + ((pushed_job == cl_job_t'(j)) ? pushed_senses : '0)
            - owed_t'(reported && (reported_job == cl_job_t'(j)));
        if ((owed_q[j] == '0) && !offered[j]) marked_q[j] <= 1'b0;
        if (abort_i.valid && (abort_i.owner.job == cl_job_t'(j))) begin
          marked_q[j] <= 1'b1;
          marked_gen_q[j] <= abort_i.owner.gen;
        end
      end
      if (cmd_push) pushed_gen_q[pushed_job] <= sense_cmd_i.owner.gen;
    end
  end

  // verilog_format: off
  `CL_ASSERT(cl_sense_done_owed, sense_done_valid_o |-> (owed_q[reported_job] != '0))
  `CL_ASSERT(cl_sense_owed_before_reuse,
             cmd_push |-> ((owed_q[pushed_job] == '0)
                           || (pushed_gen_q[pushed_job] == sense_cmd_i.owner.gen)))

  // Nothing of an aborted job goes to the channel from the cycle after its
  // abort, except a request shown before it
  `CL_ASSERT(cl_sense_abort_marked_no_issue,
             issue |-> !marked(issue_req.tag.job, issue_req.tag.gen))
  `CL_ASSERT(cl_sense_abort_marked_not_shown,
             (sense_req_valid_o && !presented_q)
             |-> !marked(sense_req_o.tag.job, sense_req_o.tag.gen))
  `CL_ASSERT(cl_sense_abort_withdrawn_marked,
             (withdrawn_push && withdrawn_push_ready)
             |-> marked(withdrawn_push_data.owner.job, withdrawn_push_data.owner.gen))
  // verilog_format: on

  // A withdrawn sense is never lost: a request leaves the queue on the port or
  // as a withdrawn result, and every withdrawal enters the withdrawn queue
  logic [RequestCountBits-1:0] live_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_count_q <= '0;
    end else begin
      live_count_q <= live_count_q + RequestCountBits'(issue)
          - RequestCountBits'(sense_req_valid_o && sense_req_ready_i)
          - RequestCountBits'(queue_withdraw);
    end
  end

  `CL_ASSERT(cl_sense_request_kept, $countones(request_live_q) == 32'(live_count_q))
  `CL_ASSERT(cl_sense_withdrawn_kept,
             (queue_withdraw || plan_withdraw) |-> (withdrawn_push && withdrawn_push_ready))
  `CL_ASSERT(cl_sense_withdraw_one_source, !(queue_withdraw && plan_withdraw))

  // The acknowledge never waits for the channel. Once the staging bursts
  // have ended, every cycle with room in the withdrawn queue withdraws a
  // request, so the acknowledge follows within RequestDepth such cycles
  // whatever sense_req_ready_i does.
  logic [RequestCountBits:0] abort_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_wait_q <= '0;
    end else if (abort_i.valid) begin
      abort_wait_q <= '0;
    end else if (abort_active_q && !abort_done && withdrawn_push_ready
                 && (bursts_before_q == '0) && (bursts_after_q == '0)) begin
      abort_wait_q <= abort_wait_q + 1'b1;
    end
  end

  `CL_ASSERT(cl_sense_abort_ack_bound, 32'(abort_wait_q) <= RequestDepth)

  // Owners kept beside the command queue
  `CL_ASSERT(cl_sense_cmd_owner_kept, cmd_valid |-> (cmd_owner_q[cmd_read_q] == cmd.owner))
  `CL_ASSERT(cl_sense_cmd_pointers, (cmd_write_q - cmd_read_q) == CommandPtrBits'(cmd_count))
  `CL_ASSERT(cl_sense_cmd_count, cmd_valid == (cmd_count != '0))
`endif

  // Abort
  `CL_ASSERT_KNOWN(cl_sense_abort_known, {abort_i.valid, abort_ack_o})
  `CL_ASSERT(cl_sense_abort_no_request, (sense_req_valid_o && !presented_q) |-> !aborted(
                                        '{job: sense_req_o.tag.job, gen: sense_req_o.tag.gen}))
  `CL_ASSERT(cl_sense_abort_no_issue, issue |-> !aborted('{job: issue_req.tag.job,
                                                         gen: issue_req.tag.gen}))
  `CL_ASSERT(cl_sense_abort_bursts_range,
             (32'(bursts_q) <= 8) && (32'(bursts_before_q) <= 8) && (32'(bursts_after_q) <= 8))
  `CL_ASSERT(cl_sense_abort_bursts_end, burst_end |-> (bursts_q != '0))
  `CL_ASSERT_STABLE(cl_sense_done_stable, sense_done_valid_o, sense_done_ready_i, sense_done_o)

  // Handshakes
  `CL_ASSERT_STABLE(cl_sense_req_stable, sense_req_valid_o, sense_req_ready_i, sense_req_o)
  `CL_ASSERT_STABLE(cl_sense_cmd_stable, sense_cmd_valid_i, sense_cmd_ready_o, sense_cmd_i)
  `CL_ASSERT_STABLE(cl_sense_slot_free_stable, slot_free_valid_i, slot_free_ready_o, slot_free_i)
  `CL_ASSERT_STABLE(cl_sense_hist_upd_stable, hist_upd_valid_i, hist_upd_ready_o, hist_upd_i)
  `CL_ASSERT_KNOWN(cl_sense_valids_known, {sense_req_valid_o, sense_done_valid_o, wr_req_valid_o,
                                           wr_data_valid_o, log_valid_o, hist_rsp_valid_o,
                                           retry_rd_en_o})
  // verilog_format: off
  `CL_ASSERT(cl_sense_no_ready_in_reset_release,
             !up_q |-> !(sense_cmd_ready_o || slot_free_ready_o || sense_tready_o
                         || hist_upd_ready_o || hist_req_ready_o))
  // verilog_format: on
  `CL_ASSERT(cl_sense_meta_write_known, issue |-> !$isunknown({issue_entry, issue_req.tag.job}))
  `CL_ASSERT_INIT(cl_sense_cmd_depth, (1 << CommandPtrBits) == CommandDepth)

endmodule
