// Unit testbench of cl_sched
`timescale 1ns / 100ps

module cl_tb_sched;

  import cl_pkg::*;
  import cl_job_pkg::*;

  localparam int unsigned Reuses = 15;
  localparam int unsigned RotateLimit = (Reuses + 2) * CL_JOBS;
  localparam longint unsigned CycleLimit = 200_000;
  localparam int unsigned Wait = 2_000;

  // Clock and reset
  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  cl_cfg_t                                 cfg;
  logic                                    desc_valid;
  logic                                    desc_ready;
  cl_desc_t                                desc;
  logic                                    cpl_valid;
  cl_cpl_t                                 cpl;
  logic                                    sense_cmd_valid;
  cl_sense_cmd_t                           sense_cmd;
  logic                                    sense_done_valid;
  logic                                    sense_done_ready;
  cl_sense_done_t                          sense_done;
  logic                                    slot_free_valid;
  cl_slot_free_t                           slot_free;
  logic                                    hist_upd_valid;
  cl_hist_update_t                         hist_upd;
  logic                                    dec_req_valid;
  cl_dec_req_t                             dec_req;
  logic                                    dmem_evt_ready;
  logic                                    post_result_ready;
  logic                                    valley_req_valid;
  cl_valley_req_t                          valley_req;
  logic                                    valley_rsp_ready;
  logic                                    abort_req_valid;
  logic                                    abort_req_ready;
  logic            [                 15:0] abort_req_tag;
  cl_abort_t                               abort;
  cl_abort_ack_t                           abort_ack;
  logic                                    xor_cmd_valid;
  cl_xor_cmd_t                             xor_cmd;
  logic                                    xor_evt_valid;
  logic                                    xor_evt_ready;
  cl_xor_evt_t                             xor_evt;
  logic                                    soft_claim_valid;
  cl_soft_claim_t                          soft_claim;
  logic                                    soft_release_valid;
  cl_soft_slot_t                           soft_release;
  logic            [CL_JOB_COUNT_BITS-1:0] active_jobs;
  logic            [CL_JOB_COUNT_BITS-1:0] quarantined;
  logic                                    idle;
  logic                                    log_valid;
  cl_log_t                                 log_entry;

  cl_sched u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .desc_valid_i        (desc_valid),
      .desc_ready_o        (desc_ready),
      .desc_i              (desc),
      .cpl_valid_o         (cpl_valid),
      .cpl_ready_i         (1'b1),
      .cpl_o               (cpl),
      .sense_cmd_valid_o   (sense_cmd_valid),
      .sense_cmd_ready_i   (1'b1),
      .sense_cmd_o         (sense_cmd),
      .sense_done_valid_i  (sense_done_valid),
      .sense_done_ready_o  (sense_done_ready),
      .sense_done_i        (sense_done),
      .slot_free_valid_o   (slot_free_valid),
      .slot_free_ready_i   (1'b1),
      .slot_free_o         (slot_free),
      .hist_upd_valid_o    (hist_upd_valid),
      .hist_upd_ready_i    (1'b1),
      .hist_upd_o          (hist_upd),
      .dec_req_valid_o     (dec_req_valid),
      .dec_req_ready_i     (1'b1),
      .dec_req_o           (dec_req),
      .dmem_evt_valid_i    (1'b0),
      .dmem_evt_ready_o    (dmem_evt_ready),
      .dmem_evt_i          ('0),
      .post_result_valid_i (1'b0),
      .post_result_ready_o (post_result_ready),
      .post_result_i       ('0),
      .valley_req_valid_o  (valley_req_valid),
      .valley_req_ready_i  (1'b1),
      .valley_req_o        (valley_req),
      .valley_rsp_valid_i  (1'b0),
      .valley_rsp_ready_o  (valley_rsp_ready),
      .valley_rsp_i        ('0),
      .abort_req_valid_i   (abort_req_valid),
      .abort_req_ready_o   (abort_req_ready),
      .abort_req_tag_i     (abort_req_tag),
      .abort_o             (abort),
      .abort_ack_i         (abort_ack),
      .xor_cmd_valid_o     (xor_cmd_valid),
      .xor_cmd_ready_i     (1'b1),
      .xor_cmd_o           (xor_cmd),
      .xor_evt_valid_i     (xor_evt_valid),
      .xor_evt_ready_o     (xor_evt_ready),
      .xor_evt_i           (xor_evt),
      .soft_claim_valid_o  (soft_claim_valid),
      .soft_claim_o        (soft_claim),
      .soft_release_valid_o(soft_release_valid),
      .soft_release_o      (soft_release),
      .soft_valid_i        ('0),
      .active_jobs_o       (active_jobs),
      .quarantined_o       (quarantined),
      .idle_o              (idle),
      .log_valid_o         (log_valid),
      .log_ready_i         (1'b1),
      .log_o               (log_entry)
  );

  // Results
  int unsigned failures;
  int unsigned checks;

  task automatic check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      $display("FAIL [%0d] %s", cycle, message);
    end
  endtask

  // Jobs by tag. The block field of a descriptor (and the list address of a
  // stripe) is the tag too, so commands name their job.
  typedef struct {
    cl_step_e   step;
    bit         done;
    cl_status_e status;
    cl_job_t    context_index;
    bit         owned;
    cl_jobref_t owner;
    int         senses;
  } job_t;

  job_t jobs[int unsigned];
  int unsigned next_tag;

  // Tags in the order their slot or lane was given, and the owners of the
  // slot claims not yet matched to a job
  int unsigned granted[$];
  cl_jobref_t claims[$];

  function automatic cl_desc_t make_desc(int unsigned tag, cl_step_e step, bit bad);
    cl_desc_t value;
    value = '0;
    value.desc_tag = 16'(tag);
    value.block = cl_block_t'(tag);
    value.step_mask = bad ? '0 : cl_step_mask_t'(1 << int'(step));
    if (step == CL_STEP_XOR) begin
      value.stripe_addr = 32'(tag) << CL_ADDR_LSB;
      value.stripe_members = 5'd2;
    end
    return value;
  endfunction

  // Descriptors, one handshake each
  task automatic send_desc(cl_step_e step, bit bad, output int unsigned tag);
    tag = next_tag++;
    jobs[tag] = '{
        step: step,
        done: 1'b0,
        status: CL_STATUS_DELIVERED,
        context_index: '0,
        owned: 1'b0,
        owner: '0,
        senses: 0
    };
    @(negedge clk);
    desc_valid = 1'b1;
    desc = make_desc(tag, step, bad);
    #4;
    while (!desc_ready) begin
      @(negedge clk);
      #4;
    end
    @(negedge clk);
    desc_valid = 1'b0;
  endtask

  task automatic wait_done(int unsigned tag);
    int unsigned waited;
    waited = 0;
    while (!jobs[tag].done && waited < Wait) begin
      @(posedge clk);
      waited++;
    end
    check(jobs[tag].done, $sformatf("job %0d completes", tag));
  endtask

  task automatic send_abort(int unsigned tag);
    @(negedge clk);
    abort_req_valid = 1'b1;
    abort_req_tag   = 16'(tag);
    #4;
    while (!abort_req_ready) begin
      @(negedge clk);
      #4;
    end
    @(negedge clk);
    abort_req_valid = 1'b0;
  endtask

  task automatic send_sense_done(cl_jobref_t owner, cl_role_t role);
    @(negedge clk);
    sense_done_valid = 1'b1;
    sense_done = '0;
    sense_done.owner = owner;
    sense_done.role = role;
    sense_done.ok = 1'b1;
    #4;
    while (!sense_done_ready) begin
      @(negedge clk);
      #4;
    end
    @(negedge clk);
    sense_done_valid = 1'b0;
  endtask

  task automatic send_list_error(cl_jobref_t owner);
    @(negedge clk);
    xor_evt_valid = 1'b1;
    xor_evt = '0;
    xor_evt.kind = CL_XOR_EVT_LIST_ERROR;
    xor_evt.owner = owner;
    #4;
    while (!xor_evt_ready) begin
      @(negedge clk);
      #4;
    end
    @(negedge clk);
    xor_evt_valid = 1'b0;
  endtask

  // Monitors
  always @(posedge clk) begin
    if (rst_n && cpl_valid) begin
      int unsigned tag;
      tag = cpl.desc_tag;
      check(jobs.exists(tag) && !jobs[tag].done, $sformatf("one completion of job %0d", tag));
      if (jobs.exists(tag)) begin
        jobs[tag].done = 1'b1;
        jobs[tag].status = cpl.status;
        jobs[tag].context_index = cpl.job;
      end
    end
    if (rst_n && soft_claim_valid) begin
      claims.push_back(soft_claim.owner);
    end
    // A claim names the owner only. The SOFT2 command that follows it names
    // the job, and claims and commands go out in the same order.
    if (rst_n && sense_cmd_valid) begin
      int unsigned tag;
      tag = sense_cmd.block;
      check(jobs.exists(tag) && !jobs[tag].owned && (sense_cmd.step == CL_STEP_SOFT2), $sformatf(
            "one SOFT2 command of job %0d", tag));
      check((claims.size() != 0) && (claims[0] == sense_cmd.owner), $sformatf(
            "SOFT2 command of job %0d after its slot claim", tag));
      if (claims.size() != 0) void'(claims.pop_front());
      if (jobs.exists(tag)) begin
        jobs[tag].owned  = 1'b1;
        jobs[tag].owner  = sense_cmd.owner;
        jobs[tag].senses = 3;
        granted.push_back(tag);
      end
    end
    if (rst_n && xor_cmd_valid && (xor_cmd.kind == CL_XOR_START)) begin
      int unsigned tag;
      tag = xor_cmd.list_addr >> CL_ADDR_LSB;
      check(jobs.exists(tag) && !jobs[tag].owned, $sformatf("one lane start of job %0d", tag));
      if (jobs.exists(tag)) begin
        jobs[tag].owned = 1'b1;
        jobs[tag].owner = xor_cmd.owner;
        granted.push_back(tag);
      end
    end
  end

  // Every unit acknowledges an abort two cycles after it goes out
  logic [1:0] abort_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_seen <= '0;
    end else begin
      abort_seen <= {abort_seen[0], abort.valid};
    end
  end

  assign abort_ack = abort_seen[1] ? '1 : '0;

  task automatic settle();
    repeat (40) @(posedge clk);
  endtask

  // Sends bad descriptors one at a time until the context has been reused
  // Reuses times and the next descriptor would land in it again, and returns
  // how often the context was reused
  task automatic rotate(cl_job_t target, output int unsigned reuses);
    int unsigned sent;
    int unsigned last_use;
    int unsigned period;
    reuses   = 0;
    last_use = 0;
    period   = 0;
    for (sent = 0; sent < RotateLimit; sent++) begin
      int unsigned tag;
      if ((reuses == Reuses) && (period != 0) && (sent == last_use + period)) break;
      send_desc(CL_STEP_HARD, 1'b1, tag);
      wait_done(tag);
      check(jobs[tag].status == CL_STATUS_BAD_DESCRIPTOR, $sformatf(
            "job %0d completes BAD_DESCRIPTOR", tag));
      if (jobs[tag].context_index == target) begin
        if (reuses != 0) period = sent - last_use;
        last_use = sent;
        reuses++;
      end
    end
    $display("tb_sched: %0d bad descriptors, context %0d reused %0d times", sent, target, reuses);
  endtask

  // The waiting jobs, in the order they asked
  task automatic check_order(string what, int unsigned first, int unsigned second,
                             int unsigned third);
    int unsigned expected[$];
    int unsigned seen[$];
    expected = '{first, second, third};
    foreach (granted[i]) begin
      if (granted[i] inside {first, second, third}) seen.push_back(granted[i]);
    end
    check(seen == expected, $sformatf(
          "%s in request order: expected %p, given %p", what, expected, seen));
  endtask

  // Each test fills the slots or lanes, queues three waiting jobs and aborts
  // the middle one, so its entry is left dead behind a live head. If the
  // aborted job's context is freed, the rotation reuses it until its next job
  // carries the aborted job's generation again. The waiting jobs must still
  // be served in the order in which they asked.
  task automatic test_soft();
    int unsigned holder [CL_SOFT_SLOTS];
    int unsigned first;
    int unsigned dead;
    int unsigned second;
    int unsigned third;
    int unsigned reuses;

    // Every slot held by a job whose senses stay out
    for (int unsigned s = 0; s < CL_SOFT_SLOTS; s++) begin
      send_desc(CL_STEP_SOFT2, 1'b0, holder[s]);
    end
    settle();
    for (int unsigned s = 0; s < CL_SOFT_SLOTS; s++) begin
      check(jobs[holder[s]].senses == 3, $sformatf("holder %0d has its senses out", holder[s]));
    end

    // Three waiting jobs, the middle one aborted
    send_desc(CL_STEP_SOFT2, 1'b0, first);
    send_desc(CL_STEP_SOFT2, 1'b0, dead);
    send_desc(CL_STEP_SOFT2, 1'b0, second);
    settle();
    send_abort(dead);
    wait_done(dead);
    check(jobs[dead].status == CL_STATUS_ABORTED, "waiting job completes ABORTED");
    settle();
    check(quarantined == 1, $sformatf(
          "aborted job's context quarantined, %0d quarantined", quarantined));

    rotate(jobs[dead].context_index, reuses);
    send_desc(CL_STEP_SOFT2, 1'b0, third);
    settle();

    // Slots come back one at a time
    for (int unsigned s = 0; s < 3; s++) begin
      send_abort(holder[s]);
      wait_done(holder[s]);
      for (int unsigned r = 0; r < 3; r++) begin
        send_sense_done(jobs[holder[s]].owner, cl_role_t'(int'(CL_ROLE_SOFT_CENTER) + r));
      end
      jobs[holder[s]].senses = 0;
      settle();
    end
    check(quarantined == 0, $sformatf(
          "no context quarantined once the queue moved, %0d", quarantined));
    check_order("soft slots", first, second, third);
  endtask

  task automatic test_xor();
    int unsigned holder [CL_XOR_LANES];
    int unsigned first;
    int unsigned dead;
    int unsigned second;
    int unsigned third;
    int unsigned reuses;

    for (int unsigned l = 0; l < CL_XOR_LANES; l++) begin
      send_desc(CL_STEP_XOR, 1'b0, holder[l]);
    end
    settle();
    for (int unsigned l = 0; l < CL_XOR_LANES; l++) begin
      check(jobs[holder[l]].owned, $sformatf("holder %0d has a lane", holder[l]));
    end

    send_desc(CL_STEP_XOR, 1'b0, first);
    send_desc(CL_STEP_XOR, 1'b0, dead);
    send_desc(CL_STEP_XOR, 1'b0, second);
    settle();
    send_abort(dead);
    wait_done(dead);
    check(jobs[dead].status == CL_STATUS_ABORTED, "waiting job completes ABORTED");
    settle();
    check(quarantined == 1, $sformatf(
          "aborted job's context quarantined, %0d quarantined", quarantined));

    rotate(jobs[dead].context_index, reuses);
    send_desc(CL_STEP_XOR, 1'b0, third);
    settle();

    // A failed list read ends a stripe and frees its lane
    for (int unsigned l = 0; l < CL_XOR_LANES; l++) begin
      send_list_error(jobs[holder[l]].owner);
      wait_done(holder[l]);
      check(jobs[holder[l]].status == CL_STATUS_UNCORRECTABLE, $sformatf(
            "holder %0d completes UNCORRECTABLE", holder[l]));
      settle();
    end
    send_list_error(jobs[first].owner);
    wait_done(first);
    settle();
    check(quarantined == 0, $sformatf(
          "no context quarantined once the queue moved, %0d", quarantined));
    check_order("XOR lanes", first, second, third);
  endtask

  // Every job still open is aborted or its stripe failed, every sense comes
  // back, and the block ends idle
  task automatic drain();
    int unsigned open_tags[$];
    foreach (jobs[tag]) if (!jobs[tag].done) open_tags.push_back(tag);
    foreach (open_tags[i]) begin
      int unsigned tag;
      tag = open_tags[i];
      if (jobs[tag].step == CL_STEP_XOR && jobs[tag].owned) begin
        send_list_error(jobs[tag].owner);
      end else begin
        send_abort(tag);
      end
      wait_done(tag);
      for (int unsigned r = 0; r < jobs[tag].senses; r++) begin
        send_sense_done(jobs[tag].owner, cl_role_t'(int'(CL_ROLE_SOFT_CENTER) + r));
      end
      jobs[tag].senses = 0;
    end
    settle();
    check(idle && (active_jobs == 0) && (quarantined == 0), $sformatf(
          "idle at the end, %0d active, %0d quarantined", active_jobs, quarantined));
  endtask

  string test;

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "soft_wrap";
    failures = 0;
    checks = 0;
    next_tag = 1;
    cfg = '0;
    cfg.enable = 1'b1;
    desc_valid = 1'b0;
    desc = '0;
    sense_done_valid = 1'b0;
    sense_done = '0;
    abort_req_valid = 1'b0;
    abort_req_tag = '0;
    xor_evt_valid = 1'b0;
    xor_evt = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while (!idle) @(posedge clk);

    case (test)
      "soft_wrap": test_soft();
      "xor_wrap": test_xor();
      default: $fatal(1, "unknown test %s", test);
    endcase
    drain();

    $display("tb_sched: test %s, %0d passed, %0d failed", test, checks - failures, failures);
    if (failures != 0) $fatal(1, "FAIL");
    $finish;
  end

  initial begin
    #(CycleLimit * 10);
    $fatal(1, "time-out");
  end

endmodule
